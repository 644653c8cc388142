`include "fsl_defs.vh"

// every engine record carries the cycle on which its engine finished, counted
// from the job's start tick, and that cycle was the predicted one
module fsl_top_completion_chk #(
    parameter int ENGINES = 2,
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic symbol_strobe,
    input logic [31:0] slot_time,
    input logic [ENGINES-1:0] eng_done,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  localparam int ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam logic [31:0] MASK = (CYCLE_W >= 32) ? 32'hffff_ffff : ((32'd1 << CYCLE_W) - 32'd1);

  // own cycle count and the ticks of every slot_time seen, one cycle after each port strobe,
  // counted from the block's reset
  int unsigned now;
  int unsigned tick_of[int unsigned][$];
  int unsigned done_at[ENGINES][$];
  logic strobe_taken;
  logic [31:0] slot_taken;

  wire [3:0] status = dec_rec_data[3:0];
  wire [1:0] engine = dec_rec_data[9:8];
  wire [ENGINE_W-1:0] engine_index = engine[ENGINE_W-1:0];
  wire [31:0] tick_slot = dec_rec_data[95:64];
  wire [31:0] predicted = dec_rec_data[127:96];
  wire [31:0] observed = dec_rec_data[159:128];
  wire engine_record = dec_rec_valid && (status == `FSL_STATUS_FOUND ||
      status == `FSL_STATUS_NOT_FOUND || status == `FSL_STATUS_INPUT_MISSING ||
      status == `FSL_STATUS_INPUT_ERROR);

  logic known;
  logic [31:0] expected;

  always_comb begin
    known = 1'b0;
    expected = '0;
    if (engine_record && int'(engine) < ENGINES && done_at[engine_index].size() != 0 &&
        tick_of.exists(tick_slot)) begin
      known = 1'b1;
      expected = (done_at[engine_index][0] - tick_of[tick_slot][$]) & MASK;
      // a repeated slot_time leaves several strobes that can be the tick
      foreach (tick_of[tick_slot][i])
      if (((done_at[engine_index][0] - tick_of[tick_slot][i]) & MASK) == observed)
        expected = observed;
    end
  end

  // The strobe loads on every cycle, because the edge register drops a strobe exactly when the
  // next cycle is in reset, and the checker ignores that cycle.
  always_ff @(posedge clk) begin
    slot_taken <= slot_time;
    strobe_taken <= symbol_strobe;
    if (rst) begin
      now <= 0;
      tick_of.delete();
      for (int e = 0; e < ENGINES; e++) done_at[e].delete();
    end else begin
      now <= now + 1;
      if (strobe_taken) tick_of[slot_taken].push_back(now);
      if (engine_record && int'(engine) < ENGINES && done_at[engine_index].size() != 0) begin
        void'(done_at[engine_index].pop_front());
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (eng_done[e]) done_at[e].push_back(now);
      end
    end
  end

  a_engine_record_known :
  assert property (@(posedge clk) disable iff (rst) engine_record |-> known);

  a_observed_actual :
  assert property (@(posedge clk) disable iff (rst) engine_record && known |-> observed == expected);

  a_predicted_actual :
  assert property (@(posedge clk) disable iff (rst) engine_record && known |-> predicted == expected);

endmodule

bind fsl_top fsl_top_completion_chk #(
    .ENGINES(ENGINES),
    .CYCLE_W(CYCLE_W)
) u_fsl_top_completion_chk (
    .clk(clk),
    .rst(sched_rst_reg),
    .symbol_strobe(symbol_strobe),
    .slot_time(slot_time),
    .eng_done(eng_done),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);
