`include "fsl_defs.vh"

module fsl_dec_seq #(
    parameter SCH_AW = 10,
    parameter SRAM_AW = 3,
    parameter BANKS = 1,
    parameter LM_AW = 6,
    parameter CH_WORD_AW = 2
) (
    input clk,
    input rst,

    input dec_start,
    input [28:0] first_instr,
    input [`FSL_N_LOG_W-1:0] n_log,
    input [`FSL_N_LOG_W-1:0] start_n_log,
    input [`FSL_K_W-1:0] k,

    output sch_rd_en,
    output [SCH_AW-1:0] sch_rd_addr,
    input [`FSL_INSTR_W-1:0] sch_rdata,

    output [`FSL_OP_W-1:0] op,
    output [3:0] stage,
    output [`FSL_LEAF_W-1:0] leaf,
    output [`FSL_LEAF_TYPE_W-1:0] ltype,
    output [`FSL_CIDX_W-1:0] cidx,

    output ch_rd_en,
    output [CH_WORD_AW-1:0] ch_rd_word,

    output [BANKS-1:0] fg_load_reg,
    output [BANKS-1:0] fg_load_upper,
    output [BANKS-1:0] fg_load_lower,
    output [BANKS-1:0] fg_compute,
    output [BANKS-1:0] fg_use_chan,
    output [BANKS-1:0] fg_done,
    output beta_load,
    output [2:0] beta_beat,
    output [BANKS-1:0] sram_ce,
    output [BANKS-1:0] sram_we,
    output [BANKS*SRAM_AW-1:0] sram_addr,

    output node_load,
    output pen_issue,
    output upd_issue,
    output x_init_zero,
    output x_init_node,
    output x_set_pc,
    output combine,
    output commit,
    output u_compute,
    output fold_next,
    output fold_issue,
    output [2:0] fold_beat,
    output lm_rd_en,
    output [LM_AW-1:0] lm_rd_word,

    output reg readout_start,
    output reg done,
    output busy
);

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_RUN = 2'd1;
  localparam [1:0] SEQ_OUT = 2'd2;
  localparam STEP_W = 9;
  localparam [SRAM_AW-1:0] SRAM_ONE = {{(SRAM_AW - 1) {1'b0}}, 1'b1};

  reg [1:0] state_reg;
  localparam INSTR_USED_W = 29;

  reg [INSTR_USED_W-1:0] instr_reg;
  reg [STEP_W-1:0] step_reg;
  reg [3:0] beat_reg;
  reg [1:0] phase_reg;
  reg [5:0] out_count_reg;

  reg [SCH_AW-1:0] fetch_addr_reg;
  reg fetch_inflight_reg;
  reg [`FSL_INSTR_W-1:0] queue_reg[0:1];
  reg [1:0] queue_count_reg;

  // beats of a stage: 64 outputs per beat, at least one
  function automatic [3:0] beats_of;
    input [3:0] s;
    begin
      if (s >= 4'd7) beats_of = 4'd1 << (s - 4'd7);
      else beats_of = 4'd1;
    end
  endfunction

  function automatic [3:0] fold_beats_of;
    input [3:0] s;
    begin
      if (s >= 4'd3) fold_beats_of = 4'd1 << (s - 4'd3);
      else fold_beats_of = 4'd1;
    end
  endfunction

  // sram word of the first beat of a stage held in the bank
  function automatic [SRAM_AW-1:0] sram_base;
    input [3:0] s;
    begin
      sram_base = (SRAM_ONE << (s - 4'd6)) - SRAM_ONE - SRAM_ONE;
    end
  endfunction

  function automatic [STEP_W-1:0] instr_cost;
    input [`FSL_OP_W-1:0] cop;
    input [3:0] s;
    input [3:0] n;
    reg [STEP_W-1:0] leaves;
    reg [STEP_W-1:0] fold;
    reg [STEP_W-1:0] beats;
    begin
      leaves = (s <= 4'd6) ? ({{(STEP_W - 1) {1'b0}}, 1'b1} << s) : {STEP_W{1'b0}};
      fold   = `FSL_COST_FOLD_FIXED + {5'd0, fold_beats_of(s)};
      beats  = {5'd0, beats_of(s)};
      case (cop)
        `FSL_OP_F, `FSL_OP_G: begin
          if (s == n) instr_cost = `FSL_COST_FG_FIXED + beats;
          else if (s >= 4'd7) instr_cost = `FSL_COST_FG_FIXED + `FSL_COST_SRAM_BEAT * beats;
          else instr_cost = `FSL_COST_FG_FIXED;
        end
        `FSL_OP_C: instr_cost = `FSL_COST_C;
        `FSL_OP_R0: instr_cost = `FSL_COST_R0;
        `FSL_OP_PC: instr_cost = `FSL_COST_PC;
        `FSL_OP_LEAF: instr_cost = `FSL_COST_LEAF_PRE + `FSL_COST_SPLIT;
        `FSL_OP_REP: instr_cost = `FSL_COST_REP_PRE + `FSL_COST_SPLIT + fold;
        `FSL_OP_R1: instr_cost = `FSL_COST_R1_PRE + `FSL_COST_SPLIT * leaves + fold;
        `FSL_OP_SPC: instr_cost = `FSL_COST_SPC_PRE + `FSL_COST_SPLIT * (leaves - 1) + fold;
        default: instr_cost = 1;
      endcase
    end
  endfunction

  // current instruction
  wire [`FSL_OP_W-1:0] cur_op = instr_reg[`FSL_INSTR_OP];
  wire [3:0] cur_stage = instr_reg[`FSL_INSTR_STAGE];
  wire [STEP_W-1:0] cost = instr_cost(cur_op, cur_stage, n_log);
  wire run = (state_reg == SEQ_RUN);
  wire step_last = (step_reg == cost - 1'b1);

  // instruction prefetch
  wire consume = run && step_last;
  wire [1:0] avail = queue_count_reg + {1'b0, fetch_inflight_reg};
  wire bypass = consume && (queue_count_reg == 2'd0);
  wire [`FSL_INSTR_W-1:0] head = (queue_count_reg != 2'd0) ? queue_reg[0] : sch_rdata;
  wire [1:0] left_after = avail - {1'b0, consume};
  wire fetch = dec_start || (run && (left_after < 2'd2));
  wire head_end = (head[`FSL_INSTR_OP] == `FSL_OP_END);
  wire first_end = (first_instr[`FSL_INSTR_OP] == `FSL_OP_END);

  assign sch_rd_en   = fetch;
  assign sch_rd_addr = dec_start ? {{(SCH_AW - 1) {1'b0}}, 1'b1} : fetch_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= SEQ_IDLE;
      instr_reg <= {INSTR_USED_W{1'b0}};
      step_reg <= {STEP_W{1'b0}};
      beat_reg <= 4'd0;
      phase_reg <= 2'd0;
      fetch_addr_reg <= {SCH_AW{1'b0}};
      fetch_inflight_reg <= 1'b0;
      queue_count_reg <= 2'd0;
      readout_start <= 1'b0;
      done <= 1'b0;
      out_count_reg <= 6'd0;
    end else begin
      readout_start <= 1'b0;
      done <= 1'b0;
      fetch_inflight_reg <= fetch;
      if (fetch) begin
        fetch_addr_reg <= sch_rd_addr + 1'b1;
      end

      if (dec_start) begin
        instr_reg <= first_instr;
        step_reg <= {STEP_W{1'b0}};
        beat_reg <= 4'd0;
        phase_reg <= 2'd0;
        queue_count_reg <= 2'd0;
        if (first_end) begin
          state_reg <= SEQ_OUT;
          readout_start <= 1'b1;
        end else begin
          state_reg <= SEQ_RUN;
        end
      end else begin
        // queue update: drop the consumed head, keep the arriving word unless bypassed
        if (consume && !bypass) begin
          queue_reg[0] <= queue_reg[1];
        end
        if (fetch_inflight_reg && !bypass) begin
          if (queue_count_reg - {1'b0, consume} == 2'd0) begin
            queue_reg[0] <= sch_rdata;
          end else begin
            queue_reg[1] <= sch_rdata;
          end
        end
        queue_count_reg <= queue_count_reg - {1'b0, consume && !bypass} +
            {1'b0, fetch_inflight_reg && !bypass};

        if (run) begin
          if (step_last) begin
            instr_reg <= head[INSTR_USED_W-1:0];
            step_reg  <= {STEP_W{1'b0}};
            beat_reg  <= 4'd0;
            phase_reg <= 2'd0;
            if (head_end) begin
              state_reg <= SEQ_OUT;
              readout_start <= 1'b1;
            end
          end else begin
            step_reg <= step_reg + 1'b1;
            if (phase_reg == 2'd2) begin
              phase_reg <= 2'd0;
              beat_reg  <= beat_reg + 1'b1;
            end else begin
              phase_reg <= phase_reg + 1'b1;
            end
          end
        end

        // read-out length counted from readout_start
        if (readout_start) begin
          out_count_reg <= 6'd6 + {1'b0, k[7:3]} + {5'd0, (k[2:0] != 3'd0)} - 1'b1;
        end else if (out_count_reg != 6'd0) begin
          out_count_reg <= out_count_reg - 1'b1;
          if (out_count_reg == 6'd1) begin
            done <= 1'b1;
            state_reg <= SEQ_IDLE;
          end
        end
      end
    end
  end

  assign op = cur_op;
  assign stage = cur_stage;
  assign leaf = instr_reg[`FSL_INSTR_LEAF];
  assign ltype = instr_reg[`FSL_INSTR_LTYPE];
  assign cidx = instr_reg[`FSL_INSTR_CIDX];
  assign busy = (state_reg != SEQ_IDLE);

  // f and g datapath control
  wire is_fg = run && ((cur_op == `FSL_OP_F) || (cur_op == `FSL_OP_G));
  wire is_g = run && (cur_op == `FSL_OP_G);
  wire src_chan = (cur_stage == n_log);
  wire src_sram = (cur_stage >= 4'd7) && !src_chan;
  wire src_reg = !src_chan && !src_sram;
  wire [3:0] fg_beats = beats_of(cur_stage);
  wire [STEP_W-1:0] beats_wide = {5'd0, fg_beats};
  wire step_in_beats = (step_reg < beats_wide);
  wire beat_in_range = (beat_reg < fg_beats);

  assign ch_rd_en = is_fg && src_chan && step_in_beats;
  assign ch_rd_word = step_reg[CH_WORD_AW-1:0];

  assign beta_load = is_g && ((src_reg && (step_reg == 0)) || (src_chan && step_in_beats) ||
                              (src_sram && (phase_reg == 2'd2) && beat_in_range));
  assign beta_beat = src_chan ? step_reg[2:0] : beat_reg[2:0];

  // The F and G strobes and the stage RAM controls are decoded from the next cycle's
  // instruction and step, and each path registers its own copy. The copies are kept apart in
  // synthesis, which would merge them, so that no register drives more than one path's
  // enables or macros.
  wire next_same = !dec_start && run && !step_last;
  wire next_new = !dec_start && run && step_last;
  wire next_run = (dec_start && !first_end) || next_same || (next_new && !head_end);
  wire [`FSL_OP_W-1:0] next_op = dec_start ? first_instr[`FSL_INSTR_OP] :
                                 next_new ? head[`FSL_INSTR_OP] : cur_op;
  wire [3:0] next_stage = dec_start ? first_instr[`FSL_INSTR_STAGE] :
                          next_new ? head[`FSL_INSTR_STAGE] : cur_stage;
  wire [STEP_W-1:0] next_step = next_same ? step_reg + 1'b1 : {STEP_W{1'b0}};
  wire [1:0] next_phase = (next_same && (phase_reg != 2'd2)) ? phase_reg + 1'b1 : 2'd0;
  wire [3:0] next_beat = next_same ? beat_reg + {3'd0, phase_reg == 2'd2} : 4'd0;

  wire next_fg = next_run && ((next_op == `FSL_OP_F) || (next_op == `FSL_OP_G));
  // n_log takes the new job's size only after dec_start
  wire [`FSL_N_LOG_W-1:0] next_n_log = dec_start ? start_n_log : n_log;
  wire next_src_chan = (next_stage == next_n_log);
  wire next_src_sram = (next_stage >= 4'd7) && !next_src_chan;
  wire next_dest_sram = (next_stage >= 4'd8);
  wire [3:0] next_beats = beats_of(next_stage);
  wire [STEP_W-1:0] next_beats_wide = {5'd0, next_beats};
  wire next_beat_in_range = (next_beat < next_beats);

  // f and g strobes
  wire next_src_reg = !next_src_chan && !next_src_sram;
  wire next_load_reg = next_fg && next_src_reg && (next_step == 0);
  wire next_load_upper = next_fg && next_src_sram && (next_phase == 2'd1) && next_beat_in_range;
  wire next_load_lower = next_fg && next_src_sram && (next_phase == 2'd2) && next_beat_in_range;
  wire next_compute = next_fg && ((next_src_reg && (next_step == 1)) ||
      (next_src_chan && (next_step != 0) && (next_step <= next_beats_wide)) ||
      (next_src_sram && (next_phase == 2'd0) && (next_beat != 4'd0)));
  // an f or g lasts at least two cycles, so only a running one can end on the next step
  wire next_done = next_same && is_fg && (step_reg + 1'b1 == cost - 1'b1);

  genvar path;
  generate
    for (path = 0; path < BANKS; path = path + 1) begin : g_fg_path
      reg load_reg_reg;
      reg load_upper_reg;
      reg load_lower_reg;
      reg compute_reg;
      reg use_chan_reg;
      reg done_reg;

      // use_chan resets high, since the reset word's stage 0 equals the engine's reset n_log
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          load_reg_reg <= 1'b0;
          load_upper_reg <= 1'b0;
          load_lower_reg <= 1'b0;
          compute_reg <= 1'b0;
          use_chan_reg <= 1'b1;
          done_reg <= 1'b0;
        end else begin
          load_reg_reg <= next_load_reg;
          load_upper_reg <= next_load_upper;
          load_lower_reg <= next_load_lower;
          compute_reg <= next_compute;
          use_chan_reg <= next_src_chan;
          done_reg <= next_done;
        end
      end

      assign fg_load_reg[path] = load_reg_reg;
      assign fg_load_upper[path] = load_upper_reg;
      assign fg_load_lower[path] = load_lower_reg;
      assign fg_compute[path] = compute_reg;
      assign fg_use_chan[path] = use_chan_reg;
      assign fg_done[path] = done_reg;
    end
  endgenerate

  // stage RAM controls
  wire sram_read = next_fg && next_src_sram && next_beat_in_range && (next_phase != 2'd2);
  wire sram_write_sram = next_src_sram &&
      (((next_phase == 2'd2) && (next_beat != 4'd0) && next_beat_in_range) ||
       ((next_beat == next_beats) && (next_phase == 2'd1)));
  wire sram_write_chan = next_src_chan && (next_step >= 2) && (next_step <= next_beats_wide + 1'b1);
  wire sram_write = next_fg && next_dest_sram && (sram_write_sram || sram_write_chan);
  wire [SRAM_AW-1:0] sram_write_beat = next_src_chan ?
      next_step[SRAM_AW-1:0] - SRAM_ONE - SRAM_ONE : next_beat[SRAM_AW-1:0] - SRAM_ONE;
  wire [SRAM_AW-1:0] read_addr = sram_base(
      next_stage
  ) + (next_phase[0] ? next_beats[SRAM_AW-1:0] : {SRAM_AW{1'b0}}) + next_beat[SRAM_AW-1:0];
  wire [SRAM_AW-1:0] write_addr = sram_base(next_stage - 1'b1) + sram_write_beat;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_sram_bank
      reg sram_ce_reg;
      reg sram_we_reg;
      reg [SRAM_AW-1:0] sram_addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          sram_ce_reg <= 1'b0;
          sram_we_reg <= 1'b0;
        end else begin
          sram_ce_reg <= sram_read || sram_write;
          sram_we_reg <= sram_write;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        sram_addr_reg <= sram_write ? write_addr : read_addr;
      end

      assign sram_ce[bank] = sram_ce_reg;
      assign sram_we[bank] = sram_we_reg;
      assign sram_addr[bank*SRAM_AW+:SRAM_AW] = sram_addr_reg;
    end
  endgenerate

  // node control
  wire op_r0 = run && (cur_op == `FSL_OP_R0);
  wire op_rep = run && (cur_op == `FSL_OP_REP);
  wire op_r1 = run && (cur_op == `FSL_OP_R1);
  wire op_spc = run && (cur_op == `FSL_OP_SPC);
  wire op_leaf = run && (cur_op == `FSL_OP_LEAF);
  wire op_pc = run && (cur_op == `FSL_OP_PC);
  wire is_node = op_r0 || op_rep || op_r1 || op_spc || op_leaf || op_pc;
  wire is_folded = op_rep || op_r1 || op_spc;
  wire [STEP_W-1:0] node_span = (cur_stage <= 4'd6) ? ({{(STEP_W - 3) {1'b0}}, 3'd4} << cur_stage) :
      {STEP_W{1'b0}};
  wire [3:0] fold_count = fold_beats_of(cur_stage);
  wire [STEP_W-1:0] fold_start = cost - 1'b1 - {5'd0, fold_count};
  wire [STEP_W-1:0] fold_offset = step_reg - fold_start;
  wire [STEP_W-1:0] lm_offset = step_reg + 1'b1 - fold_start;
  wire in_fold = (step_reg >= fold_start) && (fold_offset < {5'd0, fold_count});
  wire in_lm_read = (step_reg + 1'b1 >= fold_start) && (lm_offset < {5'd0, fold_count});

  wire pen_r1 = op_r1 && (step_reg[1:0] == 2'd0) && (step_reg < node_span);
  wire pen_spc = op_spc && (step_reg[1:0] == 2'd3) && (step_reg + 9'd5 <= node_span);
  wire pen_rep = op_rep && (step_reg == 1);

  assign node_load = is_node && (step_reg == 0);
  assign pen_issue = pen_r1 || pen_spc || pen_rep || (op_leaf && (step_reg == 0));
  assign upd_issue = (op_r0 || op_pc || op_spc) && (step_reg == 1);
  assign x_init_zero = op_r0 && (step_reg == 0);
  assign x_init_node = (op_r1 || op_spc) && (step_reg == 2);
  assign x_set_pc = op_pc && (step_reg == 1);
  assign combine = run && (cur_op == `FSL_OP_C);
  assign commit = is_node && step_last;
  assign u_compute = is_folded && (step_reg == fold_start);
  assign fold_next = is_folded && in_fold && (step_reg != fold_start);
  assign fold_issue = is_folded && in_fold;
  assign fold_beat = fold_offset[2:0];
  assign lm_rd_en = is_folded && in_lm_read;
  assign lm_rd_word = leaf[LM_AW+2:3] + lm_offset[LM_AW-1:0];

endmodule
