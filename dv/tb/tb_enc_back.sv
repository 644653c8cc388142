`timescale 1ns / 1ps
`include "fsl_defs.vh"

module tb_enc_back;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // dut
  logic cw_valid = 1'b0;
  logic cw_ready;
  logic [63:0] cw_data = '0;
  logic cw_last = 1'b0;
  logic [3:0] cw_n_log = 4'd5;
  logic [1:0] cw_kind = 2'd0;
  logic side_pop;
  logic [13:0] side_e;
  logic side_uci;
  logic [15:0] side_tag;
  logic [63:0] tdata;
  logic [15:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready = 1'b0;
  logic last_beat;

  fsl_enc_back dut (
      .clk(clk),
      .rst(rst),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cw_n_log(cw_n_log),
      .cw_kind(cw_kind),
      .side_pop(side_pop),
      .side_e(side_e),
      .side_uci(side_uci),
      .side_tag(side_tag),
      .m_axis_enc_tdata(tdata),
      .m_axis_enc_tuser(tuser),
      .m_axis_enc_tlast(tlast),
      .m_axis_enc_tvalid(tvalid),
      .m_axis_enc_tready(tready),
      .last_beat(last_beat)
  );

  // jobs from the model
  typedef struct {
    int mode;
    int a;
    int e;
    int tag;
    int n_log;
    int kind;
    logic [63:0] x[$];
    logic [63:0] beats[$];
  } job_t;

  job_t jobs[$];
  int errors = 0;
  int seed = 1;
  int cycle = 0;

  task automatic load(input string path);
    int file;
    int count;
    int rnti;
    int words;
    int beats;
    logic [255:0] payload;
    logic [63:0] value;
    job_t item;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_enc_back: cannot open %s", path);
    while (!$feof(file)) begin
      count = $fscanf(file, "job %d %d %d %d %d %d %d %d %d\n", item.mode, item.a, item.e, rnti,
                      item.tag, item.n_log, item.kind, words, beats);
      if (count != 9) break;
      if ($fscanf(file, "%h\n", payload) != 1) $fatal(1, "tb_enc_back: bad payload line");
      item.x = {};
      item.beats = {};
      for (int w = 0; w < words; w++) begin
        if ($fscanf(file, "%h\n", value) != 1) $fatal(1, "tb_enc_back: bad word line");
        item.x.push_back(value);
      end
      for (int b = 0; b < beats; b++) begin
        if ($fscanf(file, "%h\n", value) != 1) $fatal(1, "tb_enc_back: bad beat line");
        item.beats.push_back(value);
      end
      jobs.push_back(item);
    end
    $fclose(file);
    if (jobs.size() == 0) $fatal(1, "tb_enc_back: no job in %s", path);
  endtask

  // side information queue, as fsl_enc keeps it
  int side_queue[$];

  // the head is refreshed between clock edges, after the driver has pushed
  task automatic show_side_head();
    side_e <= (side_queue.size() != 0) ? 14'(jobs[side_queue[0]].e) : '0;
    side_uci <= (side_queue.size() != 0) ? (jobs[side_queue[0]].mode == 2) : 1'b0;
    side_tag <= (side_queue.size() != 0) ? 16'(jobs[side_queue[0]].tag) : '0;
  endtask

  // driver and sink settings
  int feed_percent = 100;
  int ready_percent = 100;
  bit ready_in_reset = 1'b0;
  int send_job = 0;
  int send_word = 0;
  int send_last = 0;
  int expect_job = 0;
  int expect_beat = 0;
  int first_beat_cycle[int];

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // the last-beat pulse follows the handshake of each last beat by one cycle
  logic last_taken = 1'b0;

  always @(posedge clk) begin
    last_taken <= !rst && tvalid && tready && tlast;
    if (rst && (tvalid || last_beat)) begin
      $display("FAIL tb_enc_back: tvalid %b or last-beat pulse %b in reset at cycle %0d", tvalid,
               last_beat, cycle);
      errors++;
    end
    if (!rst && last_beat !== last_taken) begin
      $display("FAIL tb_enc_back: last-beat pulse at cycle %0d, a last beat taken before: %b",
               cycle, last_taken);
      errors++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      side_queue.delete();
    end else begin
      if (side_pop) begin
        if (side_queue.size() == 0) begin
          $display("FAIL tb_enc_back: side pop with no job");
          errors++;
        end else begin
          void'(side_queue.pop_front());
        end
      end
      if (tvalid && tready) begin
        if (expect_job >= send_last) begin
          $display("FAIL tb_enc_back: beat with no job outstanding at cycle %0d", cycle);
          errors++;
        end else begin
          if (expect_beat == 0) first_beat_cycle[expect_job] = cycle;
          if (tdata !== jobs[expect_job].beats[expect_beat]
              || tuser !== 16'(jobs[expect_job].tag)
              || tlast !== (expect_beat == jobs[expect_job].beats.size() - 1)) begin
            if (errors < 10)
              $display(
                  "FAIL tb_enc_back: job %0d (mode %0d E %0d N 2^%0d) beat %0d: %h %h %b, expected %h %h %b",
                  expect_job, jobs[expect_job].mode, jobs[expect_job].e, jobs[expect_job].n_log,
                  expect_beat, tdata, tuser, tlast, jobs[expect_job].beats[expect_beat],
                  16'(jobs[expect_job].tag), expect_beat == jobs[expect_job].beats.size() - 1);
            errors++;
          end
          if (expect_beat == jobs[expect_job].beats.size() - 1) begin
            expect_job++;
            expect_beat = 0;
          end else begin
            expect_beat++;
          end
        end
      end
    end
  end

  // words change only after a handshake
  logic fired = 1'b0;
  int side_pushed = 0;

  always @(negedge clk) begin
    tready <= (ready_in_reset || !rst) && chance(ready_percent);
    if (rst) begin
      cw_valid <= 1'b0;
    end else if (!cw_valid || fired) begin
      if (send_job < jobs.size() && chance(feed_percent)) begin
        cw_valid <= 1'b1;
        cw_data <= jobs[send_job].x[send_word];
        cw_last <= (send_word == jobs[send_job].x.size() - 1);
        cw_n_log <= 4'(jobs[send_job].n_log);
        cw_kind <= 2'(jobs[send_job].kind);
        if (send_word == 0 && side_pushed <= send_job) begin
          side_queue.push_back(send_job);
          side_pushed = send_job + 1;
        end
      end else begin
        cw_valid <= 1'b0;
      end
    end
    show_side_head();
  end

  always @(posedge clk) begin
    fired <= !rst && cw_valid && cw_ready;
    if (!rst && cw_valid && cw_ready) begin
      if (cw_last) begin
        send_job <= send_job + 1;
        send_last <= send_job + 1;
        send_word <= 0;
      end else begin
        send_word <= send_word + 1;
      end
    end
  end

  // expected interval between first beats of one configuration, back to back
  function automatic int interval(input int index);
    int words = jobs[index].x.size();
    int beats = jobs[index].beats.size();
    int side = 0;
    int rows;
    int columns;
    int segments = 0;
    int length;
    int start = 0;
    int end_row = 0;
    int end_column = 0;
    if (jobs[index].mode != 2) return (words > beats) ? words : beats;
    // coded-bit interleaver: T rows, then ceil(length / 16) segments per column
    while (side * (side + 1) / 2 < jobs[index].e) side++;
    for (int r = 0; r < side; r++) begin
      if (start <= jobs[index].e - 1) begin
        end_row = r;
        end_column = jobs[index].e - 1 - start;
      end
      start += side - r;
    end
    for (int c = 0; c < side; c++) begin
      rows = end_row + ((c <= end_column) ? 1 : 0);
      columns = side - c;
      length = (rows < columns) ? rows : columns;
      segments += (length + 15) / 16;
    end
    return (words > side + segments + 2) ? words : side + segments + 2;
  endfunction

  task automatic run_to(input int last_job, input int limit);
    int start = cycle;
    while (expect_job < last_job && cycle - start < limit) @(posedge clk);
    if (expect_job < last_job) begin
      $display("FAIL tb_enc_back: stalled at job %0d of %0d", expect_job, last_job);
      errors++;
    end
  endtask

  // feed and expect again from job, after a reset dropped the jobs in flight
  task automatic restart_from(input int job);
    send_job = job;
    side_pushed = job;
    send_word = 0;
    send_last = job;
    expect_job = job;
    expect_beat = 0;
  endtask

  initial begin
    string path;
    int reset_job;
    static int checked = 0;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "tb_enc_back: +cases= is required");
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    load(path);

    // random feed and back-pressure over every job
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    feed_percent = 70;
    ready_percent = 60;
    run_to(jobs.size(), 400000);
    $display("tb_enc_back: %0d jobs streamed with back-pressure", expect_job);

    // reset in mid-stream, a new job on the first cycle after reset
    reset_job = 0;
    while (jobs[reset_job].beats.size() < 8) reset_job++;
    @(negedge clk);
    rst <= 1'b1;
    @(posedge clk);
    restart_from(reset_job);
    @(negedge clk);
    rst <= 1'b0;
    ready_percent = 100;
    feed_percent = 100;
    while (!(tvalid && tready && expect_beat == 3)) @(posedge clk);
    @(negedge clk);
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    restart_from(reset_job + 1);
    @(negedge clk);
    rst <= 1'b0;
    ready_percent = 50;
    run_to(reset_job + 3, 20000);
    $display("tb_enc_back: reset in mid-stream at job %0d, then jobs %0d and %0d", reset_job,
             reset_job + 1, reset_job + 2);

    // reset with a last beat offered and tready high through the reset
    ready_in_reset = 1'b1;
    ready_percent = 100;
    @(negedge clk);
    while (!(tvalid && tlast) && expect_job + 3 < jobs.size()) @(negedge clk);
    if (expect_job + 3 >= jobs.size()) $fatal(1, "tb_enc_back: too few jobs for the reset cases");
    reset_job = expect_job;
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    restart_from(reset_job + 1);
    @(negedge clk);
    rst <= 1'b0;
    ready_in_reset = 1'b0;
    run_to(reset_job + 3, 20000);
    $display("tb_enc_back: reset with the last beat of job %0d offered, then jobs %0d and %0d",
             reset_job, reset_job + 1, reset_job + 2);

    // back-to-back runs of one configuration: the interval between first beats
    @(negedge clk);
    rst <= 1'b1;
    @(posedge clk);
    restart_from(0);
    first_beat_cycle.delete();
    @(negedge clk);
    rst <= 1'b0;
    feed_percent = 100;
    ready_percent = 100;
    run_to(jobs.size(), 400000);
    for (int k = 1; k < jobs.size(); k++) begin
      if (jobs[k].mode == jobs[k-1].mode && jobs[k].a == jobs[k-1].a && jobs[k].e == jobs[k-1].e) begin
        int measured;
        measured = first_beat_cycle[k] - first_beat_cycle[k-1];
        checked++;
        if (measured != interval(k)) begin
          $display("FAIL tb_enc_back: interval %0d cycles before job %0d (E %0d, N 2^%0d), expected %0d",
                   measured, k, jobs[k].e, jobs[k].n_log, interval(k));
          errors++;
        end
      end
    end
    if (checked == 0) begin
      $display("FAIL tb_enc_back: no back-to-back run to measure");
      errors++;
    end
    $display("tb_enc_back: %0d back-to-back intervals checked (%0d first beats seen)", checked,
             first_beat_cycle.size());

    if (errors == 0) $display("PASS tb_enc_back");
    else $display("FAIL tb_enc_back: %0d errors", errors);
    $finish;
  end

endmodule
