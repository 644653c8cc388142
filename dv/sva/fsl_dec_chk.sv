`include "fsl_defs.vh"

// engine timing checks
module fsl_dec_chk (
    input logic clk,
    input logic rst,
    input logic dec_start,
    input logic busy,
    input logic done,
    input logic res_valid,
    input logic res_check_error,
    input logic readout_start,
    input logic ch_wr_en,
    input logic [`FSL_CH_BEAT_LLRS*`FSL_LLR_W-1:0] ch_wr_data,
    input logic sch_wr_en,
    input logic lm_wr_en,
    input logic active_sel,
    input logic sch_rd_en,
    input logic sch_write,
    input logic sch_write_bank,
    input logic lm_rd_en,
    input logic lm_write,
    input logic lm_write_bank,
    input logic second_sel,
    input logic [28:0] first_instr,
    input logic [`FSL_INSTR_W-1:0] second_instr,
    input logic [`FSL_INSTR_W-1:0] sch_word1[2],
    input logic split_valid,
    input logic upd_valid,
    input logic fold_valid
);

  logic in_readout;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_readout <= 1'b0;
    end else if (readout_start) begin
      in_readout <= 1'b1;
    end else if (done) begin
      in_readout <= 1'b0;
    end
  end

  a_result_on_done :
  assert property (@(posedge clk) disable iff (rst) res_valid == done)
  else $error("fsl_crc result valid and engine done disagree");

  a_no_check_error :
  assert property (@(posedge clk) disable iff (rst) !res_check_error)
  else $error("winner recheck disagrees with the decision");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) done |=> !done);

  a_start_when_free :
  assert property (@(posedge clk) disable iff (rst) dec_start |-> (!busy || done))
  else $error("dec_start while the engine runs");

  // engine input contract: channel LLRs are saturated to [-127, +127]
  function automatic bit channel_min(logic [`FSL_CH_BEAT_LLRS*`FSL_LLR_W-1:0] data);
    for (int e = 0; e < `FSL_CH_BEAT_LLRS; e++) begin
      if (data[e*`FSL_LLR_W+:`FSL_LLR_W] == {1'b1, {(`FSL_LLR_W - 1) {1'b0}}}) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_channel_range :
  assert property (@(posedge clk) disable iff (rst) ch_wr_en |-> !channel_min(ch_wr_data))
  else $error("channel write of -128: %h", ch_wr_data);

  a_no_write_on_start :
  assert property (@(posedge clk) disable iff (rst) dec_start |-> !(ch_wr_en || sch_wr_en || lm_wr_en))
  else $error("store write in the dec_start cycle");

  // registered store writes never meet a read of their bank
  a_sch_write_apart :
  assert property (@(posedge clk) disable iff (rst)
      (sch_write && sch_rd_en && !dec_start) |-> (sch_write_bank != active_sel))
  else $error("registered schedule write meets a read of its bank");

  a_lm_write_apart :
  assert property (@(posedge clk) disable iff (rst)
      (lm_write && lm_rd_en) |-> (lm_write_bank != active_sel))
  else $error("registered leaf-map write meets a read of its bank");

  // the copy of word 1 read after dec_start equals that word in the store, which a
  // schedule of END alone does not write
  a_second_word :
  assert property (@(posedge clk) disable iff (rst)
      (second_sel && first_instr[3:0] != `FSL_OP_END) |-> (second_instr == sch_word1[active_sel]))
  else $error("word 1 copy %h, store holds %h", second_instr, sch_word1[active_sel]);

  a_quiet_readout :
  assert property (@(posedge clk) disable iff (rst)
      (in_readout || readout_start) |-> !(split_valid || upd_valid || fold_valid))
  else $error("list activity during read-out");

endmodule

// sequencer checks; T_core is summed here from the instructions issued
module fsl_dec_seq_chk #(
    parameter int SCH_AW  = 10,
    parameter int SRAM_AW = 3,
    parameter int BANKS   = 1
) (
    input logic clk,
    input logic rst,
    input logic dec_start,
    input logic [28:0] first_instr,
    input logic sch_rd_en,
    input logic [SCH_AW-1:0] sch_rd_addr,
    input logic [28:0] instr_reg,
    input logic [1:0] state_reg,
    input logic [8:0] step_reg,
    input logic [1:0] phase_reg,
    input logic [3:0] beat_reg,
    input logic [BANKS-1:0] fg_load_reg,
    input logic [BANKS-1:0] fg_load_upper,
    input logic [BANKS-1:0] fg_load_lower,
    input logic [BANKS-1:0] fg_compute,
    input logic [BANKS-1:0] fg_use_chan,
    input logic [BANKS-1:0] fg_done,
    input logic [BANKS-1:0] sram_ce,
    input logic [BANKS-1:0] sram_we,
    input logic [BANKS*SRAM_AW-1:0] sram_addr,
    input logic consume,
    input logic head_end,
    input logic [1:0] queue_count_reg,
    input logic fetch_inflight_reg,
    input logic [`FSL_N_LOG_W-1:0] n_log,
    input logic [`FSL_K_W-1:0] k,
    input logic readout_start,
    input logic done
);

  function automatic int beats(int s);
    return (s >= 7) ? (1 << (s - 7)) : 1;
  endfunction

  function automatic int fold(int s);
    return 1 + ((s >= 3) ? (1 << (s - 3)) : 1);
  endfunction

  function automatic int cost(logic [28:0] word, int n);
    int op = int'(word[3:0]);
    int s = int'(word[7:4]);
    case (op)
      0, 1: begin
        if (s == n) return 2 + beats(s);
        if (s >= 7) return 2 + 3 * beats(s);
        return 2;
      end
      2: return 1;
      3: return 3;
      8: return 3;
      7: return 5;
      4: return 2 + 4 + fold(s);
      5: return 1 + 4 * (1 << s) + fold(s);
      6: return 3 + 4 * ((1 << s) - 1) + fold(s);
      default: return 0;
    endcase
  endfunction

  int   cycle;
  int   start_cycle;
  int   instr_start;
  int   t_core;
  int   expected_readout;
  int   expected_done;
  logic instr_active;

  // instruction boundaries seen from outside the sequencer's own counters
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      instr_active <= 1'b0;
      expected_readout <= -1;
      expected_done <= -1;
    end else begin
      cycle <= cycle + 1;
      if (dec_start) begin
        start_cycle <= cycle;
        t_core <= 1;
        instr_active <= (first_instr[3:0] != `FSL_OP_END);
        instr_start <= cycle + 1;
        expected_readout <= (first_instr[3:0] == `FSL_OP_END) ? cycle + 1 : -1;
      end else if (consume) begin
        t_core <= t_core + cost(instr_reg, int'(n_log));
        if (head_end) begin
          instr_active <= 1'b0;
          expected_readout <= start_cycle + t_core + cost(instr_reg, int'(n_log));
        end else begin
          instr_start <= cycle + 1;
        end
      end
      if (readout_start) begin
        expected_done <= cycle + 6 + (int'(k) + 7) / 8;
      end
    end
  end

  a_instr_cost :
  assert property (@(posedge clk) disable iff (rst) consume |-> (cycle - instr_start + 1 == cost(
      instr_reg, int'(n_log)
  )))
  else
    $error(
        "instruction %h ran %0d cycles, cost %0d",
        instr_reg,
        cycle - instr_start + 1,
        cost(
            instr_reg, int'(n_log)
        )
    );

  // every schedule starts with F(n) or a node, since the root emits at least one
  // instruction ahead of END, so the sequencer's branch for a leading END is never taken
  a_first_not_end :
  assert property (@(posedge clk) disable iff (rst) dec_start |-> first_instr[3:0] != `FSL_OP_END)
  else $error("schedule starts with END");

  a_readout_cycle :
  assert property (@(posedge clk) disable iff (rst) readout_start |-> (cycle == expected_readout))
  else $error("readout_start at %0d, expected dec_start + T_core = %0d", cycle, expected_readout);

  a_readout_due :
  assert property (@(posedge clk) disable iff (rst) (cycle == expected_readout) |-> readout_start);

  a_done_cycle :
  assert property (@(posedge clk) disable iff (rst) done |-> (cycle == expected_done))
  else $error("done at %0d, expected %0d", cycle, expected_done);

  a_done_due :
  assert property (@(posedge clk) disable iff (rst) (cycle == expected_done) |-> done);

  // schedule words are fetched once each, in address order, from word 1 after dec_start
  logic [SCH_AW-1:0] fetch_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_next <= '0;
    end else if (sch_rd_en) begin
      fetch_next <= (dec_start ? SCH_AW'(1) : fetch_next) + SCH_AW'(1);
    end
  end

  a_fetch_order :
  assert property (@(posedge clk) disable iff (rst)
      sch_rd_en |-> sch_rd_addr == (dec_start ? SCH_AW'(1) : fetch_next))
  else $error("schedule word %0d fetched, expected %0d", sch_rd_addr, dec_start ? 1 : fetch_next);

  a_queue_ready :
  assert property (@(posedge clk) disable iff (rst)
      consume |-> (queue_count_reg != 2'd0 || fetch_inflight_reg))
  else $error("instruction issue from an empty prefetch queue");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst)
      (int'(queue_count_reg) + int'(fetch_inflight_reg)) <= 2);

  a_run_state :
  assert property (@(posedge clk) disable iff (rst) instr_active |-> (state_reg == 2'd1));

  // the running instruction as the sequencer decodes it in its own cycle
  int run_stage;
  int run_step;
  int run_phase;
  int run_beat;
  int run_beat_count;
  bit run_fg;
  bit run_src_chan;
  bit run_src_sram;

  always_comb begin
    run_stage = int'(instr_reg[7:4]);
    run_step = int'(step_reg);
    run_phase = int'(phase_reg);
    run_beat = int'(beat_reg);
    run_beat_count = beats(run_stage);
    run_fg = (state_reg == 2'd1) && (instr_reg[3:0] == `FSL_OP_F || instr_reg[3:0] == `FSL_OP_G);
    run_src_chan = (run_stage == int'(n_log));
    run_src_sram = (run_stage >= 7) && !run_src_chan;
  end

  // stage RAM controls as a decode of the running instruction and step would give them
  // in their own cycle: {ce, we, address}
  function automatic logic [SRAM_AW+1:0] same_cycle_sram();
    bit read = run_fg && run_src_sram && run_beat < run_beat_count && run_phase != 2;
    bit write = run_fg && run_stage >= 8 &&
        ((run_src_sram && ((run_phase == 2 && run_beat != 0 && run_beat < run_beat_count) ||
                           (run_beat == run_beat_count && run_phase == 1))) ||
         (run_src_chan && run_step >= 2 && run_step <= run_beat_count + 1));
    int read_addr = (1 << (run_stage - 6)) - 2 + (run_phase % 2 == 1 ? run_beat_count : 0) +
        run_beat;
    int write_addr = (1 << (run_stage - 7)) - 2 + (run_src_chan ? run_step - 2 : run_beat - 1);
    return {read || write, write, SRAM_AW'(write ? write_addr : read_addr)};
  endfunction

  wire [SRAM_AW+1:0] sram_expected = same_cycle_sram();

  for (genvar b = 0; b < BANKS; b++) begin : g_sram_bank
    a_sram_control :
    assert property (@(posedge clk) disable iff (rst)
        sram_ce[b] == sram_expected[SRAM_AW+1] && sram_we[b] == sram_expected[SRAM_AW] &&
        (!sram_ce[b] || sram_addr[b*SRAM_AW+:SRAM_AW] == sram_expected[SRAM_AW-1:0]))
    else
      $error(
          "bank %0d stage RAM control ce %b we %b address %0d, same-cycle decode gives %b",
          b,
          sram_ce[b],
          sram_we[b],
          sram_addr[b*SRAM_AW+:SRAM_AW],
          sram_expected
      );
  end

  c_sram_write :
  cover property (@(posedge clk) sram_ce[0] && sram_we[0]);

  // F and G strobes as a decode of the running instruction and step would give them in
  // their own cycle: {load_reg, load_upper, load_lower, compute, use_chan, done}
  function automatic logic [5:0] same_cycle_fg();
    bit src_reg = !run_src_chan && !run_src_sram;
    bit in_range = run_beat < run_beat_count;
    bit load_reg = run_fg && src_reg && run_step == 0;
    bit load_upper = run_fg && run_src_sram && run_phase == 1 && in_range;
    bit load_lower = run_fg && run_src_sram && run_phase == 2 && in_range;
    bit compute = run_fg && ((src_reg && run_step == 1) ||
                             (run_src_chan && run_step >= 1 && run_step <= run_beat_count) ||
                             (run_src_sram && run_phase == 0 && run_beat != 0));
    bit last = run_fg && run_step == cost(instr_reg, int'(n_log)) - 1;
    return {load_reg, load_upper, load_lower, compute, run_src_chan, last};
  endfunction

  wire [5:0] fg_expected = same_cycle_fg();

  for (genvar b = 0; b < BANKS; b++) begin : g_fg_path
    wire [5:0] fg_strobes = {
      fg_load_reg[b], fg_load_upper[b], fg_load_lower[b], fg_compute[b], fg_use_chan[b], fg_done[b]
    };

    a_fg_strobes :
    assert property (@(posedge clk) disable iff (rst) fg_strobes == fg_expected)
    else
      $error("path %0d F and G strobes %b, same-cycle decode gives %b", b, fg_strobes, fg_expected);
  end

  c_fg_upper :
  cover property (@(posedge clk) fg_load_upper[0]);

endmodule

bind fsl_dec fsl_dec_chk u_fsl_dec_chk (
    .clk(clk),
    .rst(rst),
    .dec_start(dec_start),
    .busy(busy),
    .done(done),
    .res_valid(res_valid),
    .res_check_error(res_check_error),
    .readout_start(readout_start),
    .ch_wr_en(ch_wr_en),
    .ch_wr_data(ch_wr_data),
    .sch_wr_en(sch_wr_en),
    .lm_wr_en(lm_wr_en),
    .active_sel(active_sel_reg),
    .sch_rd_en(sch_rd_en),
    .sch_write(sch_write_reg),
    .sch_write_bank(sch_write_bank_reg),
    .lm_rd_en(lm_rd_en),
    .lm_write(lm_write_reg),
    .lm_write_bank(lm_write_bank_reg),
    .second_sel(second_sel_reg),
    .first_instr(first_instr_reg),
    .second_instr(second_instr_reg),
    .sch_word1('{g_store[0].u_sch.g_flops.memory[1], g_store[1].u_sch.g_flops.memory[1]}),
    .split_valid(split_valid),
    .upd_valid(upd_valid),
    .fold_valid(fold_valid_reg)
);

bind fsl_dec_seq fsl_dec_seq_chk #(
    .SCH_AW (SCH_AW),
    .SRAM_AW(SRAM_AW),
    .BANKS  (BANKS)
) u_fsl_dec_seq_chk (
    .clk(clk),
    .rst(rst),
    .dec_start(dec_start),
    .first_instr(first_instr),
    .sch_rd_en(sch_rd_en),
    .sch_rd_addr(sch_rd_addr),
    .instr_reg(instr_reg),
    .state_reg(state_reg),
    .step_reg(step_reg),
    .phase_reg(phase_reg),
    .beat_reg(beat_reg),
    .fg_load_reg(fg_load_reg),
    .fg_load_upper(fg_load_upper),
    .fg_load_lower(fg_load_lower),
    .fg_compute(fg_compute),
    .fg_use_chan(fg_use_chan),
    .fg_done(fg_done),
    .sram_ce(sram_ce),
    .sram_we(sram_we),
    .sram_addr(sram_addr),
    .consume(consume),
    .head_end(head_end),
    .queue_count_reg(queue_count_reg),
    .fetch_inflight_reg(fetch_inflight_reg),
    .n_log(n_log),
    .k(k),
    .readout_start(readout_start),
    .done(done)
);
