`include "fsl_defs.vh"

module fsl_sched_issue_formal #(
    parameter int ENGINES = 2,
    parameter int ENGINE_W = 1,
    parameter int CYCLE_W = 16,
    parameter int DEPTH = 4,
    parameter int LEAD = 1,
    parameter bit COVERS = 1,
    parameter bit INVARIANTS = 1
) (
    input logic clk,
    input logic rst,

    // committed jobs and reservations from the decision, under the contract below
    input logic admit,
    input logic reserve,
    input logic [ENGINE_W-1:0] admit_engine,
    input logic [CYCLE_W-1:0] admit_load_start,
    input logic [CYCLE_W-1:0] admit_rr_free,
    input logic [CYCLE_W-1:0] admit_dec_start,
    input logic [CYCLE_W-1:0] admit_done,
    input logic [CYCLE_W-1:0] admit_tick,
    input logic [`FSL_A_W-1:0] admit_a,
    input logic [`FSL_K_W-1:0] admit_k,
    input logic [`FSL_E_W-1:0] admit_e,
    input logic mark,

    // occasion state and engine results
    input logic occ_query_held,
    input logic occ_query_complete,
    input logic occ_query_bad,
    input logic [14:0] occ_query_length,
    input logic [ENGINES-1:0] found,
    input logic [3:0][7:0] t_core_choice
);

  localparam int HALF = 1 << (CYCLE_W - 1);
  localparam int WINDOW = HALF / 4;
  localparam int PAST = 72;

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

  // engine time of a job: T_core of its configuration class, chosen in reset,
  // and T_out of its K, as fsl_dec_seq-prove shows of the engine
  logic [3:0][7:0] t_core_class;

  always_ff @(posedge clk) begin
    if (rst) t_core_class <= t_core_choice;
  end

  always_comb begin
    for (int c = 0; c < 4; c++) assume (t_core_class[c] != 8'd0);
  end

  function automatic logic [15:0] decode_time(logic [`FSL_A_W-1:0] a, logic [`FSL_E_W-1:0] e,
                                              logic [`FSL_K_W-1:0] k);
    return 16'(t_core_class[{a[0], e[0]}]) + 16'd6 + 16'(k[7:3]) + 16'(k[2:0] != 3'd0);
  endfunction

  // serial order of cycle stamps
  function automatic logic ahead(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier,
                                 int unsigned least);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference >= CYCLE_W'(least) && difference < CYCLE_W'(WINDOW);
  endfunction

  // the decision's contract, proved by fsl_sched_decide_formal on every push:
  // pushes at least two cycles apart, load starts in push order and an
  // admission's at least LEAD cycles out, a reservation's at most PAST cycles
  // back, rate recovery for at least two cycles, decode for exactly the
  // engine time, and on one engine, while its previous job has no record, a
  // load only after that job's decode start and a decode only after its
  // done cycle. Tags number the pushes
  wire push = admit || reserve;
  logic [15:0] admitted;
  logic [15:0] fired;
  logic [7:0] since_push;
  logic [CYCLE_W-1:0] last_load_start;
  logic [ENGINES-1:0][3:0] engine_pending;
  logic [ENGINES-1:0][CYCLE_W-1:0] engine_dec_start;
  logic [ENGINES-1:0][CYCLE_W-1:0] engine_done;
  logic [ENGINES-1:0] eng_load_start;

  wire [15:0] pending = admitted - fired;

  always_ff @(posedge clk) begin
    if (rst) begin
      admitted <= '0;
      fired <= '0;
      since_push <= 8'hff;
    end else begin
      fired <= fired + 16'(u_launch.fire);
      if (since_push != 8'hff) since_push <= since_push + 8'd1;
      if (push) begin
        admitted <= admitted + 16'd1;
        last_load_start <= admit_load_start;
        since_push <= 8'd1;
      end
      if (admit) begin
        engine_dec_start[admit_engine] <= admit_dec_start;
        engine_done[admit_engine] <= admit_done;
      end
    end
  end

  always_comb begin
    if (push) begin
      assume (!(admit && reserve));
      assume (since_push >= 8'd2);
      assume (pending < 16'(DEPTH));
      assume (32'(admit_engine) < ENGINES);
      assume (pending == 16'd0 || ahead(admit_load_start, last_load_start, 1));
    end
    if (reserve) begin
      assume (CYCLE_W'(admit_load_start - now + CYCLE_W'(PAST)) < CYCLE_W'(PAST + WINDOW));
    end
    if (admit) begin
      assume (ahead(admit_load_start, now, LEAD));
      assume (ahead(admit_rr_free, admit_load_start, 2));
      assume (ahead(admit_dec_start, admit_rr_free, 0));
      assume (decode_time(admit_a, admit_e, admit_k) < 16'(WINDOW));
      assume (admit_done - admit_dec_start == CYCLE_W'(decode_time(admit_a, admit_e, admit_k)));
      assume (ahead(admit_done, now, 0));
      if (engine_pending[admit_engine] != 4'd0) begin
        assume (ahead(admit_load_start, engine_dec_start[admit_engine], 0));
        assume (ahead(admit_dec_start, engine_done[admit_engine], 0));
      end
    end
  end

  // design under test: load-start queue and engine trackers
  logic [ENGINES-1:0] eng_dec_start;
  logic [ENGINES-1:0] eng_done;
  logic [`FSL_A_W-1:0] load_a;
  logic [`FSL_K_W-1:0] load_k;
  logic [`FSL_E_W-1:0] load_e;
  logic [ENGINES-1:0] track_push;
  logic [CYCLE_W-1:0] track_dec_start;
  logic [CYCLE_W-1:0] track_done;
  logic [CYCLE_W-1:0] track_tick;
  logic [15:0] track_tag;
  logic [31:0] track_start;
  logic [`FSL_STATUS_W-1:0] track_cancel;

  fsl_sched_launch #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W (CYCLE_W),
      .DEPTH   (DEPTH)
  ) u_launch (
      .clk(clk),
      .rst(rst),
      .cycle(now),
      .admit(admit),
      .reserve(reserve),
      .admit_engine(admit_engine),
      .admit_load_start(admit_load_start),
      .admit_rr_free(admit_rr_free),
      .admit_dec_start(admit_dec_start),
      .admit_done(admit_done),
      .admit_tick(admit_tick),
      .admit_tag(admitted),
      .admit_start(32'(admit_tick)),
      .admit_occasion(16'd0),
      .admit_extent(15'd0),
      .admit_mode(`FSL_MODE_W'(0)),
      .admit_n_log(`FSL_N_LOG_W'(5)),
      .admit_a(admit_a),
      .admit_k(admit_k),
      .admit_e(admit_e),
      .admit_crc_len(5'd6),
      .admit_rnti('0),
      .admit_rnti_count(3'd0),
      .admit_descramble(1'b0),
      .admit_c_init(31'd0),
      .admit_pdcch(1'b0),
      .admit_llr_offset(14'd0),
      .admit_first_cce(8'd0),
      .admit_al_log2(3'd0),
      .admit_duration(2'd0),
      .admit_interleaved(1'b0),
      .admit_coreset_cces(8'd0),
      .admit_bundle(2'd0),
      .admit_il_size(2'd0),
      .admit_shift(9'd0),
      .occ_query_seq(),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(1'b0),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(16'd0),
      .occ_need_seq1(16'd0),
      .occ_need_seq2(16'd0),
      .occ_need(),
      .load_start(eng_load_start),
      .load_mode(),
      .load_n_log(),
      .load_a(load_a),
      .load_k(load_k),
      .load_e(load_e),
      .load_crc_len(),
      .load_rnti(),
      .load_rnti_count(),
      .rr_start(),
      .rr_engine(),
      .rr_buffer(),
      .rr_descramble(),
      .rr_c_init(),
      .rr_pdcch(),
      .rr_llr_offset(),
      .rr_first_cce(),
      .rr_al_log2(),
      .rr_duration(),
      .rr_interleaved(),
      .rr_coreset_cces(),
      .rr_bundle(),
      .rr_il_size(),
      .rr_shift(),
      .late_leave(),
      .track_push(track_push),
      .track_dec_start(track_dec_start),
      .track_done(track_done),
      .track_tick(track_tick),
      .track_tag(track_tag),
      .track_start(track_start),
      .track_cancel(track_cancel)
  );

  // tracker outputs by source, source 0 unused as in the merge's numbering
  localparam int SOURCES = ENGINES + 1;

  logic [SOURCES-1:0] src_valid;
  logic [SOURCES*`FSL_STATUS_W-1:0] src_status;
  logic [SOURCES*16-1:0] src_tag;
  logic [SOURCES*32-1:0] src_predicted;
  logic [SOURCES*32-1:0] src_observed;
  logic [ENGINES-1:0] timing_error;

  assign src_valid[0] = 1'b0;
  assign src_status[0+:`FSL_STATUS_W] = '0;
  assign src_tag[0+:16] = '0;
  assign src_predicted[0+:32] = '0;
  assign src_observed[0+:32] = '0;

  // engines: each a stand-in that takes its job's figures at load start and
  // finishes exactly the engine time after its decode start
  for (genvar unit = 0; unit < ENGINES; unit++) begin : g_engine
    logic [15:0] shadow_time;
    logic [15:0] left;
    logic busy;

    assign eng_done[unit] = busy && (left == 16'd1);

    always_ff @(posedge clk) begin
      if (rst) begin
        busy <= 1'b0;
        left <= '0;
        shadow_time <= '0;
      end else begin
        if (eng_load_start[unit]) shadow_time <= decode_time(load_a, load_e, load_k);
        if (eng_dec_start[unit]) begin
          busy <= 1'b1;
          left <= shadow_time;
        end else if (busy) begin
          busy <= (left != 16'd1);
          left <= left - 16'd1;
        end
      end
    end

    fsl_sched_engine #(
        .CYCLE_W(CYCLE_W)
    ) u_engine (
        .clk(clk),
        .rst(rst),
        .cycle(now),
        .latest_slot(32'd0),
        .push(track_push[unit]),
        .push_dec_start(track_dec_start),
        .push_done(track_done),
        .push_tick(track_tick),
        .push_tag(track_tag),
        .push_start(track_start),
        .push_cancel(track_cancel),
        .dec_start(eng_dec_start[unit]),
        .done(eng_done[unit]),
        .done_status(found[unit] ? `FSL_STATUS_FOUND : `FSL_STATUS_NOT_FOUND),
        .done_payload('0),
        .done_metric('0),
        .done_rnti_index('0),
        .rec_valid(src_valid[unit+1]),
        .rec_status(src_status[`FSL_STATUS_W*(unit+1)+:`FSL_STATUS_W]),
        .rec_crc_ok(),
        .rec_rnti_index(),
        .rec_tag(src_tag[16*(unit+1)+:16]),
        .rec_metric(),
        .rec_tick_slot(),
        .rec_predicted(src_predicted[32*(unit+1)+:32]),
        .rec_observed(src_observed[32*(unit+1)+:32]),
        .rec_done_slot(),
        .rec_payload(),
        .timing_error(timing_error[unit])
    );

    a_start_when_free : assert property (@(posedge clk)
        !checking || !eng_dec_start[unit] || !busy || eng_done[unit]);
  end

  // jobs of each engine without a record
  always_ff @(posedge clk) begin
    if (rst) begin
      engine_pending <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        engine_pending[e] <= engine_pending[e] + 4'(admit && 32'(admit_engine) == e) - 4'(src_valid[e+1]);
      end
    end
  end

  // the tracked job: mark picks one commit, and the checks follow that job to
  // its record. As the pick is free, they hold for every job
  logic tracked;
  logic [15:0] tracked_tag;
  logic [ENGINE_W-1:0] tracked_engine;
  logic [CYCLE_W-1:0] tracked_done;
  logic [CYCLE_W-1:0] tracked_tick;
  logic tracked_finished;

  // serial order of commit numbers
  function automatic logic earlier(logic [15:0] older, logic [15:0] younger);
    return older != younger && 16'(younger - older) < 16'h8000;
  endfunction

  logic [15:0] tracker_tag;
  logic tracker_record;
  logic [31:0] tracker_predicted;
  logic [31:0] tracker_observed;
  logic later_record;
  logic elsewhere;

  always_comb begin
    tracker_tag = '0;
    tracker_record = 1'b0;
    tracker_predicted = '0;
    tracker_observed = '0;
    later_record = 1'b0;
    elsewhere = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      if (32'(tracked_engine) != e) elsewhere |= src_valid[e+1] && src_tag[16*(e+1)+:16] == tracked_tag;
      if (32'(tracked_engine) == e) begin
        tracker_tag = src_tag[16*(e+1)+:16];
        tracker_record = src_valid[e+1];
        tracker_predicted = src_predicted[32*(e+1)+:32];
        tracker_observed = src_observed[32*(e+1)+:32];
        later_record = src_valid[e+1] && earlier(tracked_tag, src_tag[16*(e+1)+:16]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked <= 1'b0;
      tracked_finished <= 1'b0;
    end else begin
      if (admit && mark && !tracked) begin
        tracked <= 1'b1;
        tracked_tag <= admitted;
        tracked_engine <= admit_engine;
        tracked_done <= admit_done;
        tracked_tick <= admit_tick;
      end
      if (tracked && tracker_record && tracker_tag == tracked_tag) tracked_finished <= 1'b1;
    end
  end

  // only commits since reset and no more than DEPTH plus the tracker's three
  // ahead of the tracked job carry numbers, so serial order is exact
  always_comb begin
    if (tracked) assume (16'(admitted - tracked_tag) < 16'h4000);
  end

  // the tracked job finishes on its committed done cycle, with its record
  a_on_time : assert property (@(posedge clk)
      !checking || !tracked || tracked_finished || now != tracked_done ||
      (tracker_record && tracker_tag == tracked_tag));
  a_not_early : assert property (@(posedge clk)
      !checking || !tracked || tracked_finished || !tracker_record || tracker_tag != tracked_tag ||
      now == tracked_done);

  // its record is the only one with its number and comes from its engine, no
  // record of a later job on that engine comes first, and it carries OBSERVED equal to PREDICTED and
  // to its done cycle from its tick
  a_record_once : assert property (@(posedge clk)
      !checking || !tracked || !tracked_finished || !tracker_record || tracker_tag != tracked_tag);
  a_record_engine : assert property (@(posedge clk) !checking || !tracked || !elsewhere);
  a_record_order : assert property (@(posedge clk)
      !checking || !tracked || tracked_finished || !later_record);
  a_record_time : assert property (@(posedge clk)
      !checking || !tracked || tracked_finished || !tracker_record || tracker_tag != tracked_tag ||
      (tracker_predicted == tracker_observed &&
       tracker_observed == 32'(CYCLE_W'(tracked_done - tracked_tick))));

  // every record, tracked or not
  logic records_timed;

  always_comb begin
    records_timed = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      if (src_valid[e+1]) records_timed &= src_predicted[32*(e+1)+:32] == src_observed[32*(e+1)+:32];
    end
  end

  a_predicted : assert property (@(posedge clk) !checking || records_timed);
  a_no_timing : assert property (@(posedge clk) !checking || timing_error == '0);

  // induction strengthening, each term also proved. the load-start queue
  // holds the unfired commits in commit order with their contract, each
  // tracker holds at most a decoding and a loaded job, the stand-in runs for
  // the decoding one and holds the loaded one's time, and the tracked job is
  // in exactly one of these places until its record
  localparam int ENTRY_W = ENGINE_W + CYCLE_W * 5 + 269;
  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CYCLE_W-1:0] load_start;
    logic [CYCLE_W-1:0] rr_free;
    logic [CYCLE_W-1:0] dec_start;
    logic [CYCLE_W-1:0] done;
    logic [CYCLE_W-1:0] tick;
    logic [31:0] start;
    logic [15:0] tag;
    logic [36:0] unused_upper;
    logic [`FSL_A_W-1:0] a;
    logic [`FSL_K_W-1:0] k;
    logic [`FSL_E_W-1:0] e;
    logic [153:0] unused_lower;
  } entry_t;

  wire [PTR_W:0] queue_count = u_launch.u_pending.count_reg;
  wire [PTR_W-1:0] queue_read = u_launch.u_pending.g_flops.read_ptr_reg;
  wire [PTR_W-1:0] queue_write = u_launch.u_pending.g_flops.write_ptr_reg;
  entry_t queued[DEPTH];
  logic [DEPTH-1:0] queued_reserve;

  for (genvar i = 0; i < DEPTH; i++) begin : g_queued
    assign queued[i] = u_launch.u_pending.g_flops.storage[PTR_W'(queue_read + PTR_W'(i))];
    assign queued_reserve[i] = u_launch.reserve_reg[PTR_W'(u_launch.read_ptr_reg + PTR_W'(i))];
  end

  function automatic logic entry_ok(entry_t entry);
    return 32'(entry.engine) < ENGINES && ahead(entry.load_start, now, 0) &&
        ahead(entry.rr_free, entry.load_start, 2) && ahead(entry.dec_start, entry.rr_free, 0) &&
        decode_time(entry.a, entry.e, entry.k) < 16'(WINDOW) &&
        entry.done - entry.dec_start == CYCLE_W'(decode_time(entry.a, entry.e, entry.k)) &&
        ahead(entry.done, now, 0);
  endfunction

  // a reservation waits for its load start, or leaves on the cycle after its
  // push when that has passed, which only happens with the queue empty before
  function automatic logic reserve_entry_ok(entry_t entry, logic only);
    return 32'(entry.engine) < ENGINES &&
        (ahead(entry.load_start, now, 0) ||
         (only && since_push == 8'd1 &&
          CYCLE_W'(entry.load_start - now + CYCLE_W'(PAST + 1)) < CYCLE_W'(PAST + 1)));
  endfunction


  logic queue_ok;
  logic [ENGINES-1:0] queue_last_valid;
  logic [ENGINES-1:0][CYCLE_W-1:0] queue_last_dec_start;
  logic [ENGINES-1:0][CYCLE_W-1:0] queue_last_done;
  logic [ENGINES-1:0] queue_first_valid;
  logic [ENGINES-1:0][CYCLE_W-1:0] queue_first_load_start;
  logic [ENGINES-1:0][CYCLE_W-1:0] queue_first_dec_start;

  always_comb begin
    queue_ok = 32'(queue_count) <= DEPTH && 16'(queue_count) == pending &&
        PTR_W'(queue_write - queue_read) == PTR_W'(queue_count) &&
        u_launch.u_pending.g_flops.valid_reg == (queue_count != '0) &&
        u_launch.u_pending.full_reg == (32'(queue_count) == DEPTH);
    queue_last_valid = '0;
    queue_last_dec_start = '0;
    queue_last_done = '0;
    queue_first_valid = '0;
    queue_first_load_start = '0;
    queue_first_dec_start = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (32'(i) < 32'(queue_count)) begin
        queue_ok &= (queued_reserve[i] ? reserve_entry_ok(queued[i], i == 0 && queue_count == 1) :
                     entry_ok(queued[i])) && queued[i].tag == fired + 16'(i);
        if (i > 0) queue_ok &= ahead(queued[i].load_start, queued[i-1].load_start, 1);
        if (i == 32'(queue_count) - 1) queue_ok &= queued[i].load_start == last_load_start;
        for (int e = 0; e < ENGINES; e++) begin
          if (32'(queued[i].engine) == e && !queued_reserve[i]) begin
            if (queue_last_valid[e]) begin
              queue_ok &= ahead(queued[i].load_start, queue_last_dec_start[e], 0) &&
                  ahead(queued[i].dec_start, queue_last_done[e], 0);
            end
            if (!queue_first_valid[e]) begin
              queue_first_load_start[e] = queued[i].load_start;
              queue_first_dec_start[e] = queued[i].dec_start;
            end
            queue_first_valid[e] = 1'b1;
            queue_last_valid[e] = 1'b1;
            queue_last_dec_start[e] = queued[i].dec_start;
            queue_last_done[e] = queued[i].done;
          end
        end
      end
    end
  end

  a_queue : assert property (@(posedge clk) !INVARIANTS || !checking || queue_ok);

  // the reservation marks sit beside the queue entries
  logic reserve_ok;

  always_comb begin
    reserve_ok = u_launch.read_ptr_reg == queue_read && u_launch.write_ptr_reg == queue_write &&
        since_push != 8'd0;
  end

  a_reserve : assert property (@(posedge clk) !INVARIANTS || !checking || reserve_ok);

  // the push register holds the job fired on the cycle before
  wire pushing = track_push != '0;

  a_push : assert property (@(posedge clk)
      !INVARIANTS || !checking || !pushing ||
      ($countones(track_push) == 1 && track_tag == fired - 16'd1 && ahead(track_dec_start, now, 1) &&
       ahead(track_done, track_dec_start, 0) && ahead(track_done, now, 0)));

  logic [ENGINES-1:0] tracked_found;
  logic [ENGINES-1:0] tracked_match;

  for (genvar unit = 0; unit < ENGINES; unit++) begin : g_tracker
    wire [2:0] write_ptr = g_engine[unit].u_engine.write_ptr_reg;
    wire [2:0] start_ptr = g_engine[unit].u_engine.start_ptr_reg;
    wire [2:0] done_ptr = g_engine[unit].u_engine.done_ptr_reg;
    wire decoding = done_ptr != start_ptr;
    wire loaded = start_ptr != write_ptr;
    wire [1:0] decoding_slot = done_ptr[1:0];
    wire [1:0] loaded_slot = start_ptr[1:0];
    wire [CYCLE_W-1:0] decoding_done = g_engine[unit].u_engine.done_reg[decoding_slot];
    wire [15:0] decoding_tag = g_engine[unit].u_engine.tag_reg[decoding_slot];
    wire [CYCLE_W-1:0] loaded_dec_start = g_engine[unit].u_engine.dec_start_reg[loaded_slot];
    wire [CYCLE_W-1:0] loaded_done = g_engine[unit].u_engine.done_reg[loaded_slot];
    wire [15:0] loaded_tag = g_engine[unit].u_engine.tag_reg[loaded_slot];
    wire push_here = track_push[unit];

    // fires since each tracked job's own, bounded by its time left, as load
    // starts are a cycle apart at least
    wire [15:0] decoding_age = fired - decoding_tag;
    wire [15:0] loaded_age = fired - loaded_tag;
    wire [15:0] shadow_time = g_engine[unit].shadow_time;
    wire [15:0] left = g_engine[unit].left;
    wire busy = g_engine[unit].busy;

    // the newest job of the engine without a record, by place
    logic newest_valid;
    logic [CYCLE_W-1:0] newest_dec_start;
    logic [CYCLE_W-1:0] newest_done;

    always_comb begin
      newest_valid = 1'b0;
      newest_dec_start = '0;
      newest_done = '0;
      if (decoding) begin
        newest_valid = 1'b1;
        newest_dec_start = g_engine[unit].u_engine.dec_start_reg[decoding_slot];
        newest_done = decoding_done;
      end
      if (loaded) begin
        newest_valid = 1'b1;
        newest_dec_start = loaded_dec_start;
        newest_done = loaded_done;
      end
      if (push_here) begin
        newest_valid = 1'b1;
        newest_dec_start = track_dec_start;
        newest_done = track_done;
      end
      if (queue_last_valid[unit]) begin
        newest_valid = 1'b1;
        newest_dec_start = queue_last_dec_start[unit];
        newest_done = queue_last_done[unit];
      end
    end

    wire [3:0] held = 4'(decoding) + 4'(loaded) + 4'(push_here);
    logic [3:0] queued_here;

    always_comb begin
      queued_here = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (32'(i) < 32'(queue_count) && 32'(queued[i].engine) == unit && !queued_reserve[i]) begin
          queued_here = queued_here + 4'd1;
        end
      end
    end

    a_tracker_places : assert property (@(posedge clk)
        !INVARIANTS || !checking ||
        (3'(start_ptr - done_ptr) <= 3'd1 && 3'(write_ptr - start_ptr) <= 3'd1 &&
         engine_pending[unit] == held + queued_here &&
         (newest_valid == (engine_pending[unit] != 4'd0)) &&
         (!newest_valid || (newest_dec_start == engine_dec_start[unit] &&
                            newest_done == engine_done[unit]))));

    // the stand-in decodes the decoding job and holds the time of the next
    a_tracker_decoding : assert property (@(posedge clk)
        !INVARIANTS || !checking ||
        (busy == decoding && (!decoding || (left != 16'd0 && 32'(left) <= WINDOW &&
                                           decoding_done == now + CYCLE_W'(left) - 1'b1 &&
                                           decoding_age >= 16'(pushing) + 16'd1 &&
                                           decoding_age <= 16'(3 * WINDOW + 2) &&
                                           decoding_age + left <= 16'(3 * WINDOW + 2)))));
    a_tracker_loaded : assert property (@(posedge clk)
        !INVARIANTS || !checking || !loaded ||
        (ahead(loaded_dec_start, now, 0) && ahead(loaded_done, loaded_dec_start, 0) &&
         CYCLE_W'(shadow_time) == loaded_done - loaded_dec_start && shadow_time != 16'd0 &&
         32'(shadow_time) < WINDOW &&
         !push_here && loaded_age >= 16'(pushing) + 16'd1 && loaded_age <= 16'(2 * WINDOW + 1) &&
         loaded_age + 16'(CYCLE_W'(loaded_dec_start - now)) <= 16'(2 * WINDOW + 1) &&
         (!decoding || (ahead(loaded_dec_start, decoding_done, 0) && decoding_age > loaded_age))));
    a_tracker_push : assert property (@(posedge clk)
        !INVARIANTS || !checking || !push_here ||
        (CYCLE_W'(shadow_time) == track_done - track_dec_start && shadow_time != 16'd0 &&
         32'(shadow_time) < WINDOW &&
         (!decoding || ahead(track_dec_start, decoding_done, 0))));
    // the tracked job in this tracker
    wire [CYCLE_W-1:0] decoding_tick = g_engine[unit].u_engine.tick_reg[decoding_slot];
    wire [CYCLE_W-1:0] loaded_tick = g_engine[unit].u_engine.tick_reg[loaded_slot];
    wire decoding_tracked = decoding && decoding_tag == tracked_tag;
    wire loaded_tracked = loaded && loaded_tag == tracked_tag;

    assign tracked_found[unit] = decoding_tracked || loaded_tracked;
    assign tracked_match[unit] =
        (!decoding_tracked || (decoding_done == tracked_done && decoding_tick == tracked_tick)) &&
        (!loaded_tracked || (loaded_done == tracked_done && loaded_tick == tracked_tick));

    a_tracker_queue : assert property (@(posedge clk)
        !INVARIANTS || !checking || !queue_first_valid[unit] ||
        ((!decoding || (ahead(queue_first_load_start[unit], now, 0) &&
                        ahead(queue_first_dec_start[unit], decoding_done, 0))) &&
         (!loaded || (ahead(queue_first_load_start[unit], loaded_dec_start, 0) &&
                      ahead(queue_first_dec_start[unit], loaded_done, 0))) &&
         (!push_here || (ahead(queue_first_load_start[unit], track_dec_start, 0) &&
                         ahead(queue_first_dec_start[unit], track_done, 0)))));
  end

  // the tracked job until its record: in the queue, in the push register or
  // in its engine's tracker, with its own figures
  logic tracked_ok;

  always_comb begin
    logic found;
    found = 1'b0;
    tracked_ok = 16'(admitted - tracked_tag) >= 16'd1 && 16'(admitted - tracked_tag) < 16'h4000;
    for (int i = 0; i < DEPTH; i++) begin
      if (32'(i) < 32'(queue_count) && queued[i].tag == tracked_tag) begin
        found = 1'b1;
        tracked_ok &= !queued_reserve[i] && queued[i].engine == tracked_engine &&
            queued[i].done == tracked_done &&
            queued[i].tick == tracked_tick;
      end
    end
    if (pushing && track_tag == tracked_tag) begin
      found = 1'b1;
      tracked_ok &= track_push[tracked_engine] && track_done == tracked_done && track_tick == tracked_tick;
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (tracked_found[e]) begin
        found = 1'b1;
        tracked_ok &= 32'(tracked_engine) == e && tracked_match[e];
      end
    end
    tracked_ok &= found != tracked_finished;
    if (!tracked_finished) tracked_ok &= ahead(tracked_done, now, 0);
  end

  a_tracked : assert property (@(posedge clk)
      !INVARIANTS || !checking || (tracked ? tracked_ok : !tracked_finished));

  // two records of each engine, the tracked one among them
  logic [ENGINES-1:0][1:0] engine_records;

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_records <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (src_valid[e+1] && engine_records[e] != 2'd3) begin
          engine_records[e] <= engine_records[e] + 2'd1;
        end
      end
    end
  end

  // a reservation that left the queue, and a tracked job pushed after one
  logic reserved_before;
  logic tracked_after_reserve;

  always_ff @(posedge clk) begin
    if (rst) begin
      reserved_before <= 1'b0;
      tracked_after_reserve <= 1'b0;
    end else begin
      if (reserve) reserved_before <= 1'b1;
      if (admit && mark && !tracked) tracked_after_reserve <= reserved_before;
    end
  end

  always_comb begin
    if (COVERS && checking) begin
      c_reserve_left : cover (u_launch.fire && u_launch.job_reserve);
      c_after_reserve : cover (tracked_finished && tracked_after_reserve);
      c_one_each : cover (engine_records[0] >= 2'd1 && engine_records[ENGINES-1] >= 2'd1);
      c_two_each : cover (engine_records[0] >= 2'd2 && engine_records[ENGINES-1] >= 2'd2 &&
                          tracked_finished);
      c_cancelled : cover (src_valid[1] && src_status[`FSL_STATUS_W+:`FSL_STATUS_W] ==
                           `FSL_STATUS_INPUT_MISSING);
    end
  end

endmodule
