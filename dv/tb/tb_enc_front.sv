`include "fsl_defs.vh"

module tb_enc_front;

  localparam int TIMEOUT = 3000000;
  localparam int IDLE_CYCLES = 1000;
  localparam int HIT_STEADY = 10;
  localparam int MISS_STEADY = 4;
  localparam int MISS_CYCLE = 9;

  typedef struct {
    int mode;
    int a;
    int e;
    logic [15:0] rnti;
    logic [191:0] payload;
    int n_log;
    int kind;
    int words;
    int t_cons;
    logic [63:0] x[16];
  } job_t;

  typedef job_t job_list_t[$];

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic         rst = 1'b1;
  logic         job_valid = 1'b0;
  logic         job_ready;
  logic [  1:0] job_mode = '0;
  logic [  7:0] job_a = '0;
  logic [ 13:0] job_e = '0;
  logic [ 15:0] job_rnti = '0;
  logic [191:0] job_payload = '0;
  logic         cw_valid;
  logic         cw_ready = 1'b0;
  logic [ 63:0] cw_data;
  logic         cw_last;
  logic [  3:0] cw_n_log;
  logic [  1:0] cw_kind;

  fsl_enc_front dut (
      .clk        (clk),
      .rst        (rst),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_mode   (job_mode),
      .job_a      (job_a),
      .job_e      (job_e),
      .job_rnti   (job_rnti),
      .job_payload(job_payload),
      .cw_valid   (cw_valid),
      .cw_ready   (cw_ready),
      .cw_data    (cw_data),
      .cw_last    (cw_last),
      .cw_n_log   (cw_n_log),
      .cw_kind    (cw_kind)
  );

  // cases from the reference model
  job_list_t sections[string][$];

  task automatic read_cases(input string path);
    int fd;
    int jobs;
    int count;
    string name;
    job_t job;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_enc_front cannot open %s", path);
    while ($fscanf(
        fd, " section %s %d", name, jobs
    ) == 2) begin
      job_list_t list;
      for (int n = 0; n < jobs; n++) begin
        count = $fscanf(
            fd,
            " job %d %d %d %h %h %d %d %d %d",
            job.mode,
            job.a,
            job.e,
            job.rnti,
            job.payload,
            job.n_log,
            job.kind,
            job.words,
            job.t_cons
        );
        if (count != 9)
          $fatal(1, "tb_enc_front %s: job %0d of section %s unreadable", path, n, name);
        for (int w = 0; w < job.words; w++) begin
          if ($fscanf(fd, " %h", job.x[w]) != 1) $fatal(1, "tb_enc_front %s: short job", path);
        end
        list.push_back(job);
      end
      sections[name].push_back(list);
    end
    if (!$feof(fd)) $fatal(1, "tb_enc_front %s: unparsed line after the last section", path);
    $fclose(fd);
  endtask

  // driver and scoreboard
  longint cycle = 0;
  job_t pending[$];
  job_t expected[$];
  job_t current;
  int gap_pct = 0;
  int ready_pct = 100;
  int word_index = 0;
  int jobs_checked = 0;
  int words_checked = 0;
  int errors = 0;
  longint accept_cycle[$];
  longint first_word_cycle[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cw_ready <= ($urandom % 100) < ready_pct;

    if (!rst && job_valid && job_ready) begin
      expected.push_back(current);
      accept_cycle.push_back(cycle);
    end

    if (!rst && (!job_valid || job_ready)) begin
      if (pending.size() != 0 && ($urandom % 100) >= gap_pct) begin
        current = pending.pop_front();
        job_valid <= 1'b1;
        job_mode <= current.mode[1:0];
        job_a <= current.a[7:0];
        job_e <= current.e[13:0];
        job_rnti <= current.rnti;
        job_payload <= current.payload;
      end else begin
        job_valid <= 1'b0;
      end
    end

    if (!rst && cw_valid && cw_ready) begin
      if (expected.size() == 0) begin
        $error("tb_enc_front word %h with no job", cw_data);
        errors++;
      end else begin
        if (word_index == 0) first_word_cycle.push_back(cycle);
        if (cw_data !== expected[0].x[word_index] || cw_n_log != expected[0].n_log[3:0]
            || cw_kind != expected[0].kind[1:0] || cw_last != (word_index == expected[0].words - 1)) begin
          $error(
              "tb_enc_front job mode %0d A %0d E %0d word %0d: got %h n_log %0d kind %0d last %0d, expected %h n_log %0d kind %0d",
              expected[0].mode, expected[0].a, expected[0].e, word_index, cw_data, cw_n_log,
              cw_kind, cw_last, expected[0].x[word_index], expected[0].n_log, expected[0].kind);
          errors++;
        end
        words_checked++;
        if (word_index == expected[0].words - 1) begin
          void'(expected.pop_front());
          jobs_checked++;
          word_index = 0;
        end else begin
          word_index++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > longint'(TIMEOUT))
      $fatal(
          1, "tb_enc_front timeout: %0d jobs pending, %0d expected", pending.size(), expected.size()
      );
  end

  task automatic clear_marks();
    accept_cycle.delete();
    first_word_cycle.delete();
  endtask

  task automatic drain();
    while (pending.size() != 0 || job_valid || expected.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic run(input job_list_t jobs, input int gap, input int ready);
    gap_pct   = gap;
    ready_pct = ready;
    foreach (jobs[n]) pending.push_back(jobs[n]);
    drain();
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("tb_enc_front %s", what);
      errors++;
    end
  endtask

  // reset in mid-traffic, then a job accepted on the first cycle after it
  task automatic reset_after(input int cycles, input job_t next);
    repeat (cycles) @(posedge clk);
    rst <= 1'b1;
    job_valid <= 1'b0;
    repeat (3) @(posedge clk);
    pending.delete();
    expected.delete();
    word_index = 0;
    clear_marks();
    current = next;
    rst <= 1'b0;
    job_valid <= 1'b1;
    job_mode <= next.mode[1:0];
    job_a <= next.a[7:0];
    job_e <= next.e[13:0];
    job_rnti <= next.rnti;
    job_payload <= next.payload;
    @(posedge clk);
    @(negedge clk);
    check(accept_cycle.size() == 1, "job not accepted on the first cycle after reset");
    drain();
  endtask

  initial begin
    string path;
    job_list_t list;
    job_list_t reset_jobs;
    longint m;
    longint n;
    longint interval;

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "tb_enc_front needs +cases=<file>");
    read_cases(path);
    if (!sections.exists(
            "random"
        ) || !sections.exists(
            "reset"
        ) || !sections.exists(
            "miss"
        ) || !sections.exists(
            "hit"
        )) begin
      $fatal(1, "tb_enc_front %s lacks a section", path);
    end

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // random configurations: gaps and back-pressure, then back to back
    list = sections["random"][0];
    run(list, 30, 60);
    run(list, 0, 100);
    run(list, 0, 25);
    $display("tb_enc_front random: %0d jobs, %0d words checked", jobs_checked, words_checked);

    // reset while words leave, then while a construction runs
    reset_jobs = sections["reset"][0];
    gap_pct = 0;
    ready_pct = 50;
    for (int j = 0; j < 3; j++) pending.push_back(reset_jobs[j]);
    while (first_word_cycle.size() < 2 || word_index == 0) @(posedge clk);
    reset_after(1, reset_jobs[3]);
    repeat (IDLE_CYCLES) @(posedge clk);
    pending.push_back(reset_jobs[0]);
    repeat (60) @(posedge clk);
    reset_after(0, reset_jobs[1]);
    $display("tb_enc_front reset: passed through two resets");

    // every job a miss: nine configurations in turn over eight slots
    repeat (IDLE_CYCLES) @(posedge clk);
    clear_marks();
    list = sections["miss"][0];
    run(list, 0, 100);
    m = (list[0].n_log <= 6) ? 1 : 1 << (list[0].n_log - 6);
    check(first_word_cycle[0] - accept_cycle[0] == m + (1 << list[0].n_log) / 8 + 156, $sformatf(
          "miss latency %0d, expected M + N/8 + 156 = %0d",
          first_word_cycle[0] - accept_cycle[0],
          m + (1 << list[0].n_log) / 8 + 156
          ));
    interval = 0;
    for (int j = 0; j < MISS_CYCLE; j++) interval += longint'(list[j].t_cons);
    for (int j = MISS_STEADY; j + MISS_CYCLE < list.size(); j++) begin
      check(accept_cycle[j+MISS_CYCLE] - accept_cycle[j] == interval, $sformatf(
            "miss run accepts %0d to %0d are %0d apart, the sum of T_cons is %0d",
            j,
            j + MISS_CYCLE,
            accept_cycle[j+MISS_CYCLE] - accept_cycle[j],
            interval
            ));
    end
    $display("tb_enc_front miss run: nine accepts every %0d cycles, the sum of their T_cons",
             accept_cycle[MISS_STEADY+MISS_CYCLE] - accept_cycle[MISS_STEADY]);

    // back-to-back runs of one configuration
    for (int r = 0; r < sections["hit"].size(); r++) begin
      list = sections["hit"][r];
      n = 1 << list[0].n_log;
      m = (list[0].n_log <= 6) ? 1 : n / 64;
      repeat (IDLE_CYCLES) @(posedge clk);
      clear_marks();
      run(list[0:0], 0, 100);
      check(first_word_cycle[0] - accept_cycle[0] == m + n / 8 + 156, $sformatf(
            "N = %0d miss latency %0d, expected %0d",
            n,
            first_word_cycle[0] - accept_cycle[0],
            m + n / 8 + 156
            ));
      clear_marks();
      run(list[1:1], 0, 100);
      check(first_word_cycle[0] - accept_cycle[0] == m + 9, $sformatf(
            "N = %0d hit latency %0d, expected M + 9 = %0d",
            n,
            first_word_cycle[0] - accept_cycle[0],
            m + 9
            ));
      clear_marks();
      run(list[2:$], 0, 100);
      interval = (2 * m > m + 5) ? 2 * m : m + 5;
      for (int j = HIT_STEADY; j + 2 < accept_cycle.size(); j++) begin
        check(accept_cycle[j+2] - accept_cycle[j] == interval, $sformatf(
              "N = %0d accepts %0d and %0d are %0d apart, expected %0d",
              n,
              j,
              j + 2,
              accept_cycle[j+2] - accept_cycle[j],
              interval
              ));
      end
      $display("tb_enc_front hit run N = %0d: accepts %0d, %0d apart (two jobs %0d cycles)", n,
               accept_cycle[HIT_STEADY+1] - accept_cycle[HIT_STEADY],
               accept_cycle[HIT_STEADY+2] - accept_cycle[HIT_STEADY+1], interval);
    end

    if (errors == 0)
      $display("tb_enc_front PASS: %0d jobs, %0d words", jobs_checked, words_checked);
    else $display("tb_enc_front FAIL: %0d errors", errors);
    $finish;
  end

endmodule
