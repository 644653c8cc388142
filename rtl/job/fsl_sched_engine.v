`include "fsl_defs.vh"

module fsl_sched_engine #(
    parameter CYCLE_W = 32
) (
    input clk,
    input rst,
    input [CYCLE_W-1:0] cycle,
    input [31:0] latest_slot,

    // job committed to this engine, pushed at its load start
    input push,
    input [CYCLE_W-1:0] push_dec_start,
    input [CYCLE_W-1:0] push_done,
    input [CYCLE_W-1:0] push_tick,
    input [15:0] push_tag,
    input [31:0] push_start,
    input [`FSL_STATUS_W-1:0] push_cancel,

    // engine
    output dec_start,
    input done,
    input [`FSL_STATUS_W-1:0] done_status,
    input [`FSL_A_MAX-1:0] done_payload,
    input [`FSL_PM_W-1:0] done_metric,
    input [`FSL_RNTI_IDX_W-1:0] done_rnti_index,

    // record, produced on the engine's done cycle
    output rec_valid,
    output [`FSL_STATUS_W-1:0] rec_status,
    output rec_crc_ok,
    output [`FSL_RNTI_IDX_W-1:0] rec_rnti_index,
    output [15:0] rec_tag,
    output [`FSL_PM_W-1:0] rec_metric,
    output [31:0] rec_tick_slot,
    output [31:0] rec_predicted,
    output [31:0] rec_observed,
    output [31:0] rec_done_slot,
    output [`FSL_A_MAX-1:0] rec_payload,

    output reg timing_error
);

  // a load never starts before the previous job on the engine has started decoding,
  // so at most three jobs are tracked: finishing, decoding and loading
  localparam DEPTH = 4;
  localparam PTR_W = 2;

  reg [CYCLE_W-1:0] dec_start_reg[0:DEPTH-1];
  reg [CYCLE_W-1:0] done_reg[0:DEPTH-1];
  reg [CYCLE_W-1:0] tick_reg[0:DEPTH-1];
  reg [15:0] tag_reg[0:DEPTH-1];
  reg [31:0] start_reg[0:DEPTH-1];
  reg [`FSL_STATUS_W-1:0] cancel_reg[0:DEPTH-1];
  reg [PTR_W:0] write_ptr_reg;
  reg [PTR_W:0] start_ptr_reg;
  reg [PTR_W:0] done_ptr_reg;

  wire [PTR_W-1:0] start_slot = start_ptr_reg[PTR_W-1:0];
  wire [PTR_W-1:0] done_slot = done_ptr_reg[PTR_W-1:0];
  wire start_waiting = (start_ptr_reg != write_ptr_reg);
  wire done_waiting = (done_ptr_reg != start_ptr_reg);

  always @(posedge clk) begin
    if (push) begin
      dec_start_reg[write_ptr_reg[PTR_W-1:0]] <= push_dec_start;
      done_reg[write_ptr_reg[PTR_W-1:0]] <= push_done;
      tick_reg[write_ptr_reg[PTR_W-1:0]] <= push_tick;
      tag_reg[write_ptr_reg[PTR_W-1:0]] <= push_tag;
      start_reg[write_ptr_reg[PTR_W-1:0]] <= push_start;
      cancel_reg[write_ptr_reg[PTR_W-1:0]] <= push_cancel;
    end
  end

  // decode start on the committed cycle
  assign dec_start = start_waiting && (cycle == dec_start_reg[start_slot]);

  // completion
  wire on_time = done_waiting && (cycle == done_reg[done_slot]);
  wire cancelled = (cancel_reg[done_slot] != `FSL_STATUS_FOUND);

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      start_ptr_reg <= {(PTR_W + 1) {1'b0}};
      done_ptr_reg  <= {(PTR_W + 1) {1'b0}};
      timing_error  <= 1'b0;
    end else begin
      if (push) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (dec_start) start_ptr_reg <= start_ptr_reg + 1'b1;
      if (done && done_waiting) done_ptr_reg <= done_ptr_reg + 1'b1;
      timing_error <= (done && !on_time) || (on_time && !done);
    end
  end

  assign rec_valid = done && done_waiting;
  assign rec_status = cancelled ? cancel_reg[done_slot] : done_status;
  assign rec_crc_ok = !cancelled && (done_status == `FSL_STATUS_FOUND);
  assign rec_rnti_index = cancelled ? {`FSL_RNTI_IDX_W{1'b0}} : done_rnti_index;
  assign rec_metric = cancelled ? {`FSL_PM_W{1'b0}} : done_metric;
  assign rec_payload = cancelled ? {`FSL_A_MAX{1'b0}} : done_payload;
  assign rec_tag = tag_reg[done_slot];
  assign rec_tick_slot = start_reg[done_slot];
  wire [CYCLE_W-1:0] predicted = done_reg[done_slot] - tick_reg[done_slot];
  wire [CYCLE_W-1:0] observed = cycle - tick_reg[done_slot];

  generate
    if (CYCLE_W < 32) begin : g_narrow
      assign rec_predicted = {{(32 - CYCLE_W) {1'b0}}, predicted};
      assign rec_observed  = {{(32 - CYCLE_W) {1'b0}}, observed};
    end else begin : g_full
      assign rec_predicted = predicted;
      assign rec_observed  = observed;
    end
  endgenerate
  assign rec_done_slot = latest_slot;

endmodule
