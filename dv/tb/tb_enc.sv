`timescale 1ns / 1ps
`include "fsl_defs.vh"

module tb_enc;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // dut
  logic desc_valid = 1'b0;
  logic [223:0] desc_data = '0;
  logic queue_pop;
  logic [31:0] cycle;
  logic [31:0] slot_time = '0;
  logic symbol_strobe = 1'b0;
  logic strobe_seen;
  logic [31:0] strobe_cycle;
  logic [31:0] strobe_slot;
  logic pay_valid;
  logic [58:0] pay_address;
  logic pay_issue;
  logic pay_beat = 1'b0;
  logic pay_beat_error = 1'b0;
  logic [127:0] pay_beat_data = '0;
  logic [2:0] rec_valid;
  logic [11:0] rec_status;
  logic [47:0] rec_tag;
  logic [95:0] rec_tick_slot;
  logic [95:0] rec_observed;
  logic [95:0] rec_start_offset;
  logic [63:0] tdata;
  logic [15:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready = 1'b0;

  fsl_enc dut (
      .clk(clk),
      .rst(rst),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .queue_pop(queue_pop),
      .cycle(cycle),
      .slot_time(slot_time),
      .symbol_strobe(symbol_strobe),
      .strobe_seen(strobe_seen),
      .strobe_cycle(strobe_cycle),
      .strobe_slot(strobe_slot),
      .pay_valid(pay_valid),
      .pay_address(pay_address),
      .pay_issue(pay_issue),
      .pay_beat(pay_beat),
      .pay_beat_error(pay_beat_error),
      .pay_beat_data(pay_beat_data),
      .rec_valid(rec_valid),
      .rec_status(rec_status),
      .rec_tag(rec_tag),
      .rec_tick_slot(rec_tick_slot),
      .rec_observed(rec_observed),
      .rec_start_offset(rec_start_offset),
      .m_axis_enc_tdata(tdata),
      .m_axis_enc_tuser(tuser),
      .m_axis_enc_tlast(tlast),
      .m_axis_enc_tvalid(tvalid),
      .m_axis_enc_tready(tready)
  );

  // cycle watchdog, so that a hung encoder fails instead of running into the wall clock
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  int unsigned elapsed = 0;

  always @(posedge clk) begin
    elapsed <= elapsed + 1;
    if (elapsed == WATCHDOG_CYCLES) $fatal(1, "tb_enc: cycle watchdog after %0d cycles", elapsed);
  end

  // timer, as the scheduler keeps it
  always @(posedge clk) begin
    if (rst) begin
      cycle <= '0;
      strobe_seen <= 1'b0;
      strobe_cycle <= '0;
      strobe_slot <= '0;
    end else begin
      cycle <= cycle + 1;
      if (symbol_strobe) begin
        strobe_seen <= 1'b1;
        strobe_cycle <= cycle;
        strobe_slot <= slot_time;
      end
    end
  end

  // jobs from the model
  typedef struct {
    int mode;
    int a;
    int e;
    int rnti;
    int n_log;
    logic [255:0] payload;
    logic [63:0] beats[$];
  } job_t;

  job_t pool[$];
  int errors = 0;

  task automatic load(input string path);
    int file;
    int words;
    int beats;
    int tag;
    int n_log;
    int kind;
    logic [63:0] value;
    job_t item;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_enc: cannot open %s", path);
    while (!$feof(file)) begin
      if ($fscanf(file, "job %d %d %d %d %d %d %d %d %d\n", item.mode, item.a, item.e, item.rnti,
                  tag, n_log, kind, words, beats) != 9)
        break;
      item.n_log = n_log;
      if ($fscanf(file, "%h\n", item.payload) != 1) $fatal(1, "tb_enc: bad payload line");
      item.beats = {};
      for (int w = 0; w < words; w++) void'($fscanf(file, "%h\n", value));
      for (int b = 0; b < beats; b++) begin
        if ($fscanf(file, "%h\n", value) != 1) $fatal(1, "tb_enc: bad beat line");
        item.beats.push_back(value);
      end
      pool.push_back(item);
    end
    $fclose(file);
    if (pool.size() < 40) $fatal(1, "tb_enc: too few jobs in %s", path);
  endtask

  function automatic void fail(input string message);
    if (errors < 20) $display("FAIL tb_enc: %s", message);
    errors++;
  endfunction

  // submitted jobs, named by their tag
  typedef enum int {
    EXPECT_DONE,
    EXPECT_LATE,
    EXPECT_BAD,
    EXPECT_BUS_ERROR,
    EXPECT_ANY
  } expect_t;

  typedef struct {
    int pool_index;
    expect_t outcome;
    logic [31:0] start;
    int latest;
    logic error;
    logic [7:0] opcode;
    int mode;
    logic [4:0] low_bits;
    int issue_cycle;
    bit issued;
    bit recorded;
    bit behind;
    int pop_cycle;
    int status;
  } sub_t;

  sub_t subs[int];
  int next_tag = 1;
  int tick_of_slot[int];
  int stream_order[$];
  int recorded = 0;
  int late_seen = 0;

  // descriptors, sixteen queue credits as fsl_regs gives them
  int queue_held = 0;
  int pending[$];

  function automatic logic [223:0] descriptor(input int tag);
    sub_t s = subs[tag];
    job_t j = pool[s.pool_index];
    logic [63:0] address = 64'(tag) << 5;
    logic [223:0] d = '0;
    d[7:0] = s.opcode;
    d[9:8] = 2'(s.mode);
    d[31:16] = 16'(tag);
    d[39:32] = 8'(j.a);
    d[53:40] = 14'(j.e);
    d[95:64] = s.start;
    d[125:96] = 30'(s.latest);
    d[191:128] = address | 64'(s.low_bits);
    d[207:192] = 16'(j.rnti);
    return d;
  endfunction

  function automatic int submit(input int pool_index, input expect_t outcome, input int start,
                                input int latest);
    sub_t s;
    s.pool_index = pool_index;
    s.outcome = outcome;
    s.start = 32'(start);
    s.latest = latest;
    s.error = 1'b0;
    s.opcode = 8'h02;
    s.mode = pool[pool_index].mode;
    s.low_bits = '0;
    s.issued = 0;
    s.recorded = 0;
    s.behind = 0;
    s.status = -1;
    s.issue_cycle = 0;
    subs[next_tag] = s;
    pending.push_back(next_tag);
    next_tag++;
    return next_tag - 1;
  endfunction

  bit driver_hold = 0;
  int sent[$];

  always @(negedge clk) begin
    if (driver_hold) begin
    end else if (rst) begin
      desc_valid <= 1'b0;
    end else if (pending.size() != 0 && queue_held < 16 && ($urandom % 4 != 0)) begin
      desc_valid <= 1'b1;
      sent.push_back(pending[0]);
      desc_data <= descriptor(pending.pop_front());
    end else begin
      desc_valid <= 1'b0;
    end
  end

  // jobs leave the queue in ring order
  always @(posedge clk) begin
    if (!rst && queue_pop) begin
      if (sent.size() == 0) fail("queue pop with no job queued");
      else subs[sent.pop_front()].pop_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst) queue_held <= 0;
    else queue_held <= queue_held + int'(desc_valid) - int'(queue_pop);
  end

  // payload reads: the read channel is busy on some cycles, data comes back in order
  int busy_percent = 0;
  int latency_min = 2;
  int latency_max = 2;
  logic channel_busy = 1'b0;
  typedef struct {
    int tag;
    int due;
  } read_t;
  read_t reads[$];
  int read_beat = 0;

  assign pay_issue = pay_valid && !channel_busy && !rst;

  always @(negedge clk) channel_busy <= ($urandom % 100) < busy_percent;

  always @(posedge clk) begin
    if (rst) begin
      reads.delete();
      read_beat <= 0;
    end else begin
      if (pay_issue) begin
        automatic int tag = int'(pay_address[15:0]);
        read_t r;
        if (!subs.exists(tag)) begin
          fail($sformatf("payload read of unknown job %0d", tag));
        end else begin
          if (subs[tag].issued) fail($sformatf("job %0d read twice", tag));
          subs[tag].issued = 1;
          subs[tag].issue_cycle = cycle;
        end
        r.tag = tag;
        r.due = cycle + 1 + latency_min + $urandom % (latency_max - latency_min + 1);
        reads.push_back(r);
      end
    end
  end

  // one beat a cycle once the head read is due
  always @(negedge clk) begin
    pay_beat <= 1'b0;
    pay_beat_error <= 1'b0;
    if (!rst && reads.size() != 0 && cycle >= reads[0].due) begin
      automatic int tag = reads[0].tag;
      pay_beat <= 1'b1;
      pay_beat_data <= read_beat == 0 ? pool[subs[tag].pool_index].payload[127:0]
          : pool[subs[tag].pool_index].payload[255:128];
      pay_beat_error <= subs[tag].error && read_beat == 1;
    end
  end

  always @(posedge clk) begin
    if (!rst && pay_beat) begin
      if (read_beat == 1) begin
        void'(reads.pop_front());
        read_beat <= 0;
      end else begin
        read_beat <= 1;
      end
    end
  end

  // strobes
  task automatic strobe(input int slot);
    @(negedge clk);
    symbol_strobe <= 1'b1;
    slot_time <= 32'(slot);
    @(posedge clk);
    tick_of_slot[slot] = cycle;
    @(negedge clk);
    symbol_strobe <= 1'b0;
  endtask

  // stream sink
  int ready_percent = 100;
  int first_beat[int];
  int stream_job = -1;
  int stream_beat = 0;
  int last_beat_cycle = -1;
  int last_beat_tag = -1;

  always @(negedge clk) tready <= !rst && (($urandom % 100) < ready_percent);

  // the last beat of each job, whose DONE record is due on the next cycle
  always @(posedge clk) begin
    if (!rst && tvalid && tready && tlast) begin
      last_beat_cycle <= int'(cycle);
      last_beat_tag <= int'(tuser);
    end
  end

  always @(posedge clk) begin
    if (!rst && tvalid && tready) begin
      if (stream_beat == 0) begin
        if (stream_order.size() == 0) begin
          fail($sformatf("beat at cycle %0d with no job to stream", cycle));
          stream_job = -1;
        end else begin
          stream_job = stream_order.pop_front();
        end
      end
      if (stream_job >= 0 && stream_beat == 0) first_beat[stream_job] = cycle;
      if (stream_job >= 0) begin
        automatic job_t j = pool[subs[stream_job].pool_index];
        automatic bit last = (stream_beat == j.beats.size() - 1);
        if (tuser !== 16'(stream_job)) fail($sformatf("beat of job %0d carries tag %0d", stream_job, tuser));
        if (tdata !== j.beats[stream_beat] || tlast !== last)
          fail($sformatf("job %0d (mode %0d A %0d E %0d) beat %0d: %h %b, expected %h %b",
                         stream_job, j.mode, j.a, j.e, stream_beat, tdata, tlast,
                         j.beats[stream_beat], last));
        if (last) begin
          stream_beat <= 0;
        end else begin
          stream_beat <= stream_beat + 1;
        end
      end
    end
  end

  // records, checked against the rules of the encode timing
  always @(posedge clk) begin
    if (!rst) begin
      for (int s = 0; s < 3; s++) begin
        if (rec_valid[s]) check_record(s);
      end
    end
  end

  function automatic void check_record(input int source);
    int tag = int'(rec_tag[16*source+:16]);
    int status = int'(rec_status[4*source+:4]);
    int observed = int'(rec_observed[32*source+:32]);
    int offset = int'(rec_start_offset[32*source+:32]);
    int tick;
    sub_t s;
    if (!subs.exists(tag)) begin
      fail($sformatf("record for unknown job %0d", tag));
      return;
    end
    s = subs[tag];
    if (s.recorded) fail($sformatf("second record for job %0d", tag));
    subs[tag].recorded = 1;
    subs[tag].status = status;
    recorded++;
    if (rec_tick_slot[32*source+:32] !== s.start) fail($sformatf("job %0d TICK_SLOT differs", tag));
    tick = tick_of_slot.exists(int'(s.start)) ? tick_of_slot[int'(s.start)] : -1;
    case (4'(status))
      `FSL_STATUS_DONE: begin
        if (source != 2) fail("DONE from another source");
        if (s.outcome != EXPECT_DONE && s.outcome != EXPECT_ANY)
          fail($sformatf("job %0d DONE, expected outcome %0d", tag, s.outcome));
        if (offset != s.issue_cycle + 1 - tick || offset > s.latest || offset < 1)
          fail($sformatf("job %0d START_OFFSET %0d, issued %0d after tick %0d, latest %0d", tag,
                         offset, s.issue_cycle, tick, s.latest));
        if (observed != last_beat_cycle - tick)
          fail($sformatf("job %0d OBSERVED %0d, last beat %0d cycles after the tick", tag,
                         observed, last_beat_cycle - tick));
        if (last_beat_cycle + 1 != int'(cycle) || last_beat_tag != tag)
          fail($sformatf("job %0d DONE at cycle %0d, not on the cycle after its last beat", tag,
                         cycle));
      end
      `FSL_STATUS_LATE: begin
        if (source != 0) fail("LATE from another source");
        if (s.outcome != EXPECT_LATE && s.outcome != EXPECT_ANY)
          fail($sformatf("job %0d LATE, expected outcome %0d", tag, s.outcome));
        if (s.issued) fail($sformatf("job %0d LATE after its payload read", tag));
        if (observed != 0 || offset != 0) fail($sformatf("job %0d LATE with times", tag));
        // at the head behind the latest strobe, or after tick + LATEST_START
        if (s.behind ? cycle != s.pop_cycle + 1
            : cycle != ((tick + s.latest + 1 > s.pop_cycle + 2) ? tick + s.latest + 1 : s.pop_cycle + 2))
          fail($sformatf("job %0d LATE at cycle %0d, tick %0d, latest %0d, at the head from %0d",
                         tag, cycle, tick, s.latest, s.pop_cycle + 1));
        late_seen++;
      end
      `FSL_STATUS_BAD_DESCRIPTOR: begin
        if (s.outcome != EXPECT_BAD) fail($sformatf("job %0d refused BAD_DESCRIPTOR", tag));
        if (s.issued) fail($sformatf("job %0d BAD_DESCRIPTOR after a read", tag));
      end
      `FSL_STATUS_BUS_ERROR: begin
        if (s.outcome != EXPECT_BUS_ERROR) fail($sformatf("job %0d BUS_ERROR", tag));
        if (observed != 0 || offset != s.issue_cycle + 1 - tick)
          fail($sformatf("job %0d BUS_ERROR times %0d %0d", tag, observed, offset));
      end
      default: fail($sformatf("job %0d status %0d", tag, status));
    endcase
  endfunction

  // jobs that will stream, in ring order
  function automatic void expect_stream(input int tag);
    stream_order.push_back(tag);
  endfunction

  task automatic wait_records(input int count, input int limit);
    int start = cycle;
    while (recorded < count && cycle - start < limit) @(posedge clk);
    if (recorded < count) fail($sformatf("%0d of %0d records after %0d cycles", recorded, count, limit));
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    pending.delete();
    sent.delete();
    stream_order.delete();
    stream_job = -1;
    stream_beat = 0;
    subs.delete();
    tick_of_slot.delete();
    recorded = 0;
    @(negedge clk);
    rst <= 1'b0;
  endtask

  function automatic bit same_run(input int later, input int earlier);
    job_t a = pool[subs[later].pool_index];
    job_t b = pool[subs[earlier].pool_index];
    return a.mode == b.mode && a.a == b.a && a.e == b.e;
  endfunction

  // the encoder's own pace over two jobs, exact when only payloads use the read channel as
  // here: max(2W, W + 5, 2B) with W = ceil(N/64) and B = ceil(E/64), or for UCI B = T + S + 2,
  // S the column segments of 16 cells; the top level adds the read data channel's 2R
  function automatic int pair_interval(input int index);
    int words = ((1 << pool[index].n_log) + 63) / 64;
    int beats = pool[index].beats.size();
    int side = 0;
    int start = 0;
    int end_row = 0;
    int end_column = 0;
    int segments = 0;
    int rows;
    int length;
    int result;
    if (pool[index].mode == 2) begin
      while (side * (side + 1) / 2 < pool[index].e) side++;
      for (int r = 0; r < side; r++) begin
        if (start <= pool[index].e - 1) begin
          end_row = r;
          end_column = pool[index].e - 1 - start;
        end
        start += side - r;
      end
      for (int c = 0; c < side; c++) begin
        rows = end_row + ((c <= end_column) ? 1 : 0);
        length = (rows < side - c) ? rows : side - c;
        segments += (length + 15) / 16;
      end
      beats = side + segments + 2;
    end
    result = 2 * words;
    if (words + 5 > result) result = words + 5;
    if (2 * beats > result) result = 2 * beats;
    return result;
  endfunction

  initial begin
    string path;
    static int seed = 1;
    int tag;
    int count;
    int first;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "tb_enc: +cases= is required");
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    load(path);
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    // every job streamed under back-pressure, busy read channel and slow memory
    strobe(1);
    ready_percent = 60;
    busy_percent = 30;
    latency_min = 2;
    latency_max = 24;
    for (int i = 0; i < pool.size(); i++) expect_stream(submit(i, EXPECT_DONE, 1, 1 << 29));
    wait_records(pool.size(), 2000000);
    $display("tb_enc: %0d jobs streamed and recorded", recorded);

    // a job waiting for its tick starts two cycles after it
    reset_block();
    ready_percent = 100;
    busy_percent = 0;
    latency_min = 2;
    latency_max = 6;
    strobe(4);
    tag = submit(0, EXPECT_DONE, 6, 100);
    expect_stream(tag);
    repeat (40) @(posedge clk);
    strobe(5);
    repeat (30) @(posedge clk);
    strobe(6);
    wait_records(1, 20000);
    if (subs[tag].issue_cycle + 1 - tick_of_slot[6] != 2)
      fail($sformatf("idle start offset %0d, expected 2", subs[tag].issue_cycle + 1 - tick_of_slot[6]));

    // checks, a start already behind the latest strobe, a read error
    count = recorded;
    tag = submit(1, EXPECT_BAD, 6, 1000);
    subs[tag].opcode = 8'h01;
    tag = submit(2, EXPECT_BAD, 6, 1000);
    subs[tag].mode = 3;
    tag = submit(3, EXPECT_BAD, 6, 1000);
    subs[tag].low_bits = 5'd8;
    tag = submit(4, EXPECT_LATE, 5, 1000);
    subs[tag].behind = 1;
    tag = submit(5, EXPECT_BUS_ERROR, 6, 1000);
    subs[tag].error = 1'b1;
    expect_stream(submit(6, EXPECT_DONE, 6, 1000));
    for (int i = 0; i < pool.size(); i++) begin
      if (pool[i].mode == 2 && pool[i].a <= 19) begin
        // E one short of K + 3: illegal however the payload reads
        tag = submit(i, EXPECT_BAD, 6, 1000);
        pool.push_back(pool[i]);
        pool[pool.size()-1].e = pool[i].a + 6 + 2;
        subs[tag].pool_index = pool.size() - 1;
        break;
      end
    end
    wait_records(count + 7, 50000);

    // a held stream makes later jobs miss their latest start
    reset_block();
    ready_percent = 0;
    first = next_tag;
    for (int i = 0; i < 30; i++) begin
      tag = submit(i, EXPECT_ANY, 9, 300);
    end
    strobe(9);
    repeat (600) @(posedge clk);
    for (int t = first; t < next_tag; t++) begin
      if (subs[t].issued) expect_stream(t);
    end
    ready_percent = 100;
    wait_records(30, 200000);
    if (late_seen == 0) fail("no job missed its latest start with the stream held");
    for (int t = first; t < next_tag; t++) begin
      if (subs[t].issued && subs[t].status != int'(`FSL_STATUS_DONE)) fail($sformatf("job %0d started but not DONE", t));
    end
    $display("tb_enc: %0d late refusals with the stream held", late_seen);

    // reset in mid-stream, then a descriptor on the first cycle after reset
    reset_block();
    strobe(2);
    ready_percent = 50;
    for (int i = 0; i < 6; i++) expect_stream(submit(10 + i, EXPECT_DONE, 2, 1 << 29));
    while (!(tvalid && tready)) @(posedge clk);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    pending.delete();
    sent.delete();
    stream_order.delete();
    stream_job = -1;
    stream_beat = 0;
    subs.delete();
    recorded = 0;
    tag = submit(7, EXPECT_DONE, 3, 1 << 29);
    expect_stream(tag);
    driver_hold = 1;
    @(negedge clk);
    rst <= 1'b0;
    desc_valid <= 1'b1;
    sent.push_back(pending[0]);
    desc_data <= descriptor(pending.pop_front());
    @(posedge clk);
    #0.5;
    if (!dut.entry_valid_reg) fail("descriptor on the first cycle after reset was not taken");
    driver_hold = 0;
    strobe(3);
    wait_records(1, 20000);

    // back-to-back runs of one configuration: jobs k and k + 2 start streaming 2I apart
    reset_block();
    ready_percent = 100;
    busy_percent = 0;
    latency_min = 2;
    latency_max = 2;
    strobe(1);
    first = next_tag;
    count = 0;
    for (int i = 1; i < pool.size(); i++) begin
      if (pool[i].mode == pool[i-1].mode && pool[i].a == pool[i-1].a && pool[i].e == pool[i-1].e)
        expect_stream(submit(i, EXPECT_DONE, 1, 1 << 29));
    end
    wait_records(next_tag - first, 400000);
    for (int t = first + 3; t < next_tag; t++) begin
      if (same_run(t, t - 3)) begin
        int expected;
        expected = pair_interval(subs[t].pool_index);
        count++;
        if (first_beat[t] - first_beat[t-2] != expected)
          fail($sformatf("jobs %0d and %0d (mode %0d E %0d) start %0d cycles apart, expected %0d",
                         t - 2, t, pool[subs[t].pool_index].mode, pool[subs[t].pool_index].e,
                         first_beat[t] - first_beat[t-2], expected));
      end
    end
    if (count == 0) fail("no back-to-back run to measure");
    $display("tb_enc: %0d back-to-back pair intervals checked", count);

    if (errors == 0) $display("PASS tb_enc");
    else $display("FAIL tb_enc: %0d errors", errors);
    $finish;
  end

endmodule
