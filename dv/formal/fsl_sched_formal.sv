`include "fsl_defs.vh"

module fsl_sched_formal #(
    parameter int ENGINES = 2,
    parameter int ENGINE_W = 1,
    parameter int CYCLE_W = 16,
    parameter int MAX_JOBS = 2,
    parameter int COVERS = 1,
    parameter bit ORDER = 1,
    parameter bit INVARIANTS = 1,
    parameter int QUEUE_DEPTH = 16,
    parameter bit RECORDS = 1
) (
    input logic clk,
    input logic rst,
    input logic symbol_strobe,
    input logic dec_desc_valid,
    input logic [351:0] dec_desc_data,
    input logic occ_query_held,
    input logic occ_query_buffer,
    input logic occ_query_complete,
    input logic occ_query_bad,
    input logic [14:0] occ_query_length,
    input logic [15:0] occ_need_seq0,
    input logic [15:0] occ_need_seq1,
    input logic [15:0] occ_need_seq2,
    input logic [ENGINES-1:0] found,
    input logic [3:0][15:0] t_core_choice,

    // read by the latency stand-in
    input logic latency_go,
    input logic latency_refuse,
    input logic [5:0] latency_t_rr,
    input logic [5:0] latency_t_more,
    input logic [14:0] latency_extent
);

  // T_core of each configuration class, chosen freely in reset and fixed after
  logic [3:0][15:0] t_core_class;

  always_ff @(posedge clk) begin
    if (rst) t_core_class <= t_core_choice;
  end

  always_comb begin
    for (int c = 0; c < 4; c++) assume (t_core_class[c] >= 16'd4 && t_core_class[c] < 16'd256);
  end

  function automatic logic [15:0] decode_time(logic [1:0] class_index, logic [`FSL_K_W-1:0] k);
    return t_core_class[class_index] + 16'd6 + 16'(k[7:3]) + 16'(k[2:0] != 3'd0);
  endfunction

  // timer: strobes on free cycles, each carrying the cycle count as slot_time,
  // so the tick of a job is the cycle equal to its START
  logic [CYCLE_W-1:0] now;

  always_ff @(posedge clk) begin
    if (rst) now <= '0;
    else now <= now + 1'b1;
  end

  wire [31:0] slot_time = 32'(now);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  logic dec_rec_valid;
  logic [511:0] dec_rec_data;
  logic [ENGINES-1:0] record_at;

  // jobs submitted and records out; tags number the jobs in submission order
  logic [15:0] submitted;
  logic [15:0] recorded;
  wire [15:0] outstanding = submitted - recorded;

  always_ff @(posedge clk) begin
    if (rst) begin
      submitted <= '0;
      recorded <= '0;
    end else begin
      submitted <= submitted + 16'(dec_desc_valid);
      recorded <= recorded + 16'(dec_rec_valid);
    end
  end

  // descriptors: decode opcode, UCI with CRC6 at N = 32, no PDCCH candidate,
  // at most MAX_JOBS without a record
  wire [15:0] desc_tag = dec_desc_data[31:16];
  wire [7:0] desc_a = dec_desc_data[39:32];
  wire [13:0] desc_e = dec_desc_data[53:40];
  wire [31:0] desc_start = dec_desc_data[95:64];
  wire [29:0] desc_budget = dec_desc_data[125:96];
  wire [13:0] desc_llr_offset = dec_desc_data[173:160];

  always_comb begin
    if (!started) assume (rst);
    if (dec_desc_valid) begin
      // without the record path, the bound is on jobs since reset
      assume ((RECORDS ? outstanding : submitted) < 16'(MAX_JOBS));
      assume (dec_desc_data[7:0] == 8'h01);
      assume (dec_desc_data[9:8] == `FSL_MODE_UCI);
      assume (!dec_desc_data[12]);
      assume (desc_a >= 8'd12 && desc_a <= 8'd19);
      assume (desc_e >= 14'(desc_a) + 14'd9 && desc_e <= 14'd32);
      assume (desc_llr_offset <= 14'd16000);
      assume (desc_budget < 30'(1 << (CYCLE_W - 2)));
      assume (desc_start[31:CYCLE_W] == '0);
      // fields that only steer rate recovery and the read-out are zero
      assume (dec_desc_data[351:128] == '0 && dec_desc_data[15:10] == '0 &&
              dec_desc_data[63:54] == '0);
    end
    // T_rr is at least 42 in the specification; the tracker needs T_load >= 2,
    // because a job's tracker entry is written on the cycle after its load start
    assume (latency_t_rr >= 6'd2);
  end

  logic [ENGINES-1:0] eng_load_start;
  logic [ENGINES-1:0] eng_dec_start;
  logic [ENGINES-1:0] eng_done;
  logic [`FSL_MODE_W-1:0] load_mode;
  logic [`FSL_N_LOG_W-1:0] load_n_log;
  logic [`FSL_A_W-1:0] load_a;
  logic [`FSL_K_W-1:0] load_k;
  logic [`FSL_E_W-1:0] load_e;
  logic err_timing;
  logic [ENGINES*`FSL_STATUS_W-1:0] done_status;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      done_status[e*`FSL_STATUS_W+:`FSL_STATUS_W] = found[e] ? `FSL_STATUS_FOUND : `FSL_STATUS_NOT_FOUND;
    end
  end

  // the encoder sends no records, so the merge carries decode records only
  fsl_sched #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(1024),
      .DEC_UPLINK(1),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W(CYCLE_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk(clk),
      .rst(rst),
      .slot_time(slot_time),
      .symbol_strobe(symbol_strobe),
      .cycle(),
      .strobe_seen(),
      .strobe_cycle(),
      .strobe_slot(),
      .err_timing(err_timing),
      .dec_queue_pop(),
      .dec_desc_valid(dec_desc_valid),
      .dec_desc_data(dec_desc_data),
      .dec_rec_valid(dec_rec_valid),
      .dec_rec_data(dec_rec_data),
      .dec_rec_hold(),
      .late_leave(),
      .enc_rec_valid('0),
      .enc_rec_status('0),
      .enc_rec_tag('0),
      .enc_rec_tick_slot('0),
      .enc_rec_observed('0),
      .enc_rec_start_offset('0),
      .occ_query_seq(),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(occ_query_buffer),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(occ_need_seq0),
      .occ_need_seq1(occ_need_seq1),
      .occ_need_seq2(occ_need_seq2),
      .occ_need(),
      .occ_release_valid(),
      .occ_release_seq(),
      .eng_load_start(eng_load_start),
      .load_mode(load_mode),
      .load_n_log(load_n_log),
      .load_a(load_a),
      .load_k(load_k),
      .load_e(load_e),
      .load_crc_len(),
      .load_rnti(),
      .load_rnti_count(),
      .eng_dec_start(eng_dec_start),
      .eng_done(eng_done),
      .eng_done_status(done_status),
      .eng_done_payload('0),
      .eng_done_metric('0),
      .eng_done_rnti_index('0),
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
      .rr_shift()
  );

  // record fields
  wire [3:0] rec_status = dec_rec_data[3:0];
  wire [1:0] rec_engine = dec_rec_data[9:8];
  wire [15:0] rec_tag = dec_rec_data[31:16];
  wire [31:0] rec_tick_slot = dec_rec_data[95:64];
  wire [31:0] rec_predicted = dec_rec_data[127:96];
  wire [31:0] rec_observed = dec_rec_data[159:128];
  wire rec_from_engine = dec_rec_valid && (rec_status == `FSL_STATUS_FOUND ||
      rec_status == `FSL_STATUS_NOT_FOUND || rec_status == `FSL_STATUS_INPUT_MISSING ||
      rec_status == `FSL_STATUS_INPUT_ERROR);

  // open jobs: tag, whether issued, the engine, its issue number on that
  // engine, and the stand-in's done cycle
  logic [MAX_JOBS-1:0] open_valid;
  logic [MAX_JOBS-1:0][15:0] open_tag;
  logic [MAX_JOBS-1:0] open_issued;
  logic [MAX_JOBS-1:0][ENGINE_W-1:0] open_engine;
  logic [MAX_JOBS-1:0][7:0] open_order;
  logic [MAX_JOBS-1:0][CYCLE_W-1:0] open_done;
  logic [ENGINES-1:0][7:0] issue_count;
  logic [ENGINES-1:0] done_any;
  logic [ENGINES-1:0][15:0] done_tag;
  wire issue = dut.commit;
  wire [ENGINE_W-1:0] issue_engine = dut.commit_engine;
  wire [15:0] issue_tag = dut.job_tag_reg;
  logic [MAX_JOBS-1:0] free_pick;
  logic [MAX_JOBS-1:0] rec_hit;
  logic [MAX_JOBS-1:0] issue_hit;
  logic [MAX_JOBS-1:0] desc_hit;

  always_comb begin
    free_pick = '0;
    for (int j = MAX_JOBS - 1; j >= 0; j--) if (!open_valid[j]) free_pick = MAX_JOBS'(1) << j;
    for (int j = 0; j < MAX_JOBS; j++) begin
      rec_hit[j] = open_valid[j] && open_tag[j] == rec_tag;
      issue_hit[j] = open_valid[j] && open_tag[j] == issue_tag;
      desc_hit[j] = open_valid[j] && open_tag[j] == desc_tag;
    end
  end

  // firmware never reuses the tag of a job without a record
  always_comb begin
    if (dec_desc_valid) assume (desc_hit == '0);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_valid <= '0;
      issue_count <= '0;
    end else begin
      for (int j = 0; j < MAX_JOBS; j++) begin
        if (dec_rec_valid && rec_hit[j]) open_valid[j] <= 1'b0;
        if (dec_desc_valid && free_pick[j]) begin
          open_valid[j] <= 1'b1;
          open_tag[j] <= desc_tag;
          open_issued[j] <= 1'b0;
        end
        if (issue && issue_hit[j]) begin
          open_issued[j] <= 1'b1;
          open_engine[j] <= issue_engine;
          open_order[j] <= issue_count[issue_engine];
        end
        for (int e = 0; e < ENGINES; e++) begin
          if (done_any[e] && open_valid[j] && open_tag[j] == done_tag[e]) open_done[j] <= now;
        end
      end
      if (issue) issue_count[issue_engine] <= issue_count[issue_engine] + 8'd1;
    end
  end

  function automatic logic order_before(logic [7:0] first, logic [7:0] second);
    logic [7:0] difference;
    difference = second - first;
    return difference != 8'd0 && difference <= 8'(MAX_JOBS);
  endfunction

  // every record belongs to an open job; a refusal to one never issued, an
  // engine record to one issued to that engine and the oldest issued there;
  // each job is issued once
  logic rec_issued;
  logic [ENGINE_W-1:0] rec_issued_engine;
  logic [7:0] rec_order;
  logic [CYCLE_W-1:0] rec_done;
  logic rec_oldest;

  always_comb begin
    rec_issued = 1'b0;
    rec_issued_engine = '0;
    rec_order = '0;
    rec_done = '0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (rec_hit[j]) begin
        rec_issued = open_issued[j];
        rec_issued_engine = open_engine[j];
        rec_order = open_order[j];
        rec_done = open_done[j];
      end
    end
    rec_oldest = 1'b1;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (open_valid[j] && !rec_hit[j] && open_issued[j] && open_engine[j] == rec_issued_engine &&
          order_before(open_order[j], rec_order))
        rec_oldest = 1'b0;
    end
  end

  a_record_open : assert property (@(posedge clk)
      !ORDER || !checking || !dec_rec_valid || rec_hit != '0);
  a_refusal_not_issued : assert property (@(posedge clk)
      !ORDER || !checking || !dec_rec_valid || rec_from_engine || !rec_issued);
  a_record_issued : assert property (@(posedge clk)
      !ORDER || !checking || !rec_from_engine ||
      (rec_issued && 2'(rec_issued_engine) == rec_engine));
  a_record_in_order : assert property (@(posedge clk)
      !ORDER || !checking || !rec_from_engine || rec_oldest);
  a_issue_open : assert property (@(posedge clk)
      !ORDER || !checking || !issue || (issue_hit & ~open_issued) != '0);

  // OBSERVED of an engine record is the stand-in's done cycle from the tick
  a_observed : assert property (@(posedge clk)
      !ORDER || !checking || !rec_from_engine ||
      rec_observed == 32'(CYCLE_W'(rec_done - CYCLE_W'(rec_tick_slot))));

  // induction invariants. Every state that can last longer than the induction
  // depth is tied here to the jobs it holds: the job queue and its three
  // stores, the latency stand-in, the decision's head registers, the load-start
  // queue, the engine trackers with the stand-in engines, and the free-time
  // stamps. The decision pipeline, the tracker push and the record merge last a
  // few cycles and are covered by the induction depth.
  localparam int JOB_W = 268;
  localparam int KEY_W = 75;
  localparam int LAT_W = 101;
  localparam int ENTRY_W = ENGINE_W + CYCLE_W * 5 + 79 + 190;
  localparam int HALF = 1 << (CYCLE_W - 1);

  // serial order of cycle stamps, as the scheduler compares them
  function automatic logic at_or_after(logic [CYCLE_W-1:0] first, logic [CYCLE_W-1:0] second);
    logic [CYCLE_W-1:0] difference;
    difference = first - second;
    return !difference[CYCLE_W-1];
  endfunction

  function automatic logic near(logic [CYCLE_W-1:0] stamp, logic [CYCLE_W-1:0] base);
    logic [CYCLE_W-1:0] difference;
    difference = stamp - base;
    return difference < CYCLE_W'(HALF / 2);
  endfunction

  typedef struct packed {
    logic [15:0] tag;
    logic [7:0] a;
    logic [13:0] e;
    logic [31:0] start;
    logic [29:0] budget;
  } job_t;

  function automatic job_t job_fields(logic [JOB_W-1:0] word);
    job_t job;
    job.tag = word[267:252];
    job.a = word[246:239];
    job.e = word[238:225];
    job.start = word[224:193];
    job.budget = word[192:163];
    return job;
  endfunction

  function automatic logic job_ok(job_t job);
    return job.a >= 8'd12 && job.a <= 8'd19 && job.e >= 14'(job.a) + 14'd9 && job.e <= 14'd32 &&
        job.budget < 30'(1 << (CYCLE_W - 2)) && job.start[31:CYCLE_W] == '0;
  endfunction

  // figures as the latency stand-in writes them for a job of size a and e
  function automatic logic figures_ok(logic [7:0] a, logic [13:0] e, logic [7:0] k,
                                      logic [15:0] t_rr, logic [15:0] t_load,
                                      logic [15:0] t_exec, logic [15:0] t_sum);
    return k == a + 8'd6 && t_exec == decode_time({a[0], e[0]}, k) && t_rr >= 16'd2 &&
        t_rr < 16'd64 && t_load >= t_rr && t_load < 16'd128 && t_sum == t_load + t_exec;
  endfunction

  function automatic logic cancel_ok(logic [3:0] status);
    return status == `FSL_STATUS_FOUND || status == `FSL_STATUS_INPUT_MISSING ||
        status == `FSL_STATUS_INPUT_ERROR;
  endfunction

  // a refusal by the figures carries one of the figures' own status codes
  function automatic logic refusal_ok(logic refuse, logic [3:0] status);
    return refuse ? (status == `FSL_STATUS_BAD_DESCRIPTOR || status == `FSL_STATUS_UNSUPPORTED) :
        status == `FSL_STATUS_FOUND;
  endfunction

  function automatic logic figure_word_ok(logic [LAT_W-1:0] word, logic [7:0] a, logic [13:0] e);
    return figures_ok(a, e, word[91:84], word[78:63], word[62:47], word[46:31], word[30:15]) &&
        refusal_ok(word[100], word[99:96]);
  endfunction

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CYCLE_W-1:0] load_start;
    logic [CYCLE_W-1:0] rr_free;
    logic [CYCLE_W-1:0] dec_start;
    logic [CYCLE_W-1:0] done;
    logic [7:0] a;
    logic [7:0] k;
    logic [13:0] e;
  } entry_t;

  function automatic entry_t entry_fields(logic [ENTRY_W-1:0] word);
    entry_t entry;
    {entry.engine, entry.load_start, entry.rr_free, entry.dec_start, entry.done} =
        word[ENTRY_W-1-:ENGINE_W+CYCLE_W*4];
    entry.a = word[183:176];
    entry.k = word[175:168];
    entry.e = word[167:154];
    return entry;
  endfunction

  // a committed job: figures, and load, rate recovery, decode and done in order
  function automatic logic entry_ok(entry_t entry, logic [CYCLE_W-1:0] base);
    return entry.k == entry.a + 8'd6 && entry.done - entry.dec_start ==
        CYCLE_W'(decode_time({entry.a[0], entry.e[0]}, entry.k)) &&
        near(entry.load_start, base) && near(entry.done, base) &&
        near(entry.rr_free, entry.load_start + 2'd2) && near(entry.dec_start, entry.rr_free) &&
        near(entry.done, entry.dec_start);
  endfunction

  localparam int SLOT_W = $clog2(QUEUE_DEPTH);

  wire [SLOT_W:0] queue_head = dut.u_queue.head_reg;
  wire [SLOT_W:0] queue_lat = dut.u_queue.lat_reg;
  wire [SLOT_W:0] queue_tail = dut.u_queue.tail_reg;
  wire [SLOT_W:0] queue_used = queue_tail - queue_head;
  wire [SLOT_W:0] queue_figured = queue_lat - queue_head;
  wire [6:0] queued = 7'(queue_used);
  wire [6:0] figured = 7'(queue_figured);
  wire [2:0] pipeline = 3'(dut.u_admit.s1_valid) + 3'(dut.u_admit.s2_valid) + 3'(dut.u_admit.s3_valid);
  wire [6:0] launch_count = dut.u_launch.u_pending.count_reg;
  wire [4:0] merged = dut.u_record.write_ptr_reg - dut.u_record.read_ptr_reg;
  logic [ENGINES-1:0][2:0] tracker_jobs;
  logic [ENGINES-1:0] tracker_loaded;
  logic [ENGINES-1:0] tracker_decoding;
  logic [ENGINES-1:0][15:0] tracker_loaded_tag;
  logic [ENGINES-1:0][15:0] tracker_decoding_tag;
  logic [MAX_JOBS-1:0][15:0] queued_tag;
  logic [6:0] tracked;

  always_comb begin
    tracked = '0;
    for (int e = 0; e < ENGINES; e++) tracked = tracked + 7'(dut.track_push[e]) + 7'(tracker_jobs[e]);
  end

  // every outstanding job is held somewhere in the scheduler, so none is lost
  wire [15:0] held = 16'(dut.desc_valid_reg) + 16'(queued) + 16'(pipeline) +
      16'(dut.u_admit.out_valid && !dut.u_admit.out_admit) + 16'(launch_count) + 16'(tracked) +
      16'(merged) + 16'(dec_rec_valid);

  a_one_decision : assert property (@(posedge clk)
      !INVARIANTS || !checking || 3'(pipeline) + 3'(dut.u_admit.out_valid) <= 3'd1);
  a_jobs_held : assert property (@(posedge clk) !INVARIANTS || !checking || held == outstanding);
  a_outstanding : assert property (@(posedge clk) !INVARIANTS || !checking || outstanding <= 16'(MAX_JOBS));
  a_queue_bounds : assert property (@(posedge clk)
      !INVARIANTS || !checking || (queued <= 7'(MAX_JOBS) && figured <= queued && launch_count <= 7'(MAX_JOBS) &&
                    merged <= 5'(MAX_JOBS)));

  // time, and the held strobe carries its own cycle as slot_time
  a_time : assert property (@(posedge clk)
      !INVARIANTS || !checking || (dut.u_timer.cycle == now && dut.u_timer.cycle_plus_adm == now + 3'd4 &&
                    dut.u_timer.strobe_slot == 32'(dut.u_timer.strobe_cycle)));

  // job queue: descriptors, keys and figures of each held job
  genvar d;
  generate
    for (d = 0; d < MAX_JOBS; d++) begin : g_queued
      wire [SLOT_W-1:0] index = SLOT_W'(queue_head + (SLOT_W + 1)'(d));
      wire [JOB_W-1:0] job_word = dut.u_queue.u_jobs.g_flops.memory[index];
      wire [KEY_W-1:0] key_word = dut.u_queue.u_keys.g_flops.memory[index];
      wire [LAT_W-1:0] figure_word = dut.u_queue.u_figures.g_flops.memory[index];
      job_t job;

      assign job = job_fields(job_word);
      assign queued_tag[d] = job_word[267:252];

      a_job : assert property (@(posedge clk)
          !INVARIANTS || !checking || 7'(d) >= queued || (job_ok(job) && key_word[71:64] == job.a &&
                                            key_word[63:50] == job.e));
      a_figures : assert property (@(posedge clk)
          !INVARIANTS || !checking || 7'(d) >= figured || figure_word_ok(figure_word, job.a, job.e));
    end
  endgenerate

  // latency stand-in working on the entry at lat
  wire [SLOT_W-1:0] lat_index = SLOT_W'(queue_lat);
  wire [KEY_W-1:0] key_read = dut.u_queue.u_keys.g_flops.rdata_reg;
  wire [KEY_W-1:0] key_at_lat = dut.u_queue.u_keys.g_flops.memory[lat_index];
  wire [1:0] lat_state = dut.u_latency.state_reg;

  a_latency_entry : assert property (@(posedge clk)
      !INVARIANTS || !checking || lat_state == 2'd0 || (figured < queued &&
                                         key_read == key_at_lat));
  a_latency_figures : assert property (@(posedge clk)
      !INVARIANTS || !checking || lat_state < 2'd2 ||
      (figures_ok(key_read[71:64], key_read[63:50], dut.u_latency.lat_k, dut.u_latency.lat_t_rr,
                  dut.u_latency.t_load_reg, dut.u_latency.lat_t_exec,
                  dut.u_latency.t_load_reg + dut.u_latency.lat_t_exec) &&
       refusal_ok(dut.u_latency.lat_refuse, dut.u_latency.lat_status)));

  // queue head as read for the decision
  wire [SLOT_W-1:0] head_index = SLOT_W'(queue_head);
  wire [JOB_W-1:0] head_job_word = dut.u_queue.u_jobs.g_flops.memory[head_index];
  wire [LAT_W-1:0] head_figure_word = dut.u_queue.u_figures.g_flops.memory[head_index];
  job_t head_job;
  assign head_job = job_fields(head_job_word);

  a_head_loading : assert property (@(posedge clk)
      !INVARIANTS || !checking || !dut.u_admit.loading_reg ||
      (!dut.u_admit.loaded_reg && figured != 7'd0 && dut.head_loading_reg &&
       dut.u_queue.u_jobs.g_flops.rdata_reg == head_job_word &&
       dut.u_queue.u_figures.g_flops.rdata_reg == head_figure_word));
  a_head_loading_same : assert property (@(posedge clk)
      !INVARIANTS || !checking || dut.head_loading_reg == dut.u_admit.loading_reg);
  a_head_loaded : assert property (@(posedge clk)
      !INVARIANTS || !checking || !dut.u_admit.loaded_reg ||
      (figured != 7'd0 && dut.u_admit.start_reg == head_job.start &&
       dut.u_admit.budget_reg == head_job.budget &&
       dut.u_admit.t_rr_reg == head_figure_word[78:63] &&
       dut.u_admit.t_load_reg == head_figure_word[62:47] &&
       dut.u_admit.t_exec_reg == head_figure_word[46:31] &&
       dut.u_admit.t_sum_reg == head_figure_word[30:15] &&
       dut.u_admit.refuse_reg == head_figure_word[100] &&
       dut.u_admit.status_reg == head_figure_word[99:96] &&
       dut.hold_tag_reg == head_job.tag && dut.hold_a_reg == head_job.a &&
       dut.hold_start_reg == head_job.start &&
       dut.hold_e_reg == head_job.e && dut.hold_k_reg == head_figure_word[91:84]));

  // a decision waits at most C_ADM cycles for the cadence
  a_decision_wait : assert property (@(posedge clk)
      !INVARIANTS || !checking ||
      !dut.u_admit.prev_busy || CYCLE_W'(dut.u_admit.prev_stamp - now) <= CYCLE_W'(4));

  // free-time stamps are never behind the counter
  a_stamps_ahead : assert property (@(posedge clk)
      !INVARIANTS || !checking || ((!dut.u_admit.prev_busy || at_or_after(dut.u_admit.prev_stamp, now)) &&
                    (!dut.u_admit.rr_busy || near(dut.u_admit.rr_stamp, now))));

  // load-start queue: at most two entries, so both sit in the output buffer
  // the invariants read the queue's RAM form, built at QUEUE_DEPTH 16 and up
  logic [1:0] buffered;
  logic buffer_read;
  logic [ENTRY_W-1:0] oldest_word;
  logic [ENTRY_W-1:0] youngest_word;
  entry_t oldest;
  entry_t youngest;

  assign oldest = entry_fields(oldest_word);
  assign youngest = entry_fields(youngest_word);

  wire [15:0] oldest_tag = oldest_word[236:221];
  wire [15:0] youngest_tag = youngest_word[236:221];

  if (INVARIANTS) begin : g_launch_ram
    assign buffered = dut.u_launch.u_pending.g_ram.buffer_count_reg;
    assign buffer_read = dut.u_launch.u_pending.g_ram.buffer_read_ptr_reg;
    assign oldest_word = dut.u_launch.u_pending.g_ram.buffer_reg[buffer_read];
    assign youngest_word = dut.u_launch.u_pending.g_ram.buffer_reg[!buffer_read];

    a_launch_buffer : assert property (@(posedge clk)
        !checking || (dut.u_launch.u_pending.g_ram.ram_count_reg == '0 &&
                      !dut.u_launch.u_pending.g_ram.in_flight_reg && 7'(buffered) == launch_count &&
                      !dut.u_launch.u_pending.full_reg &&
                      dut.u_launch.u_pending.g_ram.buffer_write_ptr_reg == (buffer_read ^ buffered[0]) &&
                      buffered <= 2'd2));
  end else begin : g_launch_none
    assign buffered = '0;
    assign buffer_read = 1'b0;
    assign oldest_word = '0;
    assign youngest_word = '0;
  end
  a_launch_ticks : assert property (@(posedge clk)
      !INVARIANTS || !checking || ((buffered == 2'd0 || oldest_word[284:269] == oldest_word[252:237]) &&
                    (buffered < 2'd2 || youngest_word[284:269] == youngest_word[252:237])));
  a_launch_oldest : assert property (@(posedge clk)
      !INVARIANTS || !checking || buffered == 2'd0 ||
      (entry_ok(oldest, now) && dut.u_admit.rr_busy && at_or_after(dut.u_admit.rr_stamp, oldest.rr_free)));
  a_launch_youngest : assert property (@(posedge clk)
      !INVARIANTS || !checking || buffered < 2'd2 ||
      (entry_ok(youngest, now) && near(youngest.load_start, oldest.rr_free) &&
       at_or_after(dut.u_admit.rr_stamp, youngest.rr_free) &&
       (youngest.engine != oldest.engine ||
        (at_or_after(youngest.load_start, oldest.dec_start) &&
         at_or_after(youngest.dec_start, oldest.done)))));


  // where each outstanding job is: its tag, whether it was issued, the engine,
  // and its place in that engine's order (lower is older)
  localparam int LOCATIONS = 3 + MAX_JOBS + 2 + 3 * ENGINES + MAX_JOBS;
  localparam int FIELDS_W = 391;

  logic [LOCATIONS-1:0] loc_valid;
  logic [LOCATIONS-1:0][15:0] loc_tag;
  logic [LOCATIONS-1:0] loc_issued;
  logic [LOCATIONS-1:0][ENGINE_W-1:0] loc_engine;
  logic [LOCATIONS-1:0][3:0] loc_rank;
  logic [MAX_JOBS-1:0][FIELDS_W-1:0] merge_word;

  genvar b;
  logic [7:0][1:0][FIELDS_W-1:0] bank_rows;

  generate
    for (b = 0; b < 8; b++) begin : g_bank_rows
      assign bank_rows[b][0] = dut.u_record.g_bank[b].entry_reg[0];
      assign bank_rows[b][1] = dut.u_record.g_bank[b].entry_reg[1];
    end
  endgenerate

  generate
    for (d = 0; d < MAX_JOBS; d++) begin : g_merge
      wire [3:0] place = 4'(dut.u_record.read_ptr_reg) + 4'(d);
      logic [FIELDS_W-1:0] word;

      always_comb begin
        word = '0;
        for (int r = 0; r < 2; r++) begin
          if (place[3] == 1'(r)) begin
            case (place[2:0])
              3'd0: word = bank_rows[0][r];
              3'd1: word = bank_rows[1][r];
              3'd2: word = bank_rows[2][r];
              3'd3: word = bank_rows[3][r];
              3'd4: word = bank_rows[4][r];
              3'd5: word = bank_rows[5][r];
              3'd6: word = bank_rows[6][r];
              default: word = bank_rows[7][r];
            endcase
          end
        end
      end

      assign merge_word[d] = word;
    end
  endgenerate

  function automatic logic engine_status(logic [3:0] status);
    return status == `FSL_STATUS_FOUND || status == `FSL_STATUS_NOT_FOUND ||
        status == `FSL_STATUS_INPUT_MISSING || status == `FSL_STATUS_INPUT_ERROR;
  endfunction

  localparam int LOC_QUEUE = 1;
  localparam int LOC_DECISION = LOC_QUEUE + MAX_JOBS;
  localparam int LOC_OLDEST = LOC_DECISION + 1;
  localparam int LOC_YOUNGEST = LOC_OLDEST + 1;
  localparam int LOC_ENGINE = LOC_YOUNGEST + 1;
  localparam int LOC_MERGE = LOC_ENGINE + 3 * ENGINES;
  localparam int LOC_OUT = LOC_MERGE + MAX_JOBS;

  always_comb begin
    loc_valid = '0;
    loc_tag = '0;
    loc_issued = '0;
    loc_engine = '0;
    loc_rank = '0;

    // before issue: intake, queue, decision
    loc_valid[0] = dut.desc_valid_reg;
    loc_tag[0] = dut.desc_reg[31:16];
    for (int q = 0; q < MAX_JOBS; q++) begin
      loc_valid[LOC_QUEUE+q] = 7'(q) < queued;
      loc_tag[LOC_QUEUE+q] = queued_tag[q];
    end
    loc_valid[LOC_DECISION] = pipeline != 3'd0 || (dut.u_admit.out_valid && !dut.u_admit.out_admit);
    loc_tag[LOC_DECISION] = dut.job_tag_reg;

    // issued: load-start queue, tracker push, trackers
    loc_valid[LOC_OLDEST] = buffered != 2'd0;
    loc_tag[LOC_OLDEST] = oldest_tag;
    loc_issued[LOC_OLDEST] = 1'b1;
    loc_engine[LOC_OLDEST] = oldest.engine;
    loc_rank[LOC_OLDEST] = 4'd7;
    loc_valid[LOC_YOUNGEST] = buffered == 2'd2;
    loc_tag[LOC_YOUNGEST] = youngest_tag;
    loc_issued[LOC_YOUNGEST] = 1'b1;
    loc_engine[LOC_YOUNGEST] = youngest.engine;
    loc_rank[LOC_YOUNGEST] = 4'd8;
    for (int e = 0; e < ENGINES; e++) begin
      loc_valid[LOC_ENGINE+3*e] = dut.track_push[e];
      loc_tag[LOC_ENGINE+3*e] = dut.track_tag;
      loc_rank[LOC_ENGINE+3*e] = 4'd6;
      loc_valid[LOC_ENGINE+3*e+1] = tracker_loaded[e];
      loc_tag[LOC_ENGINE+3*e+1] = tracker_loaded_tag[e];
      loc_rank[LOC_ENGINE+3*e+1] = 4'd5;
      loc_valid[LOC_ENGINE+3*e+2] = tracker_decoding[e];
      loc_tag[LOC_ENGINE+3*e+2] = tracker_decoding_tag[e];
      loc_rank[LOC_ENGINE+3*e+2] = 4'd4;
      for (int i = 0; i < 3; i++) begin
        loc_issued[LOC_ENGINE+3*e+i] = 1'b1;
        loc_engine[LOC_ENGINE+3*e+i] = ENGINE_W'(e);
      end
    end

    // records: merge and output
    for (int m = 0; m < MAX_JOBS; m++) begin
      loc_valid[LOC_MERGE+m] = 5'(m) < merged;
      loc_tag[LOC_MERGE+m] = merge_word[m][379:364];
      loc_issued[LOC_MERGE+m] = engine_status(merge_word[m][389:386]);
      loc_engine[LOC_MERGE+m] = ENGINE_W'(merge_word[m][381:380]);
      loc_rank[LOC_MERGE+m] = 4'(1 + m);
    end
    loc_valid[LOC_OUT] = dec_rec_valid;
    loc_tag[LOC_OUT] = rec_tag;
    loc_issued[LOC_OUT] = rec_from_engine;
    loc_engine[LOC_OUT] = ENGINE_W'(rec_engine);
  end

  // each held job has its own tag, is open, and was issued as its place says
  logic locations_distinct;
  logic locations_open;
  logic locations_ordered;
  logic table_ok;

  always_comb begin
    logic [7:0] order_i;
    logic [7:0] order_j;
    logic found_here;
    locations_distinct = 1'b1;
    locations_open = 1'b1;
    locations_ordered = 1'b1;
    for (int i = 0; i < LOCATIONS; i++) begin
      found_here = 1'b0;
      for (int j = 0; j < MAX_JOBS; j++) begin
        if (open_valid[j] && open_tag[j] == loc_tag[i] && open_issued[j] == loc_issued[i] &&
            (!loc_issued[i] || open_engine[j] == loc_engine[i]))
          found_here = 1'b1;
      end
      if (loc_valid[i] && !found_here) locations_open = 1'b0;
      for (int k = i + 1; k < LOCATIONS; k++) begin
        if (loc_valid[i] && loc_valid[k] && loc_tag[i] == loc_tag[k]) locations_distinct = 1'b0;
      end
    end
    for (int i = 0; i < LOCATIONS; i++) begin
      for (int k = 0; k < LOCATIONS; k++) begin
        order_i = '0;
        order_j = '0;
        for (int j = 0; j < MAX_JOBS; j++) begin
          if (open_valid[j] && open_tag[j] == loc_tag[i]) order_i = open_order[j];
          if (open_valid[j] && open_tag[j] == loc_tag[k]) order_j = open_order[j];
        end
        if (loc_valid[i] && loc_valid[k] && loc_issued[i] && loc_issued[k] &&
            loc_engine[i] == loc_engine[k] && loc_rank[i] < loc_rank[k] && !order_before(order_i, order_j))
          locations_ordered = 1'b0;
      end
    end
    table_ok = 1'b1;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (open_valid[j] && open_issued[j] && !order_before(open_order[j], issue_count[open_engine[j]]))
        table_ok = 1'b0;
      for (int k = j + 1; k < MAX_JOBS; k++) begin
        if (open_valid[j] && open_valid[k] && open_tag[j] == open_tag[k]) table_ok = 1'b0;
      end
    end
  end

  a_open_count : assert property (@(posedge clk)
      !ORDER || !INVARIANTS || !checking || 16'($countones(open_valid)) == outstanding);
  a_open_table : assert property (@(posedge clk) !ORDER || !INVARIANTS || !checking || table_ok);
  a_locations_distinct : assert property (@(posedge clk) !ORDER || !INVARIANTS || !checking || locations_distinct);
  a_locations_open : assert property (@(posedge clk) !ORDER || !INVARIANTS || !checking || locations_open);
  a_locations_ordered : assert property (@(posedge clk) !ORDER || !INVARIANTS || !checking || locations_ordered);

  // engines: each a stand-in that takes the job's figures at load start and
  // finishes exactly T_core + T_out after its decode start, as fsl_dec_seq is
  // proved to do
  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit++) begin : g_engine
      logic [15:0] shadow_time;
      logic [15:0] left;
      logic busy;
      wire [15:0] load_time = decode_time({load_a[0], load_e[0]}, load_k);

      assign eng_done[unit] = busy && (left == 16'd1);

      always_ff @(posedge clk) begin
        if (rst) begin
          busy <= 1'b0;
          left <= '0;
          shadow_time <= '0;
        end else begin
          if (eng_load_start[unit]) shadow_time <= load_time;
          if (eng_dec_start[unit]) begin
            busy <= 1'b1;
            left <= shadow_time;
          end else if (busy) begin
            busy <= (left != 16'd1);
            left <= left - 16'd1;
          end
        end
      end

      wire record_here = rec_from_engine && (rec_engine == 2'(unit));

      assign record_at[unit] = record_here;
      assign done_any[unit] = eng_done[unit];
      assign done_tag[unit] = dut.g_engine[unit].u_engine.tag_reg[dut.g_engine[unit].u_engine.done_ptr_reg[1:0]];

      // tracker and stand-in: the job decoding finishes on its stamped cycle,
      // the job loaded next has the stand-in's figure, and both lie before the
      // engine's free-time stamps
      wire [2:0] track_write = dut.g_engine[unit].u_engine.write_ptr_reg;
      wire [2:0] track_start = dut.g_engine[unit].u_engine.start_ptr_reg;
      wire [2:0] track_done = dut.g_engine[unit].u_engine.done_ptr_reg;
      wire [1:0] start_slot = track_start[1:0];
      wire [1:0] done_slot = track_done[1:0];
      wire decoding = track_done != track_start;

      wire loaded = track_start != track_write;
      assign tracker_jobs[unit] = track_write - track_done;
      assign tracker_loaded[unit] = loaded;
      assign tracker_decoding[unit] = decoding;
      assign tracker_loaded_tag[unit] = dut.g_engine[unit].u_engine.tag_reg[start_slot];
      assign tracker_decoding_tag[unit] = dut.g_engine[unit].u_engine.tag_reg[done_slot];
      wire [CYCLE_W-1:0] decoding_done = dut.g_engine[unit].u_engine.done_reg[done_slot];
      wire [CYCLE_W-1:0] loaded_dec_start = dut.g_engine[unit].u_engine.dec_start_reg[start_slot];
      wire [CYCLE_W-1:0] loaded_done = dut.g_engine[unit].u_engine.done_reg[start_slot];
      wire engine_busy = dut.u_admit.engine_busy[unit];
      wire shadow_busy = dut.u_admit.shadow_busy[unit];
      wire [CYCLE_W-1:0] engine_stamp = dut.u_admit.engine_stamp[CYCLE_W*unit+:CYCLE_W];
      wire [CYCLE_W-1:0] shadow_stamp = dut.u_admit.shadow_stamp[CYCLE_W*unit+:CYCLE_W];
      wire launch_oldest_here = buffered != 2'd0 && oldest.engine == ENGINE_W'(unit);
      wire launch_youngest_here = buffered == 2'd2 && youngest.engine == ENGINE_W'(unit);

      wire [3:0] decoding_cancel = dut.g_engine[unit].u_engine.cancel_reg[done_slot];
      wire [3:0] loaded_cancel = dut.g_engine[unit].u_engine.cancel_reg[start_slot];

      wire [CYCLE_W-1:0] decoding_tick = dut.g_engine[unit].u_engine.tick_reg[done_slot];
      wire [CYCLE_W-1:0] loaded_tick = dut.g_engine[unit].u_engine.tick_reg[start_slot];
      wire [31:0] decoding_start = dut.g_engine[unit].u_engine.start_reg[done_slot];
      wire [31:0] loaded_start = dut.g_engine[unit].u_engine.start_reg[start_slot];

      // an admitted job's tick is the strobe that carried its START
      a_track_job : assert property (@(posedge clk)
          !INVARIANTS || !checking || ((!decoding || (cancel_ok(decoding_cancel) && decoding_tick == CYCLE_W'(decoding_start))) &&
                        (!loaded || (cancel_ok(loaded_cancel) && loaded_tick == CYCLE_W'(loaded_start)))));
      a_track_pointers : assert property (@(posedge clk)
          !INVARIANTS || !checking || (3'(track_start - track_done) <= 3'd1 && 3'(track_write - track_start) <= 3'd1));
      a_decoding : assert property (@(posedge clk)
          !INVARIANTS || !checking || (busy == decoding && (!decoding ||
                        (left != 16'd0 && left <= 16'd512 && decoding_done == now + CYCLE_W'(left) - 1'b1 &&
                         engine_busy && at_or_after(engine_stamp, decoding_done)))));
      a_loaded : assert property (@(posedge clk)
          !INVARIANTS || !checking || !loaded ||
          (CYCLE_W'(shadow_time) == loaded_done - loaded_dec_start && shadow_time != 16'd0 &&
           shadow_time <= 16'd512 &&
           near(loaded_dec_start, now) && near(loaded_done, now) &&
           at_or_after(loaded_done, loaded_dec_start) &&
           (!decoding || at_or_after(loaded_dec_start, decoding_done)) &&
           engine_busy && at_or_after(engine_stamp, loaded_done) &&
           shadow_busy && at_or_after(shadow_stamp, loaded_dec_start)));
      a_stamps : assert property (@(posedge clk)
          !INVARIANTS || !checking || ((!engine_busy || near(engine_stamp, now)) &&
                        (!shadow_busy || near(shadow_stamp, now)) &&
                        (!shadow_busy || (engine_busy && at_or_after(engine_stamp, shadow_stamp)))));

      // load-start queue entries of this engine come after its tracked jobs
      a_launch_after_tracked : assert property (@(posedge clk)
          !INVARIANTS || !checking || !launch_oldest_here ||
          (engine_busy && at_or_after(engine_stamp, oldest.done) && shadow_busy &&
           at_or_after(shadow_stamp, oldest.dec_start) &&
           (!decoding || at_or_after(oldest.dec_start, decoding_done)) &&
           (!loaded || (at_or_after(oldest.dec_start, loaded_done) &&
                        at_or_after(oldest.load_start, loaded_dec_start)))));
      a_launch_young_after_tracked : assert property (@(posedge clk)
          !INVARIANTS || !checking || !launch_youngest_here ||
          (engine_busy && at_or_after(engine_stamp, youngest.done) && shadow_busy &&
           at_or_after(shadow_stamp, youngest.dec_start) &&
           (!decoding || at_or_after(youngest.dec_start, decoding_done)) &&
           (!loaded || (at_or_after(youngest.dec_start, loaded_done) &&
                        at_or_after(youngest.load_start, loaded_dec_start)))));

      a_start_when_free : assert property (@(posedge clk)
          !RECORDS || !checking || !eng_dec_start[unit] || !busy || eng_done[unit]);
      always_comb begin
        if (COVERS == 1 && checking) begin
          c_record : cover (record_here && rec_status == `FSL_STATUS_FOUND);
        end
      end
    end
  endgenerate

  // every engine record is on its predicted cycle, and TIMING never rises
  a_predicted : assert property (@(posedge clk)
      !RECORDS || !checking || !rec_from_engine || rec_predicted == rec_observed);
  a_no_timing : assert property (@(posedge clk) !RECORDS || !checking || !err_timing);

  // the decision's contract with the load-start queue and the trackers, which
  // fsl_sched_issue_formal assumes: fewer than MAX_JOBS load starts waiting,
  // load starts in commit order and at least CONTRACT_LEAD cycles out, rate
  // recovery for at least two cycles, decode for exactly the engine time, and
  // on one engine a load only after the previous job's decode start and a
  // decode only after its done cycle
  localparam int CONTRACT_LEAD = 1;
  localparam int CONTRACT_WINDOW = HALF / 4;

  function automatic logic ahead(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier,
                                 int unsigned least);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference >= CYCLE_W'(least) && difference < CYCLE_W'(CONTRACT_WINDOW);
  endfunction

  logic [15:0] committed;
  logic [15:0] load_started;
  logic commit_seen;
  logic [CYCLE_W-1:0] commit_last_load;
  logic [ENGINES-1:0] commit_used;
  logic [ENGINES-1:0][CYCLE_W-1:0] commit_engine_dec;
  logic [ENGINES-1:0][CYCLE_W-1:0] commit_engine_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      committed <= '0;
      load_started <= '0;
      commit_seen <= 1'b0;
      commit_used <= '0;
    end else begin
      load_started <= load_started + 16'(eng_load_start != '0);
      if (issue) begin
        committed <= committed + 16'd1;
        commit_seen <= 1'b1;
        commit_last_load <= dut.commit_load_start;
        commit_used[issue_engine] <= 1'b1;
        commit_engine_dec[issue_engine] <= dut.commit_dec_start;
        commit_engine_done[issue_engine] <= dut.commit_done;
      end
    end
  end

  wire [15:0] commit_time = decode_time({dut.job_a_reg[0], dut.job_e_reg[0]}, dut.job_k_reg);

  a_commit_room : assert property (@(posedge clk)
      !checking || !issue || 16'(committed - load_started) < 16'(MAX_JOBS));
  a_commit_stamps : assert property (@(posedge clk)
      !checking || !issue ||
      (ahead(dut.commit_load_start, now, CONTRACT_LEAD) &&
       (!commit_seen || ahead(dut.commit_load_start, commit_last_load, 1)) &&
       ahead(dut.commit_rr_free, dut.commit_load_start, 2) &&
       ahead(dut.commit_dec_start, dut.commit_rr_free, 0) &&
       dut.commit_done - dut.commit_dec_start == CYCLE_W'(commit_time) &&
       ahead(dut.commit_done, now, 0)));
  a_commit_engine : assert property (@(posedge clk)
      !checking || !issue || !commit_used[issue_engine] ||
      (ahead(dut.commit_load_start, commit_engine_dec[issue_engine], 0) &&
       ahead(dut.commit_dec_start, commit_engine_done[issue_engine], 0)));

  // two records of each engine
  logic [ENGINES-1:0][1:0] engine_records;

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_records <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (record_at[e] && engine_records[e] != 2'd3) engine_records[e] <= engine_records[e] + 2'd1;
      end
    end
  end

  // two commits to each engine
  logic [ENGINES-1:0][1:0] engine_commits;

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_commits <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (issue && 32'(issue_engine) == e && engine_commits[e] != 2'd3) begin
          engine_commits[e] <= engine_commits[e] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    if (COVERS == 2 && checking) begin
      c_two_each : cover (engine_records[0] >= 2'd2 && engine_records[1] >= 2'd2);
    end
    if (COVERS == 3 && checking) begin
      c_two_commits_each : cover (engine_commits[0] >= 2'd2 && engine_commits[1] >= 2'd2);
    end
    if (COVERS == 1 && checking) begin
      c_cancelled : cover (rec_from_engine && rec_status == `FSL_STATUS_INPUT_MISSING);
      c_refused : cover (dec_rec_valid && rec_status == `FSL_STATUS_DEADLINE);
    end
  end

endmodule
