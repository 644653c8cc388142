`include "fsl_defs.vh"

module tb_construct;

  parameter int DEC_N_MAX = 1024;
  parameter int SCH_DEPTH = 384;

  localparam int SCH_AW = $clog2(SCH_DEPTH);
  localparam int LM_AW = $clog2(DEC_N_MAX / 8);
  localparam int LM_WORDS = DEC_N_MAX / 8;
  localparam int TIMEOUT = 20000;
  localparam int LM_DATA_W = 8 * `FSL_LMAP_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                    start;
  logic [ `FSL_MODE_W-1:0] mode;
  logic [    `FSL_A_W-1:0] a;
  logic [    `FSL_E_W-1:0] e;
  logic                    busy;
  logic                    done;
  logic [`FSL_N_LOG_W-1:0] n_log;
  logic [    `FSL_K_W-1:0] k;
  logic [             4:0] crc_len;
  logic [            15:0] t_core;
  logic [            15:0] t_out;
  logic [            15:0] t_cons;
  logic                    legal;
  logic                    sch_wr_en;
  logic [      SCH_AW-1:0] sch_wr_addr;
  logic [`FSL_INSTR_W-1:0] sch_wr_data;
  logic                    lm_wr_en;
  logic [       LM_AW-1:0] lm_wr_addr;
  logic [   LM_DATA_W-1:0] lm_wr_data;

  fsl_construct #(
      .DEC_N_MAX(DEC_N_MAX),
      .SCH_DEPTH(SCH_DEPTH)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .start      (start),
      .mode       (mode),
      .a          (a),
      .e          (e),
      .busy       (busy),
      .done       (done),
      .n_log      (n_log),
      .k          (k),
      .crc_len    (crc_len),
      .t_core     (t_core),
      .t_out      (t_out),
      .t_cons     (t_cons),
      .legal      (legal),
      .sch_wr_en  (sch_wr_en),
      .sch_wr_addr(sch_wr_addr),
      .sch_wr_data(sch_wr_data),
      .lm_wr_en   (lm_wr_en),
      .lm_wr_addr (lm_wr_addr),
      .lm_wr_data (lm_wr_data)
  );

  // write capture
  longint unsigned cycle = 0;
  int sch_count;
  int lm_count;
  int order_errors;
  logic [`FSL_INSTR_W-1:0] sch_seen[SCH_DEPTH];
  logic [LM_DATA_W-1:0] lm_seen[LM_WORDS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && sch_wr_en) begin
      if (int'(sch_wr_addr) != sch_count || !busy) order_errors++;
      if (sch_count < SCH_DEPTH) sch_seen[sch_count] = sch_wr_data;
      sch_count++;
    end
    if (!rst && lm_wr_en) begin
      if (int'(lm_wr_addr) != lm_count || !busy) order_errors++;
      if (lm_count < LM_WORDS) lm_seen[lm_count] = lm_wr_data;
      lm_count++;
    end
  end

  int failures = 0;
  int checked = 0;

  // +stop_after=N ends the run at the N-th failure
  int stop_after = 0;

  task automatic fail(input string text);
    failures++;
    if (failures <= 40) $display("FAIL %s", text);
    if (stop_after > 0 && failures >= stop_after) begin
      $display("FAIL tb_construct stopped after %0d failures", failures);
      $fatal(1);
    end
  endtask

  // one job from start to done, optionally with a start pulse while busy
  // immediate starts in the current cycle, which follows a reset in the reset runs
  task automatic run_job(input int job_mode, input int job_a, input int job_e, input bit poke,
                         input bit immediate, output longint unsigned elapsed,
                         output bit timed_out);
    longint unsigned started;
    int waited;
    sch_count = 0;
    lm_count = 0;
    order_errors = 0;
    if (!immediate) @(negedge clk);
    start = 1'b1;
    mode = job_mode[1:0];
    a = job_a[7:0];
    e = job_e[13:0];
    started = cycle;
    @(negedge clk);
    start = 1'b0;
    mode = 2'($urandom);
    a = 8'($urandom);
    e = 14'($urandom);
    waited = 0;
    timed_out = 1'b0;
    while (!done) begin
      if (poke && waited == 20) start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      waited++;
      if (waited > TIMEOUT) begin
        timed_out = 1'b1;
        break;
      end
    end
    elapsed = cycle - started;
  endtask

  int fd;
  int total;
  int job_mode;
  int job_a;
  int job_e;
  int exp_legal;
  int exp_n_log;
  int exp_k;
  int exp_crc_len;
  int exp_t_core;
  int exp_t_out;
  int exp_t_cons;
  int exp_lm_words;
  int exp_sch_words;
  int max_sch_words;
  int reset_runs;
  logic [LM_DATA_W-1:0] exp_lm[LM_WORDS];
  logic [`FSL_INSTR_W-1:0] exp_sch[SCH_DEPTH];
  string path;
  string tag;

  initial begin
    longint unsigned elapsed;
    bit timed_out;
    bit poke;
    bit immediate;
    int gap;
    int code;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stop_after=%d", stop_after)) stop_after = 0;
    void'($urandom(seed));
    start = 1'b0;
    mode = '0;
    a = '0;
    e = '0;
    max_sch_words = 0;
    reset_runs = 0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL no +cases= file given");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $fatal(1);
    end
    code = $fscanf(fd, "%d", total);
    if (code != 1 || total <= 0) begin
      $display("FAIL bad case count in %s", path);
      $fatal(1);
    end

    repeat (5) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (busy || done) fail("busy or done right after reset");

    for (int index = 0; index < total; index++) begin
      code = $fscanf(
          fd,
          " case %d %d %d %d %d %d %d %d %d %d %d %d",
          job_mode,
          job_a,
          job_e,
          exp_legal,
          exp_n_log,
          exp_k,
          exp_crc_len,
          exp_t_core,
          exp_t_out,
          exp_t_cons,
          exp_lm_words,
          exp_sch_words
      );
      if (code != 12 || exp_lm_words > LM_WORDS || exp_sch_words > SCH_DEPTH) begin
        $display("FAIL unparsed or oversized case %0d in %s", index, path);
        $fatal(1);
      end
      for (int w = 0; w < exp_lm_words; w++) begin
        if ($fscanf(fd, " %h", exp_lm[w]) != 1) begin
          $display("FAIL unparsed leaf-map word in case %0d", index);
          $fatal(1);
        end
      end
      for (int w = 0; w < exp_sch_words; w++) begin
        if ($fscanf(fd, " %h", exp_sch[w]) != 1) begin
          $display("FAIL unparsed schedule word in case %0d", index);
          $fatal(1);
        end
      end
      if (exp_sch_words > max_sch_words) max_sch_words = exp_sch_words;
      tag = $sformatf("case %0d (mode %0d A %0d E %0d)", index, job_mode, job_a, job_e);

      // every 37th job is cut by a reset first
      if (index % 37 == 5) begin
        int cut;
        cut = 1 + int'($urandom % 300);
        @(negedge clk);
        start = 1'b1;
        mode = job_mode[1:0];
        a = job_a[7:0];
        e = job_e[13:0];
        @(negedge clk);
        start = 1'b0;
        repeat (cut) @(negedge clk);
        rst = 1'b1;
        repeat (2) @(negedge clk);
        rst = 1'b0;
        if (busy || done || sch_wr_en || lm_wr_en) fail({tag, " still active after reset"});
        reset_runs++;
        immediate = 1'b1;
      end else begin
        immediate = 1'b0;
        gap = int'($urandom % 4);
        repeat (gap) @(negedge clk);
      end
      poke = (index % 11 == 3);
      run_job(job_mode, job_a, job_e, poke, immediate, elapsed, timed_out);
      checked++;
      if (timed_out) begin
        fail({tag, " timed out"});
        continue;
      end
      if (int'(elapsed) != exp_t_cons)
        fail($sformatf("%s ran %0d cycles, expected t_cons %0d", tag, elapsed, exp_t_cons));
      if (int'(t_cons) != exp_t_cons)
        fail($sformatf("%s t_cons %0d, expected %0d", tag, t_cons, exp_t_cons));
      if (int'(legal) != exp_legal) begin
        fail($sformatf("%s legal %0d, expected %0d", tag, legal, exp_legal));
        continue;
      end
      if (order_errors != 0)
        fail($sformatf("%s %0d writes out of order or outside busy", tag, order_errors));
      if (exp_legal == 0) begin
        if (sch_count != 0 || lm_count != 0) fail({tag, " refused job wrote the stores"});
        continue;
      end
      if (int'(n_log) != exp_n_log)
        fail($sformatf("%s n_log %0d, expected %0d", tag, n_log, exp_n_log));
      if (int'(k) != exp_k) fail($sformatf("%s k %0d, expected %0d", tag, k, exp_k));
      if (int'(crc_len) != exp_crc_len)
        fail($sformatf("%s crc_len %0d, expected %0d", tag, crc_len, exp_crc_len));
      if (int'(t_core) != exp_t_core)
        fail($sformatf("%s t_core %0d, expected %0d", tag, t_core, exp_t_core));
      if (int'(t_out) != exp_t_out)
        fail($sformatf("%s t_out %0d, expected %0d", tag, t_out, exp_t_out));
      if (lm_count != exp_lm_words)
        fail($sformatf("%s %0d leaf-map words, expected %0d", tag, lm_count, exp_lm_words));
      if (sch_count != exp_sch_words)
        fail($sformatf("%s %0d schedule words, expected %0d", tag, sch_count, exp_sch_words));
      for (int w = 0; w < exp_lm_words && w < lm_count; w++) begin
        if (lm_seen[w] !== exp_lm[w]) begin
          fail($sformatf("%s leaf-map word %0d %h, expected %h", tag, w, lm_seen[w], exp_lm[w]));
          break;
        end
      end
      for (int w = 0; w < exp_sch_words && w < sch_count; w++) begin
        if (sch_seen[w] !== exp_sch[w]) begin
          fail($sformatf("%s schedule word %0d %h, expected %h", tag, w, sch_seen[w], exp_sch[w]));
          break;
        end
      end
    end
    $fclose(fd);

    $display("tb_construct: %0d jobs, %0d cut by reset, longest schedule %0d of %0d words",
             checked, reset_runs, max_sch_words, SCH_DEPTH);
    if (failures == 0 && checked == total && reset_runs > 0) begin
      $display("PASS tb_construct DEC_N_MAX=%0d", DEC_N_MAX);
      $finish;
    end else begin
      $display("FAIL tb_construct DEC_N_MAX=%0d: %0d failures", DEC_N_MAX, failures);
      $fatal(1);
    end
  end

endmodule
