`timescale 1ns / 1ps
`include "fsl_defs.vh"

module tb_ratercv;

  parameter ENGINES = 2;
  parameter DEC_N_MAX = 512;
  parameter DEC_UPLINK = 0;

  localparam ENGINE_W = 1;
  localparam CH_AW = $clog2(DEC_N_MAX / 16);
  localparam BEATS = DEC_N_MAX / 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // dut
  logic start = 1'b0;
  logic [ENGINE_W-1:0] start_engine = '0;
  logic start_buffer = 1'b0;
  logic [3:0] start_n_log = 4'd5;
  logic [7:0] start_k = '0;
  logic [13:0] start_e = '0;
  logic start_uci = 1'b0;
  logic start_descramble = 1'b0;
  logic [30:0] start_c_init = '0;
  logic start_pdcch = 1'b0;
  logic [13:0] start_llr_offset = '0;
  logic [7:0] start_first_cce = '0;
  logic [2:0] start_al_log2 = '0;
  logic [1:0] start_duration = 2'd1;
  logic start_interleaved = 1'b0;
  logic [7:0] start_coreset_cces = '0;
  logic [1:0] start_bundle = '0;
  logic [1:0] start_il_size = '0;
  logic [8:0] start_shift = '0;
  logic busy;
  logic llr_rd_en;
  logic llr_rd_buffer;
  logic [13:0] llr_rd_addr;
  logic [95:0] llr_rd_data;
  logic [ENGINES-1:0] ch_wr_en;
  logic [CH_AW-1:0] ch_wr_addr;
  logic [127:0] ch_wr_data;

  fsl_ratercv #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(DEC_N_MAX),
      .DEC_UPLINK(DEC_UPLINK),
      .ENGINE_W(ENGINE_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .start(start),
      .start_engine(start_engine),
      .start_buffer(start_buffer),
      .start_n_log(start_n_log),
      .start_k(start_k),
      .start_e(start_e),
      .start_uci(start_uci),
      .start_descramble(start_descramble),
      .start_c_init(start_c_init),
      .start_pdcch(start_pdcch),
      .start_llr_offset(start_llr_offset),
      .start_first_cce(start_first_cce),
      .start_al_log2(start_al_log2),
      .start_duration(start_duration),
      .start_interleaved(start_interleaved),
      .start_coreset_cces(start_coreset_cces),
      .start_bundle(start_bundle),
      .start_il_size(start_il_size),
      .start_shift(start_shift),
      .busy(busy),
      .llr_rd_en(llr_rd_en),
      .llr_rd_buffer(llr_rd_buffer),
      .llr_rd_addr(llr_rd_addr),
      .llr_rd_data(llr_rd_data),
      .ch_wr_en(ch_wr_en),
      .ch_wr_addr(ch_wr_addr),
      .ch_wr_data(ch_wr_data)
  );

  // occasion buffers, the same formula as the vector generator
  int unsigned case_seed;

  function automatic logic [5:0] occasion_llr(int unsigned seed, int unsigned buffer,
                                              int unsigned offset);
    int unsigned mixed;
    mixed = offset * 32'd2654435761 + (seed * 8 + buffer) * 32'd97531;
    return 6'((mixed >> 13) & 63);
  endfunction

  logic [95:0] read_stage;
  logic read_stage_valid;
  always @(posedge clk) begin
    for (int lane = 0; lane < 16; lane++) begin
      read_stage[6*lane+:6] <= occasion_llr(case_seed, 32'(llr_rd_buffer), (32'(llr_rd_addr) + lane) % 16384);
    end
    read_stage_valid <= llr_rd_en;
    llr_rd_data <= read_stage_valid ? read_stage : 'x;
  end

  // channel buffer capture
  logic [7:0] channel[ENGINES][DEC_N_MAX];
  int beat_writes[ENGINES][BEATS];
  int cycle = 0;
  int last_write = -1;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (ch_wr_en[engine]) begin
        beat_writes[engine][ch_wr_addr] <= beat_writes[engine][ch_wr_addr] + 1;
        for (int lane = 0; lane < 16; lane++) begin
          channel[engine][16*ch_wr_addr+lane] <= ch_wr_data[8*lane+:8];
        end
        last_write <= cycle;
      end
    end
  end

  // one job from the case file
  int cases;
  int fd;
  string path;
  string word;
  int n_log, k, e, descramble, pdcch, offset, first_cce, al_log2, duration, engine, buffer;
  int seed, t_rr;
  int interleaved, coreset_cces, bundle, il_size, shift, uci;
  int uci_cases = 0;
  longint c_init;
  logic [7:0] expect_value[DEC_N_MAX];
  int start_cycle;
  int next_start;
  int gap;

  task automatic check_case(int index);
    int n;
    n = 1 << n_log;
    for (int unit = 0; unit < ENGINES; unit++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        int expected_writes;
        expected_writes = (unit == engine && beat < n / 16) ? 1 : 0;
        if (beat_writes[unit][beat] != expected_writes) begin
          if (errors < 20)
            $display(
                "FAIL case %0d engine %0d beat %0d written %0d times",
                index,
                unit,
                beat,
                beat_writes[unit][beat]
            );
          errors++;
        end
      end
    end
    for (int i = 0; i < n; i++) begin
      if (channel[engine][i] !== expect_value[i]) begin
        if (errors < 20)
          $display(
              "FAIL case %0d llr %0d got %02x expected %02x",
              index,
              i,
              channel[engine][i],
              expect_value[i]
          );
        errors++;
      end
    end
    if (last_write != start_cycle + t_rr - 1) begin
      $display("FAIL case %0d last write at %0d, expected start %0d + T_rr %0d - 1", index,
               last_write, start_cycle, t_rr);
      errors++;
    end
  endtask

  initial begin
    int seed_arg;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "FAIL tb_ratercv: no +cases");
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    void'($urandom(seed_arg));
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL tb_ratercv: cannot open %s", path);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    next_start = cycle + 2;
    cases = 0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word != "case") $fatal(1, "FAIL tb_ratercv: unparsed word %s", word);
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              n_log,
              k,
              e,
              descramble,
              c_init,
              pdcch,
              offset,
              first_cce,
              al_log2,
              duration,
              engine,
              buffer,
              seed,
              t_rr,
              interleaved,
              coreset_cces,
              bundle,
              il_size,
              shift,
              uci
          ) != 20)
        $fatal(1, "FAIL tb_ratercv: short case line");
      for (int i = 0; i < (1 << n_log); i++) begin
        if ($fscanf(fd, "%h", expect_value[i]) != 1) $fatal(1, "FAIL tb_ratercv: short case");
      end
      if (engine >= ENGINES || n_log > $clog2(DEC_N_MAX))
        $fatal(1, "FAIL tb_ratercv: case too big");
      if (uci != 0 && DEC_UPLINK == 0) $fatal(1, "FAIL tb_ratercv: uci case for a downlink build");
      uci_cases += uci;

      // the next job starts exactly when the last one frees the unit, or a little later
      while (cycle < next_start - 1) @(posedge clk);
      for (int unit = 0; unit < ENGINES; unit++) begin
        for (int beat = 0; beat < BEATS; beat++) beat_writes[unit][beat] = 0;
      end
      case_seed = seed;
      start <= 1'b1;
      start_engine <= ENGINE_W'(engine);
      start_buffer <= buffer[0];
      start_n_log <= 4'(n_log);
      start_k <= 8'(k);
      start_e <= 14'(e);
      start_uci <= uci[0];
      start_descramble <= descramble[0];
      start_c_init <= 31'(c_init);
      start_pdcch <= pdcch[0];
      start_llr_offset <= 14'(offset);
      start_first_cce <= 8'(first_cce);
      start_al_log2 <= 3'(al_log2);
      start_duration <= 2'(duration);
      start_interleaved <= interleaved[0];
      start_coreset_cces <= 8'(coreset_cces);
      start_bundle <= 2'(bundle);
      start_il_size <= 2'(il_size);
      start_shift <= 9'(shift);
      @(posedge clk);
      start_cycle = cycle;
      if (busy) begin
        $display("FAIL case %0d: unit still busy at its start", cases);
        errors++;
      end
      start <= 1'b0;
      start_engine <= 'x;
      start_e <= 'x;
      start_n_log <= 'x;
      start_uci <= 1'bx;
      while (cycle < start_cycle + t_rr + 1) @(posedge clk);
      check_case(cases);
      gap = ($urandom % 4 == 0) ? $urandom % 4 : 0;
      next_start = start_cycle + t_rr + gap;
      cases++;
    end
    $fclose(fd);
    if (cases == 0) $fatal(1, "FAIL tb_ratercv: no cases");
    if (DEC_UPLINK != 0 && uci_cases == 0) begin
      $display("FAIL tb_ratercv: no uci cases for an uplink build");
      errors++;
    end
    if (errors == 0) $display("PASS tb_ratercv %0d cases, %0d uci", cases, uci_cases);
    else $display("FAIL tb_ratercv %0d errors in %0d cases", errors, cases);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL tb_ratercv: time-out");
  end

endmodule
