`include "fsl_defs.vh"

module fsl_sched_decide_formal #(
    parameter int ENGINES = 2,
    parameter int ENGINE_W = 1,
    parameter int CYCLE_W = 16,
    parameter int N_STROBE = 4,
    parameter int C_SCH = 32,
    parameter int DEPTH = 2,
    parameter int STROBE_GAP = 16,
    parameter int COVERS = 1,
    parameter bit INVARIANTS = 1
) (
    input logic clk,
    input logic rst,
    input logic symbol_strobe,

    // queue head, read on the cycle after head_re
    input logic head_available,
    input logic [31:0] head_start,
    input logic [29:0] head_budget,
    input logic head_refuse,
    input logic [`FSL_STATUS_W-1:0] head_status,
    input logic [15:0] head_t_rr,
    input logic [15:0] head_t_load,
    input logic [15:0] head_t_exec
);

  // the load-start harness's window: every stamp of its contract lies within
  // WINDOW cycles of the ones it is compared with
  localparam int WINDOW = 32;
  localparam int LIMIT = WINDOW / 2;
  localparam int AHEAD = LIMIT - 4;
  localparam int HOLD = 1 << (CYCLE_W - 2);
  localparam int PAST = N_STROBE * STROBE_GAP + 8;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  always_comb begin
    if (!started) assume (rst);
  end

  logic [CYCLE_W-1:0] now;

  always_ff @(posedge clk) begin
    if (rst) now <= '0;
    else now <= now + 1'b1;
  end

  // serial order of cycle stamps within the window
  function automatic logic ahead(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier,
                                 int unsigned least);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference >= CYCLE_W'(least) && difference < CYCLE_W'(WINDOW);
  endfunction

  // a stamp at most PAST cycles back or less than WINDOW ahead
  function automatic logic recent(logic [CYCLE_W-1:0] stamp, logic [CYCLE_W-1:0] base);
    logic [CYCLE_W-1:0] difference;
    difference = stamp - base + CYCLE_W'(PAST);
    return difference < CYCLE_W'(PAST + WINDOW);
  endfunction

  function automatic logic not_before(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference < CYCLE_W'(2 * HOLD);
  endfunction

  // timer: a strobe at least every STROBE_GAP cycles, each carrying the next
  // slot_time
  logic [31:0] slot_next;
  logic [7:0] quiet;

  always_ff @(posedge clk) begin
    if (rst) begin
      quiet <= '0;
    end else begin
      quiet <= symbol_strobe ? 8'd0 : quiet + 8'd1;
      if (symbol_strobe) slot_next <= slot_next + 32'd1;
    end
  end

  always_comb begin
    if (checking && quiet >= 8'(STROBE_GAP - 1)) assume (symbol_strobe);
  end

  wire [CYCLE_W-1:0] cycle;
  wire [CYCLE_W-1:0] cycle_plus_adm;
  wire [CYCLE_W-1:0] cycle_plus_sch;
  wire latest_seen;
  wire [CYCLE_W-1:0] latest_cycle;
  wire [31:0] latest_slot;
  wire [N_STROBE-1:0] kept_valid;
  wire [N_STROBE-1:0] kept_held;
  wire [CYCLE_W*N_STROBE-1:0] kept_cycle;
  wire [CYCLE_W*N_STROBE-1:0] kept_cycle_adm;
  wire [32*N_STROBE-1:0] kept_slot;

  fsl_sched_timer #(
      .CYCLE_W (CYCLE_W),
      .N_STROBE(N_STROBE),
      .C_SCH   (C_SCH)
  ) u_timer (
      .clk(clk),
      .rst(rst),
      .slot_time(slot_next),
      .symbol_strobe(symbol_strobe),
      .cycle(cycle),
      .cycle_plus_adm(cycle_plus_adm),
      .cycle_plus_sch(cycle_plus_sch),
      .strobe_seen(),
      .strobe_cycle(),
      .strobe_slot(),
      .latest_seen(latest_seen),
      .latest_cycle(latest_cycle),
      .latest_slot(latest_slot),
      .kept_valid(kept_valid),
      .kept_held(kept_held),
      .kept_cycle(kept_cycle),
      .kept_cycle_adm(kept_cycle_adm),
      .kept_slot(kept_slot)
  );

  logic head_re;
  logic pop;
  logic commit;
  logic commit_reserve;
  logic [ENGINE_W-1:0] commit_engine;
  logic [CYCLE_W-1:0] commit_load_start;
  logic [CYCLE_W-1:0] commit_rr_free;
  logic [CYCLE_W-1:0] commit_dec_start;
  logic [CYCLE_W-1:0] commit_done;

  fsl_sched_admit #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W (CYCLE_W),
      .N_STROBE(N_STROBE),
      .C_SCH   (C_SCH)
  ) u_admit (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .cycle_plus_adm(cycle_plus_adm),
      .cycle_plus_sch(cycle_plus_sch),
      .latest_seen(latest_seen),
      .latest_cycle(latest_cycle),
      .latest_slot(latest_slot),
      .strobe_enter(symbol_strobe),
      .strobe_enter_slot(slot_next),
      .kept_valid(kept_valid),
      .kept_held(kept_held),
      .kept_cycle(kept_cycle),
      .kept_cycle_adm(kept_cycle_adm),
      .kept_slot(kept_slot),
      .head_available(head_available),
      .head_re(head_re),
      .pop(pop),
      .head_start(head_start),
      .head_budget(head_budget),
      .head_refuse(head_refuse),
      .head_status(head_status),
      .head_t_rr(head_t_rr),
      .head_t_load(head_t_load),
      .head_t_exec(head_t_exec),
      .head_t_sum(head_t_load + head_t_exec),
      .out_valid(),
      .out_admit(),
      .out_status(),
      .out_engine(),
      .out_tick(),
      .out_done(),
      .commit(commit),
      .commit_reserve(commit_reserve),
      .commit_engine(commit_engine),
      .commit_load_start(commit_load_start),
      .commit_rr_free(commit_rr_free),
      .commit_dec_start(commit_dec_start),
      .commit_done(commit_done),
      .commit_tick()
  );

  // pushes into the load-start queue: admissions and reservations. A push
  // waits until its load start, or leaves on the next cycle when that has
  // passed, as the load-start queue lets it
  wire push = commit || commit_reserve;
  logic [DEPTH-1:0] wait_busy;
  logic [DEPTH-1:0][CYCLE_W-1:0] wait_until;
  logic [DEPTH-1:0] wait_free;
  logic [DEPTH-1:0] wait_pick;
  logic [$clog2(DEPTH+1)-1:0] waiting;

  always_comb begin
    waiting = '0;
    wait_pick = '0;
    for (int i = 0; i < DEPTH; i++) begin
      wait_free[i] = !wait_busy[i] || now == wait_until[i];
      waiting = waiting + $bits(waiting)'(wait_busy[i]);
    end
    for (int i = DEPTH - 1; i >= 0; i--) if (wait_free[i]) wait_pick = DEPTH'(1) << i;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_busy <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (wait_busy[i] && now == wait_until[i]) wait_busy[i] <= 1'b0;
        if (push && wait_pick[i]) begin
          wait_busy[i] <= 1'b1;
          wait_until[i] <= ahead(commit_load_start, now, 1) ? commit_load_start : now + 1'b1;
        end
      end
    end
  end

  // intake: a job is read only when the load-start queue will have room for
  // it and for the decision in flight
  wire deciding = u_admit.s1_valid || u_admit.s2_valid || u_admit.s3_valid;

  always_comb begin
    if (head_re) assume (32'(waiting) + 32'(deciding) < DEPTH);
  end

  // the head's figures as the queue holds them: T_rr of at least 2 cycles,
  // T_load at least T_rr, all durations and the budget below half the window;
  // START within a few strobes of the next one
  wire [31:0] start_offset = head_start - slot_next;

  always_comb begin
    if (u_admit.loading_reg) begin
      assume (head_t_rr >= 16'd2 && head_t_rr < 16'(LIMIT));
      assume (head_t_load >= head_t_rr && head_t_load < 16'(LIMIT));
      assume (head_t_exec != 16'd0 && head_t_exec < 16'(LIMIT));
      assume (head_budget < 30'(LIMIT));
      assume (start_offset + 32'd5 < 32'd10);
    end
  end

  // the head's engine time, as the queue hands it to the load-start queue
  logic [15:0] job_t_exec;
  logic [15:0] decided_t_exec;

  always_ff @(posedge clk) begin
    if (u_admit.loading_reg) job_t_exec <= head_t_exec;
    if (pop) decided_t_exec <= job_t_exec;
  end

  // the last push, and the last admission of each engine
  logic push_seen;
  logic [CYCLE_W-1:0] last_load_start;
  logic last_waiting;
  logic [7:0] since_push;
  logic [ENGINES-1:0] engine_open;
  logic [ENGINES-1:0][CYCLE_W-1:0] engine_dec_start;
  logic [ENGINES-1:0][CYCLE_W-1:0] engine_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      push_seen <= 1'b0;
      last_waiting <= 1'b0;
      since_push <= '0;
      engine_open <= '0;
    end else begin
      if (since_push != 8'hff) since_push <= since_push + 8'd1;
      if (last_waiting && now == last_load_start) last_waiting <= 1'b0;
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_open[e] && now == engine_done[e]) engine_open[e] <= 1'b0;
      end
      if (push) begin
        push_seen <= 1'b1;
        since_push <= 8'd1;
        last_load_start <= commit_load_start;
        last_waiting <= ahead(commit_load_start, now, 1);
      end
      if (commit) begin
        engine_open[commit_engine] <= 1'b1;
        engine_dec_start[commit_engine] <= commit_dec_start;
        engine_done[commit_engine] <= commit_done;
      end
    end
  end

  // the contract that fsl_sched_issue_formal assumes, on every push
  a_one_push : assert property (@(posedge clk) !checking || !(commit && commit_reserve));
  a_push_spacing : assert property (@(posedge clk)
      !checking || !push || !push_seen || since_push >= 8'd4);
  a_room : assert property (@(posedge clk) !checking || !push || 32'(waiting) < DEPTH);
  a_engine : assert property (@(posedge clk) !checking || !push || 32'(commit_engine) < ENGINES);
  a_admit_stamps : assert property (@(posedge clk)
      !checking || !commit ||
      (ahead(commit_load_start, now, 1) && ahead(commit_rr_free, commit_load_start, 2) &&
       ahead(commit_dec_start, commit_rr_free, 0) &&
       commit_done - commit_dec_start == CYCLE_W'(decided_t_exec) && ahead(commit_done, now, 0)));
  a_reserve_stamps : assert property (@(posedge clk)
      !checking || !commit_reserve ||
      (recent(commit_load_start, now) && recent(commit_rr_free, now) &&
       recent(commit_dec_start, now) && recent(commit_done, now) &&
       CYCLE_W'(commit_rr_free - commit_load_start) >= CYCLE_W'(2) &&
       not_before(commit_rr_free, commit_load_start) && not_before(commit_dec_start, commit_rr_free) &&
       commit_done - commit_dec_start == CYCLE_W'(decided_t_exec)));
  a_load_order : assert property (@(posedge clk)
      !checking || !push || !last_waiting || ahead(commit_load_start, last_load_start, 1));
  a_engine_order : assert property (@(posedge clk)
      !checking || !push || !engine_open[commit_engine] ||
      (ahead(commit_load_start, engine_dec_start[commit_engine], 0) &&
       ahead(commit_dec_start, engine_done[commit_engine], 0)));


  // induction strengthening, each term also proved: the timer and the kept
  // strobes follow the strobes, every stamp lies in its window with its busy
  // flag set exactly while it is ahead, the head is decided within AGE_MAX
  // cycles of its read, and the harness's records of the last push and of
  // each engine's last admission match the stamps
  localparam int AGE_MAX = ((C_SCH + 1 > 6 * STROBE_GAP) ? C_SCH + 1 : 6 * STROBE_GAP) + 1;

  // a stamp held at most HOLD cycles back and at most most_ahead ahead, busy
  // exactly while it has not passed
  function automatic logic stamp_ok(logic busy, logic held, logic [CYCLE_W-1:0] stamp,
                                    logic [7:0] most_ahead);
    logic [CYCLE_W-1:0] ahead_by;
    ahead_by = stamp - now;
    return (!busy || held) &&
        (!held || (CYCLE_W'(ahead_by + CYCLE_W'(HOLD)) <= CYCLE_W'(HOLD) + CYCLE_W'(most_ahead) &&
                   busy == (ahead_by <= CYCLE_W'(most_ahead))));
  endfunction

  function automatic logic ahead_of(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference != '0 && !difference[CYCLE_W-1];
  endfunction

  function automatic logic reached(logic [31:0] start, logic [31:0] slot);
    logic [31:0] distance;
    distance = start - slot;
    return distance == 32'd0 || distance[31];
  endfunction

  // the head since its read
  logic [7:0] loaded_age;
  logic [7:0] loaded_strobes;
  logic [31:0] loaded_offset;
  logic [CYCLE_W-1:0] last_rr_free;

  always_ff @(posedge clk) begin
    if (u_admit.loading_reg) begin
      loaded_age <= 8'd0;
      loaded_strobes <= 8'(symbol_strobe);
      loaded_offset <= start_offset;
    end else begin
      if (loaded_age != 8'hff) loaded_age <= loaded_age + 8'd1;
      if (symbol_strobe && loaded_strobes != 8'hff) loaded_strobes <= loaded_strobes + 8'd1;
    end
    if (push) last_rr_free <= commit_rr_free;
  end

  // timer and kept strobes
  logic kept_ok;

  always_comb begin
    kept_ok = u_timer.cycle == now && u_timer.cycle_plus_adm == now + CYCLE_W'(4) &&
        u_timer.cycle_plus_sch == now + CYCLE_W'(C_SCH) && quiet < 8'(STROBE_GAP) &&
        u_timer.strobe_seen == kept_valid[0] && kept_held == kept_valid;
    if (kept_valid[0]) begin
      kept_ok &= u_timer.strobe_cycle == kept_cycle[0+:CYCLE_W] &&
          u_timer.strobe_slot == kept_slot[0+:32] &&
          now - kept_cycle[0+:CYCLE_W] == CYCLE_W'(quiet) + CYCLE_W'(1);
    end else begin
      kept_ok &= now == CYCLE_W'(quiet);
    end
    for (int k = 0; k < N_STROBE; k++) begin
      if (kept_valid[k]) begin
        kept_ok &= kept_cycle_adm[CYCLE_W*k+:CYCLE_W] == kept_cycle[CYCLE_W*k+:CYCLE_W] + CYCLE_W'(4) &&
            kept_slot[32*k+:32] == slot_next - 32'(k + 1);
      end
      if (k > 0 && kept_valid[k]) begin
        kept_ok &= kept_valid[k-1] &&
            kept_cycle[CYCLE_W*(k-1)+:CYCLE_W] - kept_cycle[CYCLE_W*k+:CYCLE_W] != '0 &&
            kept_cycle[CYCLE_W*(k-1)+:CYCLE_W] - kept_cycle[CYCLE_W*k+:CYCLE_W] <=
            CYCLE_W'(STROBE_GAP);
      end
    end
  end

  a_kept : assert property (@(posedge clk) !INVARIANTS || !checking || kept_ok);

  // free-time stamps, no further ahead while a decision is in flight than on
  // its decision cycle
  logic stamps_ok;
  wire [2:0] lag = u_admit.s1_valid ? 3'd1 : u_admit.s2_valid ? 3'd2 : u_admit.s3_valid ? 3'd3 : 3'd0;
  wire [7:0] stamp_ahead = 8'(AHEAD) - 8'(lag);

  always_comb begin
    stamps_ok = (!u_admit.prev_busy ||
                 (CYCLE_W'(u_admit.prev_stamp - now) <= CYCLE_W'(3) &&
                  (u_admit.prev_stamp != now + CYCLE_W'(3) || u_admit.s1_valid) &&
                  (u_admit.prev_stamp != now + CYCLE_W'(2) || u_admit.s2_valid) &&
                  (u_admit.prev_stamp != now + CYCLE_W'(1) || u_admit.s3_valid))) &&
        stamp_ok(u_admit.rr_busy, u_admit.rr_held, u_admit.rr_stamp, stamp_ahead) &&
        stamp_ok(u_admit.u_late.term_busy, u_admit.u_late.term_held, u_admit.u_late.term_stamp,
                 8'(C_SCH));
    for (int e = 0; e < ENGINES; e++) begin
      stamps_ok &= stamp_ok(u_admit.shadow_busy[e], u_admit.shadow_held[e],
                            u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W], stamp_ahead) &&
          stamp_ok(u_admit.engine_busy[e], u_admit.engine_held[e],
                   u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W], stamp_ahead);
    end
  end

  a_stamps : assert property (@(posedge clk) !INVARIANTS || !checking || stamps_ok);

  // one decision in flight, C_ADM after the one before
  wire [1:0] in_flight = 2'(u_admit.s1_valid) + 2'(u_admit.s2_valid) + 2'(u_admit.s3_valid);

  a_flight : assert property (@(posedge clk)
      !INVARIANTS || !checking ||
      ((!u_admit.s1_valid || (u_admit.prev_busy && u_admit.prev_stamp == now + CYCLE_W'(3) &&
                              (!push_seen || since_push >= 8'd2))) &&
       (!u_admit.s2_valid || (u_admit.prev_busy && u_admit.prev_stamp == now + CYCLE_W'(2) &&
                              (!push_seen || since_push >= 8'd3))) &&
       (!u_admit.s3_valid || (u_admit.prev_busy && u_admit.prev_stamp == now + CYCLE_W'(1) &&
                              (!push_seen || since_push >= 8'd4))) &&
       (!push_seen || since_push != 8'd0) &&
       !(u_admit.loading_reg && u_admit.loaded_reg) &&
       !(u_admit.loading_reg && u_admit.s1_valid) &&
       !(u_admit.loaded_reg && (u_admit.s1_valid || u_admit.s2_valid)) &&
       32'(waiting) + 32'(in_flight) + 32'(u_admit.loading_reg || u_admit.loaded_reg) <= DEPTH));


  // schedule term: its sums, the late job's new term on the cycle after its
  // decision, and the entries after the term once the term has settled
  wire [CYCLE_W-1:0] term_stamp = u_admit.u_late.term_stamp;
  wire term_held = u_admit.u_late.term_held;
  wire term_settled = !u_admit.s1_valid && !u_admit.s2_valid;
  logic after_ok;

  always_comb begin
    after_ok = 1'b1;
    for (int k = 0; k < N_STROBE; k++) begin
      after_ok &= u_admit.u_late.after_reg[k] == (kept_valid[k] &&
          (!term_held || ahead_of(kept_cycle[CYCLE_W*k+:CYCLE_W], term_stamp)));
    end
  end

  a_term : assert property (@(posedge clk)
      !INVARIANTS || !checking ||
      ((!u_admit.u_late.late_term_reg || (u_admit.s1_valid && (!u_admit.u_late.late_term_held_reg ||
        (CYCLE_W'(u_admit.u_late.late_term_value_reg - now + CYCLE_W'(HOLD)) >= CYCLE_W'(C_SCH - 2) &&
         CYCLE_W'(u_admit.u_late.late_term_value_reg - now + CYCLE_W'(HOLD)) <=
         CYCLE_W'(HOLD + C_SCH - 1))))) &&
       (!term_settled || ((!term_held || (u_admit.u_late.term_adm_reg == term_stamp + CYCLE_W'(4) &&
                                          u_admit.u_late.term_sch_reg == term_stamp + CYCLE_W'(C_SCH))) &&
                          after_ok))));


  // the first decision stage against the stamps, which no push changes
  // before the commit
  localparam logic [1:0] CLASS_RUN = 2'd2;
  localparam logic [1:0] CLASS_RESERVE = 2'd3;

  wire [CYCLE_W-1:0] s1_base = u_admit.s1_base_start;
  wire [CYCLE_W-1:0] t_rr_now = CYCLE_W'(u_admit.t_rr_reg);
  wire [CYCLE_W-1:0] t_load_now = CYCLE_W'(u_admit.t_load_reg);
  wire [CYCLE_W-1:0] t_exec_now = CYCLE_W'(u_admit.t_exec_reg);
  wire [CYCLE_W-1:0] t_sum_now = CYCLE_W'(u_admit.t_sum_reg);
  wire s1_run = u_admit.s1_class == CLASS_RUN;
  logic stage_ok;

  always_comb begin
    stage_ok = (s1_run ? s1_base == now + CYCLE_W'(3) :
                (CYCLE_W'(s1_base - u_admit.s1_tick) >= CYCLE_W'(4) &&
                 CYCLE_W'(s1_base - u_admit.s1_tick) <= CYCLE_W'(PAST) &&
                 CYCLE_W'(s1_base - now + CYCLE_W'(PAST)) <= CYCLE_W'(PAST + 2))) &&
        CYCLE_W'(now - u_admit.s1_tick) != '0 &&
        CYCLE_W'(now - u_admit.s1_tick) <= CYCLE_W'(s1_run ? STROBE_GAP + 1 : N_STROBE * STROBE_GAP + 1) &&
        u_admit.s1_deadline == u_admit.s1_tick + CYCLE_W'(u_admit.budget_reg) &&
        u_admit.s1_base_end == s1_base + t_load_now && u_admit.s1_base_rr == s1_base + t_rr_now &&
        u_admit.s1_base_done == s1_base + t_sum_now &&
        u_admit.s1_rr_start == u_admit.rr_stamp &&
        u_admit.s1_rr_end == u_admit.rr_stamp + t_load_now &&
        u_admit.s1_rr_rr == u_admit.rr_stamp + t_rr_now &&
        u_admit.s1_rr_done == u_admit.rr_stamp + t_sum_now &&
        u_admit.s1_rr_later == (u_admit.rr_held && ahead_of(u_admit.rr_stamp, s1_base));
    for (int e = 0; e < ENGINES; e++) begin
      stage_ok &= u_admit.s1_shadow_start[e] == u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W] &&
          u_admit.s1_shadow_end[e] == u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_load_now &&
          u_admit.s1_shadow_rr[e] == u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_rr_now &&
          u_admit.s1_shadow_done[e] == u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_sum_now &&
          u_admit.s1_shadow_later[e] == (u_admit.shadow_held[e] &&
                                         ahead_of(u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W], s1_base)) &&
          u_admit.s1_shadow_over_rr[e] ==
          ahead_of(u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W], u_admit.rr_stamp) &&
          u_admit.s1_engine_free[e] == u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] &&
          u_admit.s1_engine_done[e] == u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] + t_exec_now &&
          (s1_run ? u_admit.s1_engine_busy[e] == (u_admit.engine_held[e] &&
                    CYCLE_W'(u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] - now + CYCLE_W'(1)) <=
                    CYCLE_W'(AHEAD)) :
           ((!u_admit.engine_held[e] || u_admit.s1_engine_busy[e]) &&
            (!u_admit.s1_engine_busy[e] || u_admit.engine_held[e] ||
             CYCLE_W'(now - u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W]) == CYCLE_W'(HOLD + 1))));
    end
  end

  a_stage : assert property (@(posedge clk)
      !INVARIANTS || !checking || !u_admit.s1_valid ||
      (u_admit.s1_class != CLASS_RUN && u_admit.s1_class != CLASS_RESERVE) || stage_ok);


  // the second stage: each engine's load start after every held stamp that
  // it must follow, and its sums
  wire s2_run = u_admit.s2_class == CLASS_RUN;
  logic stage2_ok;

  always_comb begin
    stage2_ok = CYCLE_W'(now - u_admit.s2_tick) >= CYCLE_W'(2) &&
        CYCLE_W'(now - u_admit.s2_tick) <= CYCLE_W'(s2_run ? STROBE_GAP + 2 : N_STROBE * STROBE_GAP + 2) &&
        u_admit.s2_deadline == u_admit.s2_tick + CYCLE_W'(u_admit.budget_reg);
    for (int e = 0; e < ENGINES; e++) begin
      stage2_ok &= u_admit.s2_end[e] == u_admit.s2_start[e] + t_load_now &&
          u_admit.s2_rr[e] == u_admit.s2_start[e] + t_rr_now &&
          u_admit.s2_done[e] == u_admit.s2_start[e] + t_sum_now &&
          (s2_run ? (CYCLE_W'(u_admit.s2_start[e] - now) >= CYCLE_W'(2) &&
                     CYCLE_W'(u_admit.s2_start[e] - now) <= CYCLE_W'(LIMIT)) :
           (CYCLE_W'(u_admit.s2_start[e] - u_admit.s2_tick) >= CYCLE_W'(4) &&
            CYCLE_W'(u_admit.s2_start[e] - u_admit.s2_tick) <= CYCLE_W'(PAST + LIMIT) &&
            CYCLE_W'(u_admit.s2_start[e] - now + CYCLE_W'(PAST)) <= CYCLE_W'(PAST + LIMIT))) &&
          (!u_admit.rr_held || not_before(u_admit.s2_start[e], u_admit.rr_stamp)) &&
          (!u_admit.shadow_held[e] ||
           not_before(u_admit.s2_start[e], u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W])) &&
          u_admit.s2_engine_free[e] == u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] &&
          u_admit.s2_engine_done[e] == u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] + t_exec_now &&
          (s2_run ? u_admit.s2_engine_busy[e] == (u_admit.engine_held[e] &&
                    CYCLE_W'(u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W] - now + CYCLE_W'(2)) <=
                    CYCLE_W'(AHEAD)) :
           ((!u_admit.engine_held[e] || u_admit.s2_engine_busy[e]) &&
            (!u_admit.s2_engine_busy[e] || u_admit.engine_held[e] ||
             CYCLE_W'(now - u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W]) == CYCLE_W'(HOLD + 1) ||
             CYCLE_W'(now - u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W]) == CYCLE_W'(HOLD + 2))));
    end
  end

  a_stage2 : assert property (@(posedge clk)
      !INVARIANTS || !checking || !u_admit.s2_valid ||
      (u_admit.s2_class != CLASS_RUN && u_admit.s2_class != CLASS_RESERVE) || stage2_ok);


  // the third stage: every engine's candidate times, checked before the
  // choice. The head registers may hold the next job by now
  wire s3_run = u_admit.s3_class == CLASS_RUN;
  logic stage3_ok;

  always_comb begin
    stage3_ok = CYCLE_W'(now - u_admit.s3_tick) >= CYCLE_W'(3) &&
        CYCLE_W'(now - u_admit.s3_tick) <= CYCLE_W'(s3_run ? STROBE_GAP + 3 : N_STROBE * STROBE_GAP + 3) &&
        CYCLE_W'(u_admit.s3_deadline - u_admit.s3_tick) < CYCLE_W'(LIMIT) &&
        decided_t_exec != 16'd0 && decided_t_exec < 16'(LIMIT);
    for (int e = 0; e < ENGINES; e++) begin
      stage3_ok &= CYCLE_W'(u_admit.s3_rr[e] - u_admit.s3_start[e]) >= CYCLE_W'(2) &&
          CYCLE_W'(u_admit.s3_rr[e] - u_admit.s3_start[e]) < CYCLE_W'(LIMIT) &&
          not_before(u_admit.s3_dec[e], u_admit.s3_rr[e]) &&
          u_admit.s3_done[e] - u_admit.s3_dec[e] == CYCLE_W'(decided_t_exec) &&
          (s3_run ? (CYCLE_W'(u_admit.s3_start[e] - now) >= CYCLE_W'(1) &&
                     CYCLE_W'(u_admit.s3_start[e] - now) <= CYCLE_W'(LIMIT) &&
                     CYCLE_W'(u_admit.s3_dec[e] - now) <= CYCLE_W'(2 * LIMIT)) :
           (CYCLE_W'(u_admit.s3_start[e] - u_admit.s3_tick) >= CYCLE_W'(4) &&
            CYCLE_W'(u_admit.s3_start[e] - u_admit.s3_tick) <= CYCLE_W'(PAST + LIMIT) &&
            CYCLE_W'(u_admit.s3_start[e] - now + CYCLE_W'(PAST)) <= CYCLE_W'(PAST + LIMIT) &&
            recent(u_admit.s3_dec[e], now))) &&
          (!u_admit.rr_held || not_before(u_admit.s3_start[e], u_admit.rr_stamp)) &&
          (!u_admit.shadow_held[e] ||
           not_before(u_admit.s3_start[e], u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W])) &&
          (!u_admit.engine_held[e] ||
           not_before(u_admit.s3_dec[e], u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W]));
    end
  end

  a_stage3 : assert property (@(posedge clk)
      !INVARIANTS || !checking || !u_admit.s3_valid ||
      (u_admit.s3_class != CLASS_RUN && u_admit.s3_class != CLASS_RESERVE) || stage3_ok);

  // the head: its figures, START against the kept strobes, and its wait
  wire [31:0] head_offset = u_admit.start_reg - slot_next;
  logic head_ok;

  always_comb begin
    head_ok = u_admit.t_rr_reg >= 16'd2 && u_admit.t_rr_reg < 16'(LIMIT) &&
        u_admit.t_load_reg >= u_admit.t_rr_reg && u_admit.t_load_reg < 16'(LIMIT) &&
        u_admit.t_exec_reg != 16'd0 && u_admit.t_exec_reg < 16'(LIMIT) &&
        u_admit.t_sum_reg == u_admit.t_load_reg + u_admit.t_exec_reg &&
        u_admit.t_exec_reg == job_t_exec && u_admit.budget_reg < 30'(LIMIT) &&
        loaded_offset + 32'd5 < 32'd10 && head_offset == loaded_offset - 32'(loaded_strobes) &&
        loaded_age <= 8'(AGE_MAX) && loaded_strobes <= loaded_age + 8'd1 &&
        16'(loaded_age) <= 16'(STROBE_GAP) * 16'(loaded_strobes) + 16'(quiet) + 16'd1 &&
        (!u_admit.prev_busy || 16'(CYCLE_W'(u_admit.prev_stamp - now)) + 16'(loaded_age) <= 16'd1) &&
        (!u_admit.u_late.term_busy ||
         16'(CYCLE_W'(u_admit.u_late.term_stamp - now)) + 16'(loaded_age) <= 16'(C_SCH));
    for (int k = 0; k < N_STROBE; k++) begin
      head_ok &= (loaded_strobes <= 8'(k) || kept_valid[k]) && u_admit.u_late.reach_reg[k] ==
          (kept_valid[k] && reached(u_admit.start_reg, kept_slot[32*k+:32])) &&
          u_admit.u_late.exact_reg[k] == (kept_valid[k] && u_admit.start_reg == kept_slot[32*k+:32]);
    end
  end

  a_head : assert property (@(posedge clk) !INVARIANTS || !checking || !u_admit.loaded_reg || head_ok);

  // the decided job's figures stay in the head registers through the first two stages
  a_decided : assert property (@(posedge clk)
      !INVARIANTS || !checking || !(u_admit.s1_valid || u_admit.s2_valid) ||
      (u_admit.t_rr_reg >= 16'd2 && u_admit.t_rr_reg < 16'(LIMIT) &&
       u_admit.t_load_reg >= u_admit.t_rr_reg && u_admit.t_load_reg < 16'(LIMIT) &&
       u_admit.t_exec_reg != 16'd0 && u_admit.t_exec_reg < 16'(LIMIT) &&
       u_admit.t_sum_reg == u_admit.t_load_reg + u_admit.t_exec_reg &&
       u_admit.t_exec_reg == decided_t_exec && u_admit.budget_reg < 30'(LIMIT)));

  // the last push and each engine's last admission against the stamps
  logic links_ok;

  always_comb begin
    links_ok = (!push_seen || u_admit.rr_stamp == last_rr_free) &&
        (!last_waiting || (push_seen && u_admit.rr_held && CYCLE_W'(last_load_start - now) <= CYCLE_W'(LIMIT) &&
                           CYCLE_W'(last_rr_free - last_load_start) >= CYCLE_W'(2) &&
                           CYCLE_W'(last_rr_free - last_load_start) <= CYCLE_W'(LIMIT)));
    for (int i = 0; i < DEPTH; i++) begin
      links_ok &= !wait_busy[i] || CYCLE_W'(wait_until[i] - now) <= CYCLE_W'(LIMIT);
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_open[e]) begin
        links_ok &= push_seen && u_admit.engine_busy[e] && u_admit.shadow_held[e] &&
            CYCLE_W'(engine_done[e] - now) <= CYCLE_W'(LIMIT) &&
            CYCLE_W'(engine_done[e] - engine_dec_start[e]) < CYCLE_W'(LIMIT) &&
            not_before(u_admit.engine_stamp[CYCLE_W*e+:CYCLE_W], engine_done[e]) &&
            not_before(u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W], engine_dec_start[e]) &&
            CYCLE_W'(u_admit.shadow_stamp[CYCLE_W*e+:CYCLE_W] - engine_dec_start[e]) <= CYCLE_W'(2 * LIMIT);
      end
    end
  end

  a_links : assert property (@(posedge clk) !INVARIANTS || !checking || links_ok);

  // admissions and reservations of each engine
  logic [ENGINES-1:0][1:0] engine_commits;
  logic [1:0] reservations;

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_commits <= '0;
      reservations <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (commit && 32'(commit_engine) == e && engine_commits[e] != 2'd3) begin
          engine_commits[e] <= engine_commits[e] + 2'd1;
        end
      end
      if (commit_reserve && reservations != 2'd3) reservations <= reservations + 2'd1;
    end
  end

  always_comb begin
    if (COVERS == 1 && checking) begin
      c_two_commits_each : cover (engine_commits[0] >= 2'd2 && engine_commits[ENGINES-1] >= 2'd2);
      c_reserve : cover (commit_reserve);
      c_reserve_then_admit : cover (commit && reservations != 2'd0);
    end
    if (COVERS == 2 && checking) begin
      c_queue_full : cover (push && waiting == $bits(waiting)'(DEPTH - 1));
    end
  end

endmodule
