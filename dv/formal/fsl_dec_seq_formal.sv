`include "fsl_defs.vh"

module fsl_dec_seq_formal #(
    parameter int N_LOG_MIN = 3,
    parameter int N_LOG_MAX = 5,
    parameter int SCH_AW = 9,
    parameter bit COVERS = 1
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    dec_start,
    input logic [            28:0] first_instr,
    input logic [             3:0] start_n_log,
    input logic [  `FSL_K_W-1:0]   start_k,
    input logic [`FSL_INSTR_W-1:0] sch_rdata
);

  `include "fsl_cost.svh"

  localparam int SRAM_AW = 1;
  localparam int LM_AW = 2;
  localparam int CH_WORD_AW = 1;

  // active job parameters, taken at dec_start as the engine does
  logic [3:0] n_log_reg;
  logic [`FSL_K_W-1:0] k_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_log_reg <= '0;
      k_reg <= '0;
    end else if (dec_start) begin
      n_log_reg <= start_n_log;
      k_reg <= start_k;
    end
  end

  logic sch_rd_en;
  logic [SCH_AW-1:0] sch_rd_addr;
  logic [`FSL_OP_W-1:0] op;
  logic [3:0] stage;
  logic [`FSL_LEAF_W-1:0] leaf;
  logic [`FSL_LEAF_TYPE_W-1:0] ltype;
  logic [`FSL_CIDX_W-1:0] cidx;
  logic readout_start;
  logic done;
  logic busy;

  fsl_dec_seq #(
      .SCH_AW(SCH_AW),
      .SRAM_AW(SRAM_AW),
      .LM_AW(LM_AW),
      .CH_WORD_AW(CH_WORD_AW)
  ) dut (
      .clk(clk),
      .rst(rst),
      .dec_start(dec_start),
      .first_instr(first_instr),
      .n_log(n_log_reg),
      .start_n_log(start_n_log),
      .k(k_reg),
      .sch_rd_en(sch_rd_en),
      .sch_rd_addr(sch_rd_addr),
      .sch_rdata(sch_rdata),
      .op(op),
      .stage(stage),
      .leaf(leaf),
      .ltype(ltype),
      .cidx(cidx),
      .ch_rd_en(),
      .ch_rd_word(),
      .fg_load_reg(),
      .fg_load_upper(),
      .fg_load_lower(),
      .fg_compute(),
      .fg_use_chan(),
      .fg_done(),
      .beta_load(),
      .beta_beat(),
      .sram_ce(),
      .sram_we(),
      .sram_addr(),
      .node_load(),
      .pen_issue(),
      .upd_issue(),
      .x_init_zero(),
      .x_init_node(),
      .x_set_pc(),
      .combine(),
      .commit(),
      .u_compute(),
      .fold_next(),
      .fold_issue(),
      .fold_beat(),
      .lm_rd_en(),
      .lm_rd_word(),
      .readout_start(readout_start),
      .done(done),
      .busy(busy)
  );

  logic word_valid;
  logic [`FSL_INSTR_W-1:0] word;
  logic end_now;
  logic [15:0] t_core_now;
  logic end_held;
  logic [15:0] t_core_held;
  logic fetch_in_order;

  fsl_schedule_legal #(
      .SCH_AW(SCH_AW)
  ) u_legal (
      .clk(clk),
      .rst(rst),
      .dec_start(dec_start),
      .start_n_log(start_n_log),
      .first_instr(first_instr),
      .sch_rd_en(sch_rd_en),
      .sch_rd_addr(sch_rd_addr),
      .sch_rdata(sch_rdata),
      .word_valid(word_valid),
      .word(word),
      .end_now(end_now),
      .t_core_now(t_core_now),
      .end_held(end_held),
      .t_core_held(t_core_held),
      .fetch_in_order(fetch_in_order)
  );

  // inputs: reset first, a job only when the engine is free, N and K in range
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
    if (dec_start) begin
      assume (!busy || done);
      assume (int'(start_n_log) >= N_LOG_MIN && int'(start_n_log) <= N_LOG_MAX);
      assume (int'(start_k) <= `FSL_K_MAX);
    end
  end

  // reference timeline: instruction i runs for exactly its cost, the first one
  // from dec_start + 1, read-out starts after the last one and done T_out later
  localparam logic [1:0] REF_IDLE = 2'd0;
  localparam logic [1:0] REF_RUN = 2'd1;
  localparam logic [1:0] REF_OUT = 2'd2;
  localparam int FIFO_DEPTH = 4;

  wire [15:0] t_out = 16'd6 + 16'(k_reg[7:3]) + 16'(k_reg[2:0] != 3'd0);

  logic [1:0] ref_phase;
  logic [`FSL_INSTR_W-1:0] ref_word;
  logic [15:0] ref_left;
  logic [15:0] out_left;
  logic [`FSL_INSTR_W-1:0] fifo[FIFO_DEPTH];
  logic [2:0] fifo_count;
  logic [15:0] since;

  wire push = word_valid && !dec_start;
  wire step_end = (ref_phase == REF_RUN) && (ref_left == 16'd1);
  wire have_next = (fifo_count != 3'd0) || push;
  wire [`FSL_INSTR_W-1:0] next_word = (fifo_count != 3'd0) ? fifo[0] : word;
  wire next_end = (next_word[3:0] == `FSL_OP_END);

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_phase <= REF_IDLE;
      fifo_count <= '0;
      since <= '0;
    end else if (dec_start) begin
      ref_phase <= REF_RUN;
      ref_word <= {3'b000, first_instr};
      ref_left <= 16'(cost({3'b000, first_instr}, start_n_log));
      fifo_count <= '0;
      since <= 16'd1;
    end else begin
      if (since != 16'hffff) since <= since + 16'd1;

      // words in arrival order
      if (step_end && fifo_count != 3'd0) begin
        for (int i = 0; i < FIFO_DEPTH - 1; i++) fifo[i] <= fifo[i+1];
        if (push) fifo[fifo_count-3'd1] <= word;
      end else if (push && !step_end) begin
        fifo[fifo_count] <= word;
      end
      fifo_count <= fifo_count + 3'(push) - 3'(step_end && have_next);

      if (step_end) begin
        ref_word <= next_word;
        if (next_end) begin
          ref_phase <= REF_OUT;
          out_left <= t_out;
        end else begin
          ref_left <= 16'(cost(next_word, n_log_reg));
        end
      end else if (ref_phase == REF_RUN) begin
        ref_left <= ref_left - 16'd1;
      end

      if (ref_phase == REF_OUT) begin
        if (out_left == 16'd0) ref_phase <= REF_IDLE;
        else out_left <= out_left - 16'd1;
      end
    end
  end

  // cost still ahead of the reference, for the closed-form check below
  logic [15:0] queued_cost;

  always_comb begin
    queued_cost = '0;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (3'(i) < fifo_count) queued_cost = queued_cost + 16'(cost(fifo[i], n_log_reg));
    end
  end

  wire checking = started && !rst;
  wire running = (ref_phase == REF_RUN);
  wire reading = (ref_phase == REF_OUT);
  wire [15:0] t_core_total = dec_start ? t_core_held : t_core_now;
  wire end_known = dec_start ? end_held : end_now;

  // the sequencer follows the reference cycle for cycle
  a_fetch_order : assert property (@(posedge clk) !checking || fetch_in_order);
  a_no_starve : assert property (@(posedge clk) !checking || !step_end || have_next);
  a_fifo_room : assert property (@(posedge clk) !checking || !push || fifo_count < 3'(FIFO_DEPTH));
  a_instr : assert property (@(posedge clk)
      !checking || !running || (busy && {cidx, ltype, leaf, stage, op} == ref_word[28:0]));
  a_readout : assert property (@(posedge clk)
      !checking || readout_start == (reading && out_left == t_out));
  a_done : assert property (@(posedge clk) !checking || done == (reading && out_left == 16'd0));
  a_busy_out : assert property (@(posedge clk) !checking || !reading || out_left == 16'd0 || busy);

  // and its done lands on dec_start + T_core + T_out, T_core summed from the words
  a_done_closed_form : assert property (@(posedge clk)
      !checking || !done || (end_known && since == t_core_total + t_out));
  a_timeline_run : assert property (@(posedge clk)
      !checking || !running || dec_start ||
      (since + ref_left + queued_cost + (push ? 16'(cost(word, n_log_reg)) : 16'd0) ==
       t_core_now));
  a_timeline_out : assert property (@(posedge clk)
      !checking || !reading || dec_start || (end_known && since + out_left == t_core_now + t_out));

  // links from the reference to the sequencer's own state, which make the
  // timeline above inductive
  localparam logic [1:0] SEQ_IDLE = 2'd0;
  localparam logic [1:0] SEQ_RUN = 2'd1;
  localparam logic [1:0] SEQ_OUT = 2'd2;

  logic fifo_shapes_ok;
  logic fifo_matches;
  logic fifo_has_end;

  always_comb begin
    fifo_shapes_ok = 1'b1;
    fifo_matches = 1'b1;
    fifo_has_end = 1'b0;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (3'(i) < fifo_count) begin
        if (!shape_ok(fifo[i], n_log_reg)) fifo_shapes_ok = 1'b0;
        if (fifo[i][3:0] == `FSL_OP_END) begin
          fifo_has_end = 1'b1;
          if (3'(i) != fifo_count - 3'd1) fifo_shapes_ok = 1'b0;
        end
        if (i < 2 && dut.queue_reg[i] != fifo[i]) fifo_matches = 1'b0;
      end
    end
  end

  wire [1:0] seq_state = dut.state_reg;

  a_link_state : assert property (@(posedge clk)
      !checking || seq_state == (running ? SEQ_RUN : (reading && out_left != 16'd0) ? SEQ_OUT : SEQ_IDLE));
  a_link_instr : assert property (@(posedge clk)
      !checking || !running || (dut.instr_reg == ref_word[28:0] && ref_word[31:29] == 3'b000 &&
                                shape_ok(ref_word, n_log_reg) && ref_word[3:0] != `FSL_OP_END &&
                                ref_left != 16'd0 && ref_left <= 16'(cost(ref_word, n_log_reg)) &&
                                16'(dut.step_reg) + ref_left == 16'(cost(ref_word, n_log_reg))));
  a_link_out : assert property (@(posedge clk)
      !checking || (16'(dut.out_count_reg) == ((reading && out_left < t_out) ? out_left : 16'd0) &&
                    (!reading || out_left <= t_out)));
  a_link_fetch : assert property (@(posedge clk)
      !checking || (dut.fetch_inflight_reg == u_legal.fetch_d1 &&
                    dut.fetch_addr_reg == u_legal.next_addr_reg));
  a_link_queue : assert property (@(posedge clk)
      !checking || !running || (fifo_shapes_ok && fifo_matches && u_legal.active_reg &&
                                fifo_count <= 3'(dut.queue_count_reg) &&
                                3'(dut.queue_count_reg) + 3'(dut.fetch_inflight_reg) <= 3'd2 &&
                                u_legal.end_reg == fifo_has_end &&
                                (fifo_has_end || fifo_count == 3'(dut.queue_count_reg))));
  a_link_job : assert property (@(posedge clk)
      !checking || !(running || reading) ||
      (int'(n_log_reg) >= N_LOG_MIN && int'(n_log_reg) <= N_LOG_MAX &&
       int'(k_reg) <= `FSL_K_MAX && u_legal.n_reg == n_log_reg));
  a_link_walk : assert property (@(posedge clk)
      !checking || !u_legal.active_reg ||
      (u_legal.want_stage_reg <= u_legal.n_reg &&
       (u_legal.want_reg == 2'd0 || u_legal.want_reg == 2'd3 || u_legal.want_stage_reg != 4'd0)));
  a_link_end : assert property (@(posedge clk) !checking || !reading || u_legal.end_reg);
  a_link_since : assert property (@(posedge clk)
      !checking || dec_start || (!running || since <= t_core_now) &&
      (!reading || since <= t_core_now + t_out));

  // the registered F and G strobes equal their decode of the running instruction and step
  wire fg_running = (seq_state == SEQ_RUN) && (op == `FSL_OP_F || op == `FSL_OP_G);
  wire fg_chan = (stage == n_log_reg);
  wire fg_sram = (stage >= 4'd7) && !fg_chan;
  wire fg_reg = !fg_chan && !fg_sram;
  wire [8:0] fg_step = dut.step_reg;
  wire [1:0] fg_phase = dut.phase_reg;
  wire [3:0] fg_beat = dut.beat_reg;
  wire [3:0] fg_beats = (stage >= 4'd7) ? 4'd1 << (stage - 4'd7) : 4'd1;
  wire fg_in_range = (fg_beat < fg_beats);

  a_fg_load_reg : assert property (@(posedge clk)
      !checking || dut.fg_load_reg == (fg_running && fg_reg && fg_step == 9'd0));
  a_fg_load_upper : assert property (@(posedge clk)
      !checking || dut.fg_load_upper == (fg_running && fg_sram && fg_phase == 2'd1 && fg_in_range));
  a_fg_load_lower : assert property (@(posedge clk)
      !checking || dut.fg_load_lower == (fg_running && fg_sram && fg_phase == 2'd2 && fg_in_range));
  a_fg_compute : assert property (@(posedge clk)
      !checking || dut.fg_compute == (fg_running &&
                                      ((fg_reg && fg_step == 9'd1) ||
                                       (fg_chan && fg_step != 9'd0 && fg_step <= 9'(fg_beats)) ||
                                       (fg_sram && fg_phase == 2'd0 && fg_beat != 4'd0))));
  a_fg_use_chan : assert property (@(posedge clk) !checking || dut.fg_use_chan == fg_chan);
  a_fg_done : assert property (@(posedge clk)
      !checking || dut.fg_done == (fg_running && 10'(fg_step) + 10'd1 == cost(
      {3'b000, dut.instr_reg}, n_log_reg
  )));

  always_comb begin
    if (COVERS && checking) begin
      c_done : cover (done && n_log_reg == 4'(N_LOG_MAX));
      c_back_to_back : cover (done && dec_start);
      c_long : cover (done && since >= 16'd40);
    end
  end

endmodule
