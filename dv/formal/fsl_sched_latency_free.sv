`include "fsl_defs.vh"

// formal stand-in for the scheduler's latency unit: it follows the unit's queue
// handshake, but the figures come from the harness (fsl_sched_formal), so the
// proof needs no construction unit. T_core of a job is a free constant of its
// configuration class, and the harness's engine stand-ins run for the same figure
module fsl_sched_latency #(
    parameter DEC_N_MAX = 512,
    parameter UPLINK = 0
) (
    input clk,
    input rst,

    input pending,
    output key_re,
    input key_bad,
    input [`FSL_MODE_W-1:0] key_mode,
    input [`FSL_A_W-1:0] key_a,
    input [`FSL_E_W-1:0] key_e,
    input key_pdcch,
    input [1:0] key_duration,
    input [2:0] key_al_log2,
    input key_interleaved,
    input [7:0] key_first_cce,
    input [13:0] key_llr_offset,
    input [7:0] key_coreset_cces,
    input [1:0] key_bundle,
    input [1:0] key_il_size,
    input [8:0] key_shift,

    output lat_we,
    output reg lat_refuse,
    output reg [`FSL_STATUS_W-1:0] lat_status,
    output reg [`FSL_N_LOG_W-1:0] lat_n_log,
    output reg [`FSL_K_W-1:0] lat_k,
    output reg [4:0] lat_crc_len,
    output reg [15:0] lat_t_rr,
    output [15:0] lat_t_load,
    output reg [15:0] lat_t_exec,
    output [15:0] lat_t_sum,
    output reg [14:0] lat_extent
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_KEY = 2'd1;
  localparam [1:0] STATE_CALC = 2'd2;
  localparam [1:0] STATE_WRITE = 2'd3;

  reg [1:0] state_reg;
  reg [15:0] t_load_reg;

  // crc6 at these payload sizes, so K = A + 6 and T_out = 6 + ceil(K / 8)
  wire [`FSL_K_W-1:0] k = key_a + 8'd6;
  wire [15:0] t_out = 16'd6 + {11'd0, k[7:3]} + {15'd0, k[2:0] != 3'd0};
  wire [1:0] class_index = {key_a[0], key_e[0]};

  assign key_re = (state_reg == STATE_IDLE) && pending;
  assign lat_we = (state_reg == STATE_WRITE);
  assign lat_t_load = t_load_reg;
  assign lat_t_sum = t_load_reg + lat_t_exec;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: if (pending) state_reg <= STATE_KEY;
        STATE_KEY: state_reg <= STATE_CALC;
        STATE_CALC: if (fsl_sched_formal.latency_go) state_reg <= STATE_WRITE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
    if (state_reg == STATE_KEY) begin
      lat_refuse <= key_bad || fsl_sched_formal.latency_refuse;
      lat_status <= key_bad ? `FSL_STATUS_BAD_DESCRIPTOR :
          (fsl_sched_formal.latency_refuse ? `FSL_STATUS_UNSUPPORTED : `FSL_STATUS_FOUND);
      lat_n_log <= 4'd5;
      lat_k <= k;
      lat_crc_len <= 5'd6;
      lat_t_rr <= {10'd0, fsl_sched_formal.latency_t_rr};
      t_load_reg <= {10'd0, fsl_sched_formal.latency_t_rr} + {10'd0, fsl_sched_formal.latency_t_more};
      lat_t_exec <= fsl_sched_formal.t_core_class[class_index] + t_out;
      lat_extent <= fsl_sched_formal.latency_extent;
    end
  end

endmodule
