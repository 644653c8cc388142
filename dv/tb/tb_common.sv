function automatic string verdict(bit ok);
  return ok ? "ok" : "FAILED";
endfunction

module tb_common_fifo_agent #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst,
    input int   producer_percent,
    input int   consumer_percent,
    input logic first_access
);

  localparam int COUNT_W = $clog2(DEPTH) + 1;

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [WIDTH-1:0] m_data_next;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;
  int empty_cycles = 0;
  int stalled_pops = 0;
  int resets_with_data = 0;
  int first_pushes = 0;
  logic in_reset = 1'b0;

  fsl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .m_data_next(m_data_next),
      .count(count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    repeat ((WIDTH + 31) / 32) bits = {bits[WIDTH-1:0], $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  // stimulus, driven away from the sampling edge
  always @(negedge clk) begin
    if (first_access) begin
      s_valid <= 1'b1;
      m_ready <= 1'b1;
    end else begin
      s_valid <= ($urandom_range(99) < producer_percent);
      m_ready <= ($urandom_range(99) < consumer_percent);
    end
    s_data <= random_word();
  end

  task automatic fail(string what);
    errors++;
    $display("%t fifo %0dx%0d: %s (count %0d, model %0d)", $time, WIDTH, DEPTH, what, count,
             model.size());
  endtask

  always @(posedge clk) begin
    if (rst) begin
      if (s_ready) begin
        fail("s_ready high in reset");
      end
      if (!in_reset && model.size() != 0) begin
        resets_with_data++;
      end
      model.delete();
      in_reset <= 1'b1;
    end else begin
      in_reset <= 1'b0;

      if (int'(count) != model.size()) begin
        fail("count differs from the model");
      end
      if (s_ready != (model.size() < DEPTH)) begin
        fail("s_ready differs from not full");
      end
      if (m_valid != (model.size() != 0)) begin
        fail("m_valid differs from not empty");
      end

      if (model.size() == DEPTH) begin
        full_cycles++;
      end
      if (model.size() == 0) begin
        empty_cycles++;
      end
      if (m_valid && !m_ready) begin
        stalled_pops++;
      end

      if (m_valid && m_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (m_data != model[0]) begin
            fail($sformatf("m_data %h, expected %h", m_data, model[0]));
          end
          void'(model.pop_front());
        end
        pops++;
      end

      if (s_valid && s_ready) begin
        model.push_back(s_data);
        pushes++;
        if (first_access) begin
          first_pushes++;
        end
      end
    end
  end

  function automatic bit passed(int resets);
    bit ok;
    ok = errors == 0 && pops >= 2000 && full_cycles >= 20 && empty_cycles >= 20 &&
        stalled_pops >= 100 && resets_with_data >= 2 && first_pushes == resets;
    $display("fifo %0dx%0d: %0d errors, %0d pushes, %0d pops, %0d full, %0d empty, %0d stalled,",
             WIDTH, DEPTH, errors, pushes, pops, full_cycles, empty_cycles, stalled_pops);
    $display("  %0d resets with data, %0d of %0d first-cycle pushes: %s", resets_with_data,
             first_pushes, resets, verdict(ok));
    return ok;
  endfunction

endmodule

module tb_common_sp_agent #(
    parameter int WIDTH = 12,
    parameter int DEPTH = 48
) (
    input logic clk
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic ce = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit pending = 1'b0;
  logic [WIDTH-1:0] expected;
  int errors = 0;
  int checks = 0;
  int write_checks = 0;

  fsl_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    repeat ((WIDTH + 31) / 32) bits = {bits[WIDTH-1:0], $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  always @(negedge clk) begin
    ce <= ($urandom_range(99) < 70);
    we <= ($urandom_range(99) < 40);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

  always @(posedge clk) begin
    if (pending) begin
      checks++;
      if (rdata != expected) begin
        errors++;
        $display("%t ram_sp %0dx%0d: rdata %h, expected %h", $time, WIDTH, DEPTH, rdata, expected);
      end
    end

    pending = 1'b0;
    if (ce) begin
      pending  = written[addr];
      expected = model[addr];
      if (we) begin
        if (pending) begin
          write_checks++;
        end
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
  end

  function automatic bit passed();
    bit ok;
    ok = errors == 0 && checks >= 2000 && write_checks >= 500;
    $display("ram_sp %0dx%0d: %0d errors, %0d reads checked, %0d of them on writes: %s", WIDTH,
             DEPTH, errors, checks, write_checks, verdict(ok));
    return ok;
  endfunction

endmodule

module tb_common_1r1w_agent #(
    parameter int WIDTH = 10,
    parameter int DEPTH = 40
) (
    input logic clk
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic re = 1'b0;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we = 1'b0;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit pending = 1'b0;
  logic [WIDTH-1:0] expected;
  int errors = 0;
  int checks = 0;
  int collisions = 0;

  fsl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    repeat ((WIDTH + 31) / 32) bits = {bits[WIDTH-1:0], $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  always @(negedge clk) begin
    logic [ADDR_W-1:0] read_addr;
    read_addr = ADDR_W'($urandom_range(DEPTH - 1));
    re <= ($urandom_range(99) < 60);
    we <= ($urandom_range(99) < 60);
    raddr <= read_addr;
    waddr <= ($urandom_range(99) < 30) ? read_addr : ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

  always @(posedge clk) begin
    if (pending) begin
      checks++;
      if (rdata != expected) begin
        errors++;
        $display("%t ram_1r1w %0dx%0d: rdata %h, expected %h", $time, WIDTH, DEPTH, rdata,
                 expected);
      end
    end

    pending = 1'b0;
    if (re) begin
      pending  = written[raddr];
      expected = model[raddr];
      if (pending && we && waddr == raddr) begin
        collisions++;
      end
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  end

  function automatic bit passed();
    bit ok;
    ok = errors == 0 && checks >= 2000 && collisions >= 300;
    $display("ram_1r1w %0dx%0d: %0d errors, %0d reads checked, %0d same-address: %s", WIDTH, DEPTH,
             errors, checks, collisions, verdict(ok));
    return ok;
  endfunction

endmodule

module tb_common_packed_agent #(
    parameter int WIDTH = 7,
    parameter int DEPTH = 1024
) (
    input logic clk
);

  localparam int ADDR_W = $clog2(DEPTH);

  // words that share one macro word, counted here from the macro width of 64
  localparam int SLOTS = (WIDTH > 32) ? 1 : (WIDTH > 16) ? 2 : (WIDTH > 8) ? 4 : 8;

  logic ce = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit pending = 1'b0;
  logic [WIDTH-1:0] expected;
  bit wrote_last = 1'b0;
  int last_addr = 0;
  int errors = 0;
  int checks = 0;
  int neighbour_writes = 0;
  int neighbour_reads = 0;

  fsl_ram_sp_packed #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`ifdef FSL_ASAP7_MACROS
  // a mapped size must build the macro branch, not the flops
  if (WIDTH > 64) begin : g_wide
    wire [WIDTH-1:0] wide_word = u_dut.g_wide.u_ram.rdata;
  end else if (WIDTH * DEPTH > 4096) begin : g_mapped
    wire [63:0] first_word = u_dut.g_macros.g_row[0].u_macro.rdata_out;
  end
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    bits = '0;
    repeat ((WIDTH + 31) / 32) bits = {bits[WIDTH-1:0], $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  // half the accesses go to another slot of the word just accessed
  always @(negedge clk) begin
    int next_addr;
    next_addr = int'($urandom_range(DEPTH - 1));
    if ($urandom_range(99) < 50) begin
      next_addr = (int'(addr) / SLOTS) * SLOTS + int'($urandom_range(SLOTS - 1));
      if (next_addr >= DEPTH) begin
        next_addr = int'($urandom_range(DEPTH - 1));
      end
    end
    ce <= ($urandom_range(99) < 80);
    we <= ($urandom_range(99) < 50);
    addr <= ADDR_W'(next_addr);
    wdata <= random_word();
  end

  always @(posedge clk) begin
    bit neighbour;
    if (pending) begin
      checks++;
      if (rdata != expected) begin
        errors++;
        $display("%t ram_sp_packed %0dx%0d: rdata %h, expected %h", $time, WIDTH, DEPTH, rdata,
                 expected);
      end
    end

    pending = 1'b0;
    neighbour = wrote_last && int'(addr) != last_addr && int'(addr) / SLOTS == last_addr / SLOTS;
    wrote_last = 1'b0;
    if (ce) begin
      pending  = written[addr];
      expected = model[addr];
      if (we) begin
        if (neighbour) begin
          neighbour_writes++;
        end
        model[addr]   = wdata;
        written[addr] = 1'b1;
        wrote_last    = 1'b1;
        last_addr     = int'(addr);
      end else if (neighbour && pending) begin
        neighbour_reads++;
      end
    end
  end

  function automatic bit passed();
    bit ok;
    ok = errors == 0 && checks >= 2000;
    if (SLOTS > 1) begin
      ok &= neighbour_writes >= 300 && neighbour_reads >= 300;
    end
    $display("ram_sp_packed %0dx%0d: %0d errors, %0d reads checked, %0d writes and %0d reads",
             WIDTH, DEPTH, errors, checks, neighbour_writes, neighbour_reads);
    $display("  right after a write to another word of their macro word: %s", verdict(ok));
    return ok;
  endfunction

endmodule

module tb_common #(
    parameter int SP_WIDTH = 12,
    parameter int SP_DEPTH = 48,
    parameter int SP_LARGE_WIDTH = 70,
    parameter int SP_LARGE_DEPTH = 200,
    parameter int TP_WIDTH = 10,
    parameter int TP_DEPTH = 40,
    parameter int TP_LARGE_WIDTH = 100,
    parameter int TP_LARGE_DEPTH = 90,
    parameter int PACKED_WIDTH = 5,
    parameter int PACKED_DEPTH = 100,
    parameter int PACKED_LARGE_WIDTH = 7,
    parameter int PACKED_LARGE_DEPTH = 1024,
    parameter int PACKED_ROWS_WIDTH = 12,
    parameter int PACKED_ROWS_DEPTH = 1000,
    parameter int PACKED_WIDE_WIDTH = 70,
    parameter int PACKED_WIDE_DEPTH = 200
);

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic first_access = 1'b0;
  int   producer_percent = 50;
  int   consumer_percent = 50;
  int   resets = 0;
  int   seed = 0;

  always #5 clk = !clk;

  // fifo with flops, the smallest fifo, and two in RAM
  tb_common_fifo_agent #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_fifo_flops (
      .clk(clk),
      .rst(rst),
      .producer_percent(producer_percent),
      .consumer_percent(consumer_percent),
      .first_access(first_access)
  );

  tb_common_fifo_agent #(
      .WIDTH(3),
      .DEPTH(2)
  ) u_fifo_pair (
      .clk(clk),
      .rst(rst),
      .producer_percent(producer_percent),
      .consumer_percent(consumer_percent),
      .first_access(first_access)
  );

  tb_common_fifo_agent #(
      .WIDTH(72),
      .DEPTH(64)
  ) u_fifo_ram (
      .clk(clk),
      .rst(rst),
      .producer_percent(producer_percent),
      .consumer_percent(consumer_percent),
      .first_access(first_access)
  );

  tb_common_fifo_agent #(
      .WIDTH(520),
      .DEPTH(16)
  ) u_fifo_ram_wide (
      .clk(clk),
      .rst(rst),
      .producer_percent(producer_percent),
      .consumer_percent(consumer_percent),
      .first_access(first_access)
  );

  // RAM wrappers below and above the flop limit
  tb_common_sp_agent #(
      .WIDTH(SP_WIDTH),
      .DEPTH(SP_DEPTH)
  ) u_sp (
      .clk(clk)
  );

  tb_common_sp_agent #(
      .WIDTH(SP_LARGE_WIDTH),
      .DEPTH(SP_LARGE_DEPTH)
  ) u_sp_large (
      .clk(clk)
  );

  tb_common_1r1w_agent #(
      .WIDTH(TP_WIDTH),
      .DEPTH(TP_DEPTH)
  ) u_1r1w (
      .clk(clk)
  );

  tb_common_1r1w_agent #(
      .WIDTH(TP_LARGE_WIDTH),
      .DEPTH(TP_LARGE_DEPTH)
  ) u_1r1w_large (
      .clk(clk)
  );

  // packed wrapper below the flop limit, at the rate recovery triangle's size, and in
  // several rows of macros
  tb_common_packed_agent #(
      .WIDTH(PACKED_WIDTH),
      .DEPTH(PACKED_DEPTH)
  ) u_packed (
      .clk(clk)
  );

  tb_common_packed_agent #(
      .WIDTH(PACKED_LARGE_WIDTH),
      .DEPTH(PACKED_LARGE_DEPTH)
  ) u_packed_large (
      .clk(clk)
  );

  tb_common_packed_agent #(
      .WIDTH(PACKED_ROWS_WIDTH),
      .DEPTH(PACKED_ROWS_DEPTH)
  ) u_packed_rows (
      .clk(clk)
  );

  // a word wider than a macro word
  tb_common_packed_agent #(
      .WIDTH(PACKED_WIDE_WIDTH),
      .DEPTH(PACKED_WIDE_DEPTH)
  ) u_packed_wide (
      .clk(clk)
  );

  // control changes just after the rising edge
  task automatic step(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic traffic(int producer, int consumer, int cycles);
    producer_percent = producer;
    consumer_percent = consumer;
    step(cycles);
  endtask

  task automatic pulse_reset(int length);
    rst = 1'b1;
    step(length);
    rst = 1'b0;
    first_access = 1'b1;
    resets++;
    step(1);
    first_access = 1'b0;
  endtask

  initial begin
    bit ok;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
`ifdef FSL_ASAP7_MACROS
    $display("tb_common seed %0d, RAM wrappers on the macro models", seed);
`else
    $display("tb_common seed %0d", seed);
`endif

    step(3);
    pulse_reset(2);

    // fill, drain, balance, streaming, each ended by a reset with data inside
    traffic(90, 25, 1500);
    pulse_reset(1);
    traffic(25, 90, 1500);
    traffic(90, 10, 300);
    pulse_reset(3);
    traffic(50, 50, 3000);
    pulse_reset(2);
    traffic(100, 100, 1500);
    pulse_reset(1);
    traffic(100, 70, 1500);
    traffic(70, 100, 1500);
    traffic(95, 5, 200);
    pulse_reset(4);
    traffic(60, 60, 2000);

    ok = u_fifo_flops.passed(resets);
    ok &= u_fifo_pair.passed(resets);
    ok &= u_fifo_ram.passed(resets);
    ok &= u_fifo_ram_wide.passed(resets);
    ok &= u_sp.passed();
    ok &= u_sp_large.passed();
    ok &= u_1r1w.passed();
    ok &= u_1r1w_large.passed();
    ok &= u_packed.passed();
    ok &= u_packed_large.passed();
    ok &= u_packed_rows.passed();
    ok &= u_packed_wide.passed();
    if (ok) begin
      $display("tb_common PASS");
      $finish;
    end else begin
      $display("tb_common FAIL");
      $fatal(1, "tb_common failed");
    end
  end

  initial begin
    #10ms;
    $display("tb_common FAIL");
    $fatal(1, "tb_common timed out");
  end

endmodule
