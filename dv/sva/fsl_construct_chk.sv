`include "fsl_defs.vh"

module fsl_construct_chk #(
    parameter int DEC_N_MAX = 512,
    parameter int SCH_DEPTH = 384
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           start,
    input logic                           busy,
    input logic                           done,
    input logic                           legal,
    input logic [                   15:0] t_cons,
    input logic                           sch_wr_en,
    input logic [  $clog2(SCH_DEPTH)-1:0] sch_wr_addr,
    input logic [       `FSL_INSTR_W-1:0] sch_wr_data,
    input logic                           lm_wr_en,
    input logic [$clog2(DEC_N_MAX/8)-1:0] lm_wr_addr,
    input logic [        `FSL_MODE_W-1:0] mode_reg,
    input logic [           `FSL_A_W-1:0] a_reg,
    input logic [           `FSL_E_W-1:0] e_reg,
    input logic [                   10:0] length_reg,
    input logic                           walk_finish,
    input logic                           threshold_valid
);

  localparam int JOB_W = `FSL_MODE_W + `FSL_A_W + `FSL_E_W;

  int unsigned run_cycles;
  int unsigned sch_count;
  int unsigned lm_count;
  logic [`FSL_OP_W-1:0] last_op;
  logic busy_past;
  logic [JOB_W-1:0] job_past;
  logic [JOB_W-1:0] job_now;
  logic lm_complete;

  assign job_now = {mode_reg, a_reg, e_reg};
  assign lm_complete = lm_count == int'(length_reg) >> 3;

  always_ff @(posedge clk) begin
    busy_past <= busy;
    job_past  <= job_now;
    if (rst) begin
      run_cycles <= 0;
      sch_count  <= 0;
      lm_count   <= 0;
      last_op    <= '0;
    end else begin
      if (start && !busy) begin
        run_cycles <= 1;
        sch_count  <= 0;
        lm_count   <= 0;
      end else if (busy) begin
        run_cycles <= run_cycles + 1;
      end
      if (sch_wr_en) begin
        sch_count <= sch_count + 1;
        last_op   <= sch_wr_data[`FSL_INSTR_OP];
      end
      if (lm_wr_en) lm_count <= lm_count + 1;
    end
  end

  // job parameters hold while busy, and a start while busy is ignored
  a_job_stable :
  assert property (@(posedge clk) disable iff (rst) (busy && busy_past) |-> job_now == job_past);

  // done is one cycle, with busy low so that the next job can start on it
  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) done |=> !done);
  a_done_free :
  assert property (@(posedge clk) disable iff (rst) done |-> !busy);
  a_done_idle :
  assert property (@(posedge clk) disable iff (rst) (done && !start) |=> !busy);
  a_done_next :
  assert property (@(posedge clk) disable iff (rst) (done && start) |=> busy);
  a_reset_idle :
  assert property (@(posedge clk) rst |=> !busy);

  // writes only inside a job and in address order
  a_sch_in_job :
  assert property (@(posedge clk) disable iff (rst) sch_wr_en |-> busy);
  a_lm_in_job :
  assert property (@(posedge clk) disable iff (rst) lm_wr_en |-> busy);
  a_sch_order :
  assert property (@(posedge clk) disable iff (rst)
      sch_wr_en |-> (int'(sch_wr_addr) == sch_count && sch_count < SCH_DEPTH));
  a_lm_order :
  assert property (@(posedge clk) disable iff (rst) lm_wr_en |-> (int'(lm_wr_addr) == lm_count));

  // a refused job or a legal one past DEC_N_MAX writes nothing, any other legal one fills
  // both stores and ends with END
  a_refused_silent :
  assert property (@(posedge clk) disable iff (rst)
      (done && (!legal || int'(length_reg) > DEC_N_MAX)) |-> (sch_count == 0 && lm_count == 0));
  a_legal_complete :
  assert property (@(posedge clk) disable iff (rst)
      (done && legal && int'(length_reg) <= DEC_N_MAX)
      |-> (lm_complete && sch_count >= 2 && last_op == `FSL_OP_END));

  // the run time is the closed form reported on t_cons
  a_run_time :
  assert property (@(posedge clk) disable iff (rst) done |-> (run_cycles == int'(t_cons)));

  // the walk always reaches K + n_PC positions for a legal job
  a_walk_complete :
  assert property (@(posedge clk) disable iff (rst) walk_finish |=> threshold_valid);

endmodule

bind fsl_construct fsl_construct_chk #(
    .DEC_N_MAX(DEC_N_MAX),
    .SCH_DEPTH(SCH_DEPTH)
) u_fsl_construct_chk (
    .clk            (clk),
    .rst            (rst),
    .start          (start),
    .busy           (busy),
    .done           (done),
    .legal          (legal),
    .t_cons         (t_cons),
    .sch_wr_en      (sch_wr_en),
    .sch_wr_addr    (sch_wr_addr),
    .sch_wr_data    (sch_wr_data),
    .lm_wr_en       (lm_wr_en),
    .lm_wr_addr     (lm_wr_addr),
    .mode_reg       (mode_reg),
    .a_reg          (a_reg),
    .e_reg          (e_reg),
    .length_reg     (length_reg),
    .walk_finish    (walk_finish),
    .threshold_valid(threshold_valid)
);
