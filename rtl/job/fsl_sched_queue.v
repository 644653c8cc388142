`include "fsl_defs.vh"

module fsl_sched_queue #(
    parameter DEPTH = 64
) (
    input clk,
    input rst,

    // parsed descriptor
    input push,
    input push_bad,
    input [15:0] push_tag,
    input [`FSL_MODE_W-1:0] push_mode,
    input push_last_of_occasion,
    input push_descramble,
    input push_pdcch,
    input [`FSL_A_W-1:0] push_a,
    input [`FSL_E_W-1:0] push_e,
    input [31:0] push_start,
    input [29:0] push_budget,
    input [15:0] push_occasion,
    input [2:0] push_rnti_count,
    input [13:0] push_llr_offset,
    input [7:0] push_first_cce,
    input [2:0] push_al_log2,
    input [1:0] push_duration,
    input push_interleaved,
    input [7:0] push_coreset_cces,
    input [1:0] push_bundle,
    input [1:0] push_il_size,
    input [8:0] push_shift,
    input [30:0] push_c_init,
    input [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] push_rnti,

    // latency stage
    output pending,
    input key_re,
    output key_bad,
    output [`FSL_MODE_W-1:0] key_mode,
    output [`FSL_A_W-1:0] key_a,
    output [`FSL_E_W-1:0] key_e,
    output key_pdcch,
    output [1:0] key_duration,
    output [2:0] key_al_log2,
    output key_interleaved,
    output [7:0] key_coreset_cces,
    output [1:0] key_bundle,
    output [1:0] key_il_size,
    output [8:0] key_shift,
    output [7:0] key_first_cce,
    output [13:0] key_llr_offset,
    input lat_we,
    input lat_refuse,
    input [`FSL_STATUS_W-1:0] lat_status,
    input [`FSL_N_LOG_W-1:0] lat_n_log,
    input [`FSL_K_W-1:0] lat_k,
    input [4:0] lat_crc_len,
    input [15:0] lat_t_rr,
    input [15:0] lat_t_load,
    input [15:0] lat_t_exec,
    input [15:0] lat_t_sum,
    input [14:0] lat_extent,

    // head, one cycle after head_re
    output head_available,
    input head_re,
    input pop,
    output [15:0] head_tag,
    output [`FSL_MODE_W-1:0] head_mode,
    output head_last_of_occasion,
    output head_descramble,
    output head_pdcch,
    output [`FSL_A_W-1:0] head_a,
    output [`FSL_E_W-1:0] head_e,
    output [31:0] head_start,
    output [29:0] head_budget,
    output [15:0] head_occasion,
    output [2:0] head_rnti_count,
    output [13:0] head_llr_offset,
    output [7:0] head_first_cce,
    output [2:0] head_al_log2,
    output [1:0] head_duration,
    output head_interleaved,
    output [7:0] head_coreset_cces,
    output [1:0] head_bundle,
    output [1:0] head_il_size,
    output [8:0] head_shift,
    output [30:0] head_c_init,
    output [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] head_rnti,
    output head_refuse,
    output [`FSL_STATUS_W-1:0] head_status,
    output [`FSL_N_LOG_W-1:0] head_n_log,
    output [`FSL_K_W-1:0] head_k,
    output [4:0] head_crc_len,
    output [15:0] head_t_rr,
    output [15:0] head_t_load,
    output [15:0] head_t_exec,
    output [15:0] head_t_sum,
    output [14:0] head_extent
);

  localparam PTR_W = $clog2(DEPTH) + 1;
  localparam JOB_W = 16 + `FSL_MODE_W + 3 + `FSL_A_W + `FSL_E_W + 32 + 30 + 16 + 3 + 14 + 8 + 3 + 2
      + 31 + `FSL_RNTI_COUNT * `FSL_RNTI_W + 1 + 8 + 2 + 2 + 9;
  localparam KEY_W = 1 + `FSL_MODE_W + `FSL_A_W + `FSL_E_W + 1 + 2 + 3 + 1 + 8 + 14 + 8 + 2 + 2 + 9;
  localparam LAT_W = 1 + `FSL_STATUS_W + `FSL_N_LOG_W + `FSL_K_W + 5 + 16 * 4 + 15;

  // ring pointers with a wrap bit
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] lat_reg;
  reg [PTR_W-1:0] head_reg;

  always @(posedge clk) begin
    if (rst) begin
      tail_reg <= {PTR_W{1'b0}};
      lat_reg  <= {PTR_W{1'b0}};
      head_reg <= {PTR_W{1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (lat_we) lat_reg <= lat_reg + 1'b1;
      if (pop) head_reg <= head_reg + 1'b1;
    end
  end

  assign pending = (lat_reg != tail_reg);
  assign head_available = (head_reg != lat_reg);

  // parsed jobs
  wire [JOB_W-1:0] job_wdata = {
    push_tag,
    push_mode,
    push_last_of_occasion,
    push_descramble,
    push_pdcch,
    push_a,
    push_e,
    push_start,
    push_budget,
    push_occasion,
    push_rnti_count,
    push_llr_offset,
    push_first_cce,
    push_al_log2,
    push_duration,
    push_c_init,
    push_rnti,
    push_interleaved,
    push_coreset_cces,
    push_bundle,
    push_il_size,
    push_shift
  };
  wire [JOB_W-1:0] job_rdata;

  fsl_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk(clk),
      .re(head_re),
      .raddr(head_reg[PTR_W-2:0]),
      .rdata(job_rdata),
      .we(push),
      .waddr(tail_reg[PTR_W-2:0]),
      .wdata(job_wdata)
  );

  assign {head_tag, head_mode, head_last_of_occasion, head_descramble, head_pdcch, head_a, head_e,
          head_start, head_budget, head_occasion, head_rnti_count, head_llr_offset, head_first_cce,
          head_al_log2, head_duration, head_c_init, head_rnti, head_interleaved, head_coreset_cces,
          head_bundle, head_il_size, head_shift} = job_rdata;

  // configuration keys for the latency stage
  wire [KEY_W-1:0] key_wdata = {
    push_bad,
    push_mode,
    push_a,
    push_e,
    push_pdcch,
    push_duration,
    push_al_log2,
    push_interleaved,
    push_first_cce,
    push_llr_offset,
    push_coreset_cces,
    push_bundle,
    push_il_size,
    push_shift
  };
  wire [KEY_W-1:0] key_rdata;

  fsl_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(DEPTH)
  ) u_keys (
      .clk(clk),
      .re(key_re),
      .raddr(lat_reg[PTR_W-2:0]),
      .rdata(key_rdata),
      .we(push),
      .waddr(tail_reg[PTR_W-2:0]),
      .wdata(key_wdata)
  );

  assign {key_bad, key_mode, key_a, key_e, key_pdcch, key_duration, key_al_log2, key_interleaved,
          key_first_cce, key_llr_offset, key_coreset_cces, key_bundle, key_il_size,
          key_shift} = key_rdata;

  // latency figures
  wire [LAT_W-1:0] lat_wdata = {
    lat_refuse,
    lat_status,
    lat_n_log,
    lat_k,
    lat_crc_len,
    lat_t_rr,
    lat_t_load,
    lat_t_exec,
    lat_t_sum,
    lat_extent
  };
  wire [LAT_W-1:0] lat_rdata;

  fsl_ram_1r1w #(
      .WIDTH(LAT_W),
      .DEPTH(DEPTH)
  ) u_figures (
      .clk(clk),
      .re(head_re),
      .raddr(head_reg[PTR_W-2:0]),
      .rdata(lat_rdata),
      .we(lat_we),
      .waddr(lat_reg[PTR_W-2:0]),
      .wdata(lat_wdata)
  );

  assign {head_refuse, head_status, head_n_log, head_k, head_crc_len, head_t_rr, head_t_load,
          head_t_exec, head_t_sum, head_extent} = lat_rdata;

endmodule
