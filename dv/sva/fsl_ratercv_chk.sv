`include "fsl_defs.vh"

module fsl_ratercv_chk #(
    parameter int ENGINES = 2,
    parameter int DEC_N_MAX = 512,
    parameter int DEC_UPLINK = 0,
    parameter int ENGINE_W = 1,
    parameter int CH_AW = $clog2(DEC_N_MAX / 16)
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic [`FSL_N_LOG_W-1:0] start_n_log,
    input logic [`FSL_E_W-1:0] start_e,
    input logic start_uci,
    input logic start_pdcch,
    input logic [2:0] start_al_log2,
    input logic [1:0] start_duration,
    input logic start_interleaved,
    input logic [ENGINE_W-1:0] start_engine,
    input logic busy,
    input logic llr_rd_en,
    input logic [ENGINES-1:0] ch_wr_en,
    input logic [CH_AW-1:0] ch_wr_addr
);

  // one walk of the coded-bit interleaver's triangle
  function automatic int unsigned walk_beats(int unsigned e);
    int unsigned rows;
    int unsigned beats;
    rows = 0;
    while (rows * (rows + 1) / 2 < e) rows++;
    beats = 0;
    for (int unsigned r = 0; r < rows; r++) beats += (rows - r + 15) / 16;
    return beats;
  endfunction

  // closed form of the unit's run time, written from the interface specification
  function automatic int unsigned rate_recovery_time(int unsigned n_log, int unsigned e, bit pdcch,
                                                     int unsigned al_log2, int unsigned duration,
                                                     bit interleaved, bit uci);
    int unsigned reads;
    int unsigned pass;
    int unsigned sort;
    if (pdcch && (duration != 1 || interleaved)) reads = 12 << al_log2;
    else if (uci) reads = 2 * walk_beats(e) + 5;
    else reads = (e + 15) / 16;
    pass = (n_log == 10) ? 64 : 32;
    sort = (pdcch && interleaved) ? 64 : 0;
    return sort + reads + pass + 10;
  endfunction

  int unsigned remaining;
  int unsigned job_beats;
  int unsigned job_engine;
  int unsigned job_writes;

  always_ff @(posedge clk) begin
    if (rst) begin
      remaining  <= 0;
      job_beats  <= 0;
      job_engine <= 0;
      job_writes <= 0;
    end else begin
      if (start && !busy) begin
        remaining <= rate_recovery_time(
            32'(start_n_log),
            32'(start_e),
            start_pdcch,
            32'(start_al_log2),
            32'(start_duration),
            start_interleaved,
            DEC_UPLINK != 0 && start_uci
        ) - 1;
        job_beats <= (1 << start_n_log) / 16;
        job_engine <= 32'(start_engine);
        job_writes <= 0;
      end else begin
        if (remaining != 0) remaining <= remaining - 1;
        if (ch_wr_en != '0) job_writes <= job_writes + 1;
      end
    end
  end

  // the unit is busy for exactly T_rr cycles from its start
  a_busy_length :
  assert property (@(posedge clk) disable iff (rst) busy == (remaining != 0));

  // a start while busy would be lost
  a_start_idle :
  assert property (@(posedge clk) disable iff (rst) start |-> !busy);

  a_write_one_engine :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ch_wr_en));

  a_write_own_engine :
  assert property (@(posedge clk) disable iff (rst) ch_wr_en != '0 |-> ch_wr_en[job_engine] && busy);

  a_write_in_range :
  assert property (@(posedge clk) disable iff (rst) ch_wr_en != '0 |-> 32'(ch_wr_addr) < job_beats);

  // a uci job is never a pdcch candidate
  a_uci_contiguous :
  assert property (@(posedge clk) disable iff (rst) start && !busy && start_uci |-> !start_pdcch);

  a_read_busy :
  assert property (@(posedge clk) disable iff (rst) llr_rd_en |-> busy);

  // every beat of the job's channel buffer is written once before the unit frees
  a_write_count :
  assert property (@(posedge clk) disable iff (rst) busy && remaining == 1 |=>
                   job_writes + (ch_wr_en != '0) == job_beats);

endmodule

bind fsl_ratercv fsl_ratercv_chk #(
    .ENGINES(ENGINES),
    .DEC_N_MAX(DEC_N_MAX),
    .DEC_UPLINK(DEC_UPLINK),
    .ENGINE_W(ENGINE_W),
    .CH_AW(CH_AW)
) u_fsl_ratercv_chk (
    .clk(clk),
    .rst(rst),
    .start(start),
    .start_n_log(start_n_log),
    .start_e(start_e),
    .start_uci(start_uci),
    .start_pdcch(start_pdcch),
    .start_al_log2(start_al_log2),
    .start_duration(start_duration),
    .start_interleaved(start_interleaved),
    .start_engine(start_engine),
    .busy(busy),
    .llr_rd_en(llr_rd_en),
    .ch_wr_en(ch_wr_en),
    .ch_wr_addr(ch_wr_addr)
);
