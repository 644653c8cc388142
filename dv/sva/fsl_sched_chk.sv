`include "fsl_defs.vh"

// job order, completion on the predicted cycle and record contents
module fsl_sched_chk (
    input logic clk,
    input logic rst,
    input logic desc_valid_reg,
    input logic [15:0] parsed_tag,
    input logic pop,
    input logic [15:0] hold_tag_reg,
    input logic err_timing,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  logic [15:0] queued[$];
  int unsigned depth;

  always_ff @(posedge clk) begin
    if (rst) begin
      queued.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (queued.size() != 0 && queued[0] == hold_tag_reg)
        else $error("job left the queue out of ring order");
        if (queued.size() != 0) void'(queued.pop_front());
      end
      if (desc_valid_reg) queued.push_back(parsed_tag);
    end
  end

  always_comb depth = queued.size();

  // the result credits bound the queue
  a_queue_depth :
  assert property (@(posedge clk) disable iff (rst) depth <= 64);

  a_no_timing_error :
  assert property (@(posedge clk) disable iff (rst) !err_timing);

  // an engine record completes on its predicted cycle
  wire [3:0] record_status = dec_rec_data[3:0];
  wire engine_record = (record_status == `FSL_STATUS_FOUND) || (record_status == `FSL_STATUS_NOT_FOUND)
      || (record_status == `FSL_STATUS_INPUT_MISSING) || (record_status == `FSL_STATUS_INPUT_ERROR);

  a_observed_predicted :
  assert property (@(posedge clk) disable iff (rst)
                   dec_rec_valid && engine_record |-> dec_rec_data[159:128] == dec_rec_data[127:96]);

  a_refusal_unobserved :
  assert property (@(posedge clk) disable iff (rst) dec_rec_valid && !engine_record
      && (record_status != `FSL_STATUS_DONE) |-> dec_rec_data[159:128] == 32'd0);

  // encode records carry KIND and only the encoder's status codes
  wire encoder_status = (record_status == `FSL_STATUS_DONE) || (record_status == `FSL_STATUS_BUS_ERROR)
      || (record_status == `FSL_STATUS_LATE) || (record_status == `FSL_STATUS_BAD_DESCRIPTOR);

  a_record_kind :
  assert property (@(posedge clk) disable iff (rst)
                   dec_rec_valid && dec_rec_data[4] |-> encoder_status && !engine_record);

  a_decode_kind :
  assert property (@(posedge clk) disable iff (rst) dec_rec_valid && !dec_rec_data[4]
      |-> (record_status != `FSL_STATUS_DONE) && (record_status != `FSL_STATUS_BUS_ERROR));

endmodule

// decision cadence and the free-time flags
module fsl_sched_admit_chk #(
    parameter int ENGINES  = 2,
    parameter int ENGINE_W = 1,
    parameter int CYCLE_W  = 32,
    parameter int N_STROBE = 4,
    parameter int C_SCH    = 32
) (
    input logic clk,
    input logic rst,
    input logic [CYCLE_W-1:0] cycle,
    input logic decide,
    input logic prev_busy,
    input logic [CYCLE_W-1:0] prev_stamp,
    input logic rr_busy,
    input logic rr_held,
    input logic [CYCLE_W-1:0] rr_stamp,
    input logic [ENGINES-1:0] shadow_busy,
    input logic [ENGINES-1:0] shadow_held,
    input logic [CYCLE_W*ENGINES-1:0] shadow_stamp,
    input logic [ENGINES-1:0] engine_busy,
    input logic [ENGINES-1:0] engine_held,
    input logic [CYCLE_W*ENGINES-1:0] engine_stamp,
    input logic term_busy,
    input logic term_held,
    input logic [CYCLE_W-1:0] term_stamp,
    input logic admit,
    input logic reserve,
    input logic [ENGINE_W-1:0] commit_engine,
    input logic [CYCLE_W-1:0] commit_load_start,
    input logic [CYCLE_W-1:0] commit_rr_free,
    input logic [CYCLE_W-1:0] commit_dec_start,
    input logic [CYCLE_W-1:0] commit_done,
    input logic loaded,
    input logic refuse,
    input logic [31:0] start,
    input logic [29:0] budget,
    input logic [15:0] t_rr,
    input logic [15:0] t_load,
    input logic [15:0] t_exec,
    input logic strobe_enter,
    input logic [31:0] strobe_enter_slot,
    input logic out_valid,
    input logic out_admit,
    input logic [`FSL_STATUS_W-1:0] out_status
);

  localparam longint QUARTER = longint'(1) << (CYCLE_W - 2);
  localparam int KEPT = 64;

  function automatic bit ahead(logic [CYCLE_W-1:0] stamp, logic [CYCLE_W-1:0] now);
    logic [CYCLE_W-1:0] distance;
    distance = stamp - now;
    return !distance[CYCLE_W-1];
  endfunction

  function automatic bit reaches(logic [31:0] slot, logic [31:0] target);
    logic [31:0] distance;
    distance = target - slot;
    return distance == 32'd0 || distance[31];
  endfunction

  function automatic logic [CYCLE_W-1:0] low(longint value);
    return value[CYCLE_W-1:0];
  endfunction

  // The decision rule of the interface specification in unbounded true time: every strobe
  // since reset (the newest KEPT of them), the schedule term c, the previous decision and the
  // free-times as true cycles. A late job's reservation uses the free-times as they are,
  // because a value more than 2^(CYCLE_W-2) behind d_k is before s_k + D_ADM anyway.
  longint now;
  longint strobe_cycle[$];
  logic [31:0] strobe_slot[$];
  bit monotone;
  int unsigned strobes_taken;
  bit term_present;
  longint term_value;
  bit decided_once;
  longint last_decision;
  bit waiting;
  longint ready_cycle;
  bit rr_present;
  longint rr_free;
  bit shadow_present[ENGINES];
  longint shadow_free[ENGINES];
  bit engine_present[ENGINES];
  longint engine_free[ENGINES];

  // the kept strobes, and this cycle's strobe as the last one when there is one
  function automatic int strobes(bit with_now);
    return strobe_cycle.size() + int'(with_now && strobe_enter);
  endfunction

  function automatic longint strobe_at(int index);
    return index < strobe_cycle.size() ? strobe_cycle[index] : now;
  endfunction

  function automatic logic [31:0] slot_at(int index);
    return index < strobe_cycle.size() ? strobe_slot[index] : strobe_enter_slot;
  endfunction

  // latest strobe on cycle at, or -1
  function automatic int latest_on(longint at, bit with_now);
    int found;
    found = -1;
    for (int i = 0; i < strobes(with_now); i++) begin
      if (strobe_at(i) <= at) found = i;
    end
    return found;
  endfunction

  // s_k of the head job as far as it is known on this cycle
  bit ref_ready;
  longint ref_r;
  bit ref_term;
  bit ref_known;
  longint ref_s;
  bit ref_due;

  always_comb begin
    int latest;
    longint a;
    bit found;
    found = 1'b0;
    a = 0;
    latest = -1;
    ref_ready = loaded && (!decided_once || now >= last_decision + 4);
    ref_r = waiting ? ready_cycle : now;
    ref_term = term_present && (ref_r - term_value <= QUARTER);
    ref_known = 1'b0;
    ref_s = 0;
    if (refuse) begin
      ref_known = 1'b1;
      ref_s = ref_term ? term_value : ref_r;
    end else if (!ref_term || term_value <= now) begin
      latest = ref_term ? latest_on(term_value, 1'b1) : -1;
      if (latest >= 0 && reaches(slot_at(latest), start)) begin
        found = 1'b1;
        a = strobe_at(latest);
      end else begin
        for (int i = latest + 1; i < strobes(1'b1); i++) begin
          if (!found && reaches(slot_at(i), start)) begin
            found = 1'b1;
            a = strobe_at(i);
          end
        end
      end
      ref_known = found;
      ref_s = (ref_term && term_value > a) ? term_value : a;
    end
    ref_due = ref_ready && ref_known && ((ref_s > ref_r ? ref_s : ref_r) == now);
  end

  // expected outcome and commit, checked on d_k + 3 and d_k + 4
  typedef struct packed {
    bit valid;
    bit late;
    bit admit;
    bit reserve;
    bit deadline;
    int engine;
    longint load_start;
    longint rr_free;
    longint dec_start;
    longint done;
  } expect_t;

  expect_t expect_pipe[4];
  expect_t expect_now;

  function automatic expect_t place(longint base, longint tick, bit reserving);
    expect_t result;
    longint best_done;
    result = '{default: 0};
    best_done = 0;
    for (int e = 0; e < ENGINES; e++) begin
      longint load_start, load_end, dec_start, done;
      load_start = base;
      if (rr_present && rr_free > load_start) load_start = rr_free;
      if (shadow_present[e] && shadow_free[e] > load_start) load_start = shadow_free[e];
      load_end = load_start + longint'(t_load);
      dec_start = load_end;
      if (engine_present[e] && engine_free[e] > dec_start) dec_start = engine_free[e];
      done = dec_start + longint'(t_exec);
      if (e == 0 || done < best_done) begin
        best_done = done;
        result.engine = e;
        result.load_start = load_start;
        result.rr_free = load_start + longint'(t_rr);
        result.dec_start = dec_start;
        result.done = done;
      end
    end
    if (best_done - tick <= longint'(budget)) begin
      result.admit = !reserving;
      result.reserve = reserving;
    end else begin
      result.deadline = !reserving;
    end
    return result;
  endfunction

  logic held_slot_seen;
  logic [31:0] held_slot_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      now <= 0;
      strobe_cycle.delete();
      strobe_slot.delete();
      monotone <= 1'b1;
      strobes_taken <= 0;
      term_present <= 1'b0;
      decided_once <= 1'b0;
      waiting <= 1'b0;
      rr_present <= 1'b0;
      for (int e = 0; e < ENGINES; e++) begin
        shadow_present[e] <= 1'b0;
        engine_present[e] <= 1'b0;
      end
      for (int i = 0; i < 4; i++) expect_pipe[i] <= '{default: 0};
    end else begin
      now <= now + 1;
      if (strobe_enter) begin
        if (strobe_slot.size() != 0 && reaches(strobe_slot[$], strobe_enter_slot)) monotone <= 1'b0;
        if (strobes_taken < 4) strobes_taken <= strobes_taken + 1;
        strobe_cycle.push_back(now);
        strobe_slot.push_back(strobe_enter_slot);
        if (strobe_cycle.size() > KEPT) begin
          void'(strobe_cycle.pop_front());
          void'(strobe_slot.pop_front());
        end
      end

      if (ref_ready && !waiting && !decide) begin
        waiting <= 1'b1;
        ready_cycle <= now;
      end

      for (int i = 1; i < 4; i++) expect_pipe[i] <= expect_pipe[i-1];
      expect_pipe[0] <= '{default: 0};

      if (decide) begin
        expect_t result;
        int latest;
        int between;
        longint tick;
        result = '{default: 0};
        result.valid = 1'b1;
        waiting <= 1'b0;
        decided_once <= 1'b1;
        last_decision <= now;
        if (refuse) begin
          term_present <= ref_term;
          term_value <= term_value + longint'(C_SCH);
        end else if (ref_r > ref_s) begin
          // late: reserve what s_k would have given, unless the strobes or the tick are gone
          result.late = 1'b1;
          between = 0;
          for (int i = 0; i < strobe_cycle.size(); i++) begin
            if (strobe_cycle[i] > ref_s && strobe_cycle[i] < now) between++;
          end
          if (between >= N_STROBE - 1) begin
            term_present <= 1'b1;
            term_value <= now + longint'(C_SCH);
          end else begin
            term_present <= (now - ref_s <= QUARTER);
            term_value <= ref_s + longint'(C_SCH);
            latest = latest_on(ref_s, 1'b0);
            tick = latest >= 0 ? strobe_cycle[latest] : 0;
            if (latest >= 0 && strobe_slot[latest] == start && now - tick <= QUARTER) begin
              result = place(ref_s + 4, tick, 1'b1);
              result.valid = 1'b1;
              result.late = 1'b1;
            end
          end
        end else begin
          term_present <= 1'b1;
          term_value <= now + longint'(C_SCH);
          latest = latest_on(now, 1'b1);
          if (latest < 0 || slot_at(latest) != start) begin
            result.late = 1'b1;
          end else begin
            result = place(now + 4, strobe_at(latest), 1'b0);
            result.valid = 1'b1;
          end
        end
        if (refuse) result.late = 1'b0;
        expect_pipe[0] <= result;
      end

      // commit at the end of d_k + 3
      if (expect_pipe[2].admit || expect_pipe[2].reserve) begin
        rr_present <= 1'b1;
        rr_free <= expect_pipe[2].rr_free;
        shadow_present[expect_pipe[2].engine] <= 1'b1;
        shadow_free[expect_pipe[2].engine] <= expect_pipe[2].dec_start;
        engine_present[expect_pipe[2].engine] <= 1'b1;
        engine_free[expect_pipe[2].engine] <= expect_pipe[2].done;
      end
    end
  end

  always_comb expect_now = expect_pipe[2];

  // d_k = max(r_k, s_k) with s_k = max(a_k, s_(k-1) + C_SCH), on exactly that cycle. The
  // rule assumes increasing slot_time values, as the port requires, so the checks below stop
  // until the next reset after a strobe that repeats or steps back.
  a_decide_rule :
  assert property (@(posedge clk) disable iff (rst) monotone |-> decide == ref_due);

  // a decision still checked after four strobes with rising slot_time
  c_checked_after_strobes :
  cover property (@(posedge clk) disable iff (rst) monotone && strobes_taken >= 4 && decide);

  a_cycle_true :
  assert property (@(posedge clk) disable iff (rst) cycle == low(now));

  // admission or reservation, engine and every committed time on d_k + 3
  a_commit_rule :
  assert property (@(posedge clk) disable iff (rst) monotone |->
      admit == expect_now.admit && reserve == expect_now.reserve);

  a_commit_times :
  assert property (@(posedge clk) disable iff (rst) monotone && (admit || reserve) |->
      int'(commit_engine) == expect_now.engine && commit_load_start == low(expect_now.load_start)
      && commit_rr_free == low(expect_now.rr_free) && commit_dec_start == low(expect_now.dec_start)
      && commit_done == low(expect_now.done));

  // outcome on d_k + 4
  a_late_status :
  assert property (@(posedge clk) disable iff (rst) monotone && expect_pipe[3].valid
      && expect_pipe[3].late |-> out_valid && !out_admit && out_status == `FSL_STATUS_LATE);

  a_deadline_status :
  assert property (@(posedge clk) disable iff (rst) monotone && expect_pipe[3].valid
      && expect_pipe[3].deadline |-> out_valid && !out_admit && out_status == `FSL_STATUS_DEADLINE);

  a_admit_status :
  assert property (@(posedge clk) disable iff (rst) monotone && expect_pipe[3].valid
      && !expect_pipe[3].late |-> out_valid && out_status != `FSL_STATUS_LATE
      && out_admit == expect_pipe[3].admit);

  // the schedule term: busy while ahead, held for 2^(CYCLE_W-2) cycles after it, and the
  // true value while either flag is set; a late job writes it one cycle after d_k
  wire written_late = expect_pipe[0].valid && expect_pipe[0].late;

  a_chain_matches :
  assert property (@(posedge clk) disable iff (rst) monotone && !written_late |->
      term_held == (term_present && now - term_value <= QUARTER)
      && term_busy == (term_present && term_value >= now)
      && (!term_held || term_stamp == low(term_value)));

  // every free-time: busy while ahead, held after it, and the committed true value
  a_rr_matches :
  assert property (@(posedge clk) disable iff (rst) monotone |->
      rr_held == (rr_present && now - rr_free <= QUARTER)
      && rr_busy == (rr_present && rr_free >= now) && (!rr_held || rr_stamp == low(rr_free)));

  genvar e;
  generate
    for (e = 0; e < ENGINES; e++) begin : g_engine
      wire [CYCLE_W-1:0] shadow = shadow_stamp[CYCLE_W*e+:CYCLE_W];
      wire [CYCLE_W-1:0] engine = engine_stamp[CYCLE_W*e+:CYCLE_W];

      a_shadow_matches :
      assert property (@(posedge clk) disable iff (rst) monotone |->
          shadow_held[e] == (shadow_present[e] && now - shadow_free[e] <= QUARTER)
          && shadow_busy[e] == (shadow_present[e] && shadow_free[e] >= now)
          && (!shadow_held[e] || shadow == low(shadow_free[e])));

      a_engine_matches :
      assert property (@(posedge clk) disable iff (rst) monotone |->
          engine_held[e] == (engine_present[e] && now - engine_free[e] <= QUARTER)
          && engine_busy[e] == (engine_present[e] && engine_free[e] >= now)
          && (!engine_held[e] || engine == low(engine_free[e])));

      a_shadow_ahead :
      assert property (@(posedge clk) disable iff (rst) shadow_busy[e] |-> ahead(shadow, cycle));

      a_engine_ahead :
      assert property (@(posedge clk) disable iff (rst) engine_busy[e] |-> ahead(engine, cycle));
    end
  endgenerate

  // the head refills no sooner than three cycles after a pop
  a_head_refill :
  assert property (@(posedge clk) disable iff (rst) decide |=> !loaded [* 2]);

  // one decision per C_ADM cycles at most
  a_cadence :
  assert property (@(posedge clk) disable iff (rst) decide |=> !decide [* 3]);

  a_decide_on_stamp :
  assert property (@(posedge clk) disable iff (rst) decide |-> !prev_busy || prev_stamp == cycle);

  a_decide_on_term :
  assert property (@(posedge clk) disable iff (rst) decide |-> !term_busy || term_stamp == cycle);

  // a set flag means a stamp at or after the counter, never one behind it
  a_prev_ahead :
  assert property (@(posedge clk) disable iff (rst) prev_busy |-> ahead(prev_stamp, cycle));

  a_rr_ahead :
  assert property (@(posedge clk) disable iff (rst) rr_busy |-> ahead(rr_stamp, cycle));

  a_term_ahead :
  assert property (@(posedge clk) disable iff (rst) term_busy |-> ahead(term_stamp, cycle) && term_held);

endmodule

// load starts on their committed cycles
module fsl_sched_launch_chk #(
    parameter int CYCLE_W   = 32,
    parameter int ENGINES_W = 2
) (
    input logic clk,
    input logic rst,
    input logic [CYCLE_W-1:0] cycle,
    input logic admit,
    input logic reserve,
    input logic entry_valid,
    input logic job_reserve,
    input logic [CYCLE_W-1:0] job_load_start,
    input logic [CYCLE_W-1:0] job_rr_free,
    input logic [15:0] job_occasion,
    input logic [14:0] job_extent,
    input logic on_start_reg,
    input logic [15:0] head_occasion_reg,
    input logic [14:0] head_extent_reg,
    input logic fire,
    input logic loading_reg,
    input logic [CYCLE_W-1:0] loading_end_reg,
    input logic [ENGINES_W-1:0] load_start,
    input logic rr_start,
    input logic [5:0] write_ptr_reg,
    input logic [5:0] read_ptr_reg,
    input logic [63:0] waiting_reg,
    input logic [63:0] reserve_reg,
    input logic late_leave
);

  logic [CYCLE_W-1:0] distance;
  assign distance = job_load_start - cycle;

  // the start test and the occasion query, registered a cycle early, equal the head's own
  a_start_registered :
  assert property (@(posedge clk) disable iff (rst) entry_valid
      |-> on_start_reg == (cycle == job_load_start));

  a_occasion_registered :
  assert property (@(posedge clk) disable iff (rst) head_occasion_reg == job_occasion
      && head_extent_reg == job_extent);

  // the head's load start is never behind the counter, so no load start is missed
  a_load_not_missed :
  assert property (@(posedge clk) disable iff (rst) entry_valid && !job_reserve
      |-> !distance[CYCLE_W-1]);

  // a reservation leaves at its load start, or at once when that has passed, and starts nothing
  a_reserve_leaves :
  assert property (@(posedge clk) disable iff (rst) entry_valid && job_reserve
      && (distance == '0 || distance[CYCLE_W-1]) |-> fire);

  a_reserve_starts_nothing :
  assert property (@(posedge clk) disable iff (rst) fire && job_reserve |-> load_start == '0 && !rr_start);

  // a reservation whose load is not over holds its occasion through its load end
  logic [CYCLE_W-1:0] end_distance;
  assign end_distance = job_rr_free - cycle;

  a_reserve_holds :
  assert property (@(posedge clk) disable iff (rst) fire && job_reserve && end_distance != '0
      && !end_distance[CYCLE_W-1] |=> loading_reg && loading_end_reg == $past(job_rr_free));

  a_push_one :
  assert property (@(posedge clk) disable iff (rst) !(admit && reserve));

  a_fire_head :
  assert property (@(posedge clk) disable iff (rst) fire |-> entry_valid);

  // a full list would overwrite a waiting job
  a_pending_room :
  assert property (@(posedge clk) disable iff (rst) admit || reserve |-> !waiting_reg[write_ptr_reg]);

  a_fire_waiting :
  assert property (@(posedge clk) disable iff (rst) fire |-> waiting_reg[read_ptr_reg]);

  // reservations in the list, counted here and found among the waiting entries
  int unsigned reservations;

  always_ff @(posedge clk) begin
    if (rst) reservations <= 0;
    else reservations <= reservations + 32'(reserve) - 32'(fire && job_reserve);
  end

  a_reserve_count :
  assert property (@(posedge clk) disable iff (rst)
      reservations == 32'($countones(waiting_reg & reserve_reg)));

  a_late_leave :
  assert property (@(posedge clk) disable iff (rst) late_leave == (fire && job_reserve));

  // A reservation leaves on max(load_start, d_k + 4): one whose load start has passed leaves
  // on the cycle after its push, so its credit is returned on the cycle the rule gives.
  a_reserve_leaves_on_entry :
  assert property (@(posedge clk) disable iff (rst) fire && job_reserve && distance != '0
      |-> $past(reserve) && $past(write_ptr_reg) == read_ptr_reg);

endmodule

bind fsl_sched fsl_sched_chk u_fsl_sched_chk (
    .clk(clk),
    .rst(rst),
    .desc_valid_reg(desc_valid_reg),
    .parsed_tag(parsed_tag),
    .pop(pop),
    .hold_tag_reg(hold_tag_reg),
    .err_timing(err_timing),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);

bind fsl_sched_admit fsl_sched_admit_chk #(
    .ENGINES (ENGINES),
    .ENGINE_W(ENGINE_W),
    .CYCLE_W (CYCLE_W),
    .N_STROBE(N_STROBE),
    .C_SCH   (C_SCH)
) u_fsl_sched_admit_chk (
    .clk(clk),
    .rst(rst),
    .cycle(cycle),
    .decide(decide),
    .prev_busy(prev_busy),
    .prev_stamp(prev_stamp),
    .rr_busy(rr_busy),
    .rr_held(rr_held),
    .rr_stamp(rr_stamp),
    .shadow_busy(shadow_busy),
    .shadow_held(shadow_held),
    .shadow_stamp(shadow_stamp),
    .engine_busy(engine_busy),
    .engine_held(engine_held),
    .engine_stamp(engine_stamp),
    .term_busy(u_late.term_busy),
    .term_held(u_late.term_held),
    .term_stamp(u_late.term_stamp),
    .admit(commit),
    .reserve(commit_reserve),
    .commit_engine(commit_engine),
    .commit_load_start(commit_load_start),
    .commit_rr_free(commit_rr_free),
    .commit_dec_start(commit_dec_start),
    .commit_done(commit_done),
    .loaded(loaded_reg),
    .refuse(refuse_reg),
    .start(start_reg),
    .budget(budget_reg),
    .t_rr(t_rr_reg),
    .t_load(t_load_reg),
    .t_exec(t_exec_reg),
    .strobe_enter(strobe_enter),
    .strobe_enter_slot(strobe_enter_slot),
    .out_valid(out_valid),
    .out_admit(out_admit),
    .out_status(out_status)
);

bind fsl_sched_launch fsl_sched_launch_chk #(
    .CYCLE_W  (CYCLE_W),
    .ENGINES_W(ENGINES)
) u_fsl_sched_launch_chk (
    .clk(clk),
    .rst(rst),
    .cycle(cycle),
    .admit(admit),
    .reserve(reserve),
    .entry_valid(entry_valid),
    .job_reserve(job_reserve),
    .job_load_start(job_load_start),
    .job_rr_free(job_rr_free),
    .job_occasion(job_occasion),
    .job_extent(job_extent),
    .on_start_reg(on_start_reg),
    .head_occasion_reg(head_occasion_reg),
    .head_extent_reg(head_extent_reg),
    .fire(fire),
    .loading_reg(loading_reg),
    .loading_end_reg(loading_end_reg),
    .load_start(load_start),
    .rr_start(rr_start),
    .write_ptr_reg(write_ptr_reg),
    .read_ptr_reg(read_ptr_reg),
    .waiting_reg(waiting_reg),
    .reserve_reg(reserve_reg),
    .late_leave(late_leave)
);

// record merger and engine trackers never overflow
module fsl_sched_record_chk #(
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst,
    input logic [$clog2(DEPTH):0] held
);

  localparam int HELD_W = $clog2(DEPTH) + 1;

  a_record_room :
  assert property (@(posedge clk) disable iff (rst) held <= HELD_W'(DEPTH));

endmodule

module fsl_sched_engine_chk #(
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [2:0] write_ptr_reg,
    input logic [2:0] done_ptr_reg,
    input logic done,
    input logic rec_valid
);

  wire [2:0] jobs = write_ptr_reg - done_ptr_reg;

  // finishing, decoding and loading at most
  a_tracked_jobs :
  assert property (@(posedge clk) disable iff (rst) jobs <= 3'd3);

  // every engine completion belongs to a committed job
  a_done_committed :
  assert property (@(posedge clk) disable iff (rst) done |-> rec_valid);

endmodule

bind fsl_sched_record fsl_sched_record_chk #(
    .DEPTH(DEPTH)
) u_fsl_sched_record_chk (
    .clk (clk),
    .rst (rst),
    .held(held)
);

bind fsl_sched_engine fsl_sched_engine_chk #(
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_engine_chk (
    .clk(clk),
    .rst(rst),
    .write_ptr_reg(write_ptr_reg),
    .done_ptr_reg(done_ptr_reg),
    .done(done),
    .rec_valid(rec_valid)
);
