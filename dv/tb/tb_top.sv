`timescale 1ns / 1ps

class TbRandom;
  bit [31:0] state;

  function new(int unsigned seed);
    state = seed ^ 32'h9E37_79B9;
    if (state == 0) state = 32'h1;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function bit chance(int percent);
    return (next() % 100) < percent;
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next() % (high - low + 1));
  endfunction
endclass

class TbConfig;
  longint values[string];
  string texts[string];

  function new(string path);
    int fd;
    string key;
    string text;
    longint value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s", path);
    while ($fscanf(fd, "%s %s", key, text) == 2) begin
      texts[key] = text;
      if ($sscanf(text, "%d", value) == 1) values[key] = value;
    end
    $fclose(fd);
  endfunction

  function longint get(string key, longint fallback);
    return values.exists(key) ? values[key] : fallback;
  endfunction

  function string get_text(string key, string fallback);
    return texts.exists(key) ? texts[key] : fallback;
  endfunction
endclass

class TbMemory;
  bit [127:0] beats[longint unsigned];

  function bit [127:0] read_beat(longint unsigned address);
    longint unsigned index = address >> 4;
    return beats.exists(index) ? beats[index] : '0;
  endfunction

  function void write_beat(longint unsigned address, bit [127:0] data);
    beats[address>>4] = data;
  endfunction

  function void write_word(longint unsigned address, bit [31:0] data);
    bit [127:0] beat = read_beat(address);
    beat[32*address[3:2]+:32] = data;
    write_beat(address, beat);
  endfunction

  function bit [31:0] read_word(longint unsigned address);
    bit [127:0] beat = read_beat(address);
    return beat[32*address[3:2]+:32];
  endfunction

  function bit [511:0] read_block(longint unsigned address);
    bit [511:0] block;
    for (int i = 0; i < 16; i++) block[32*i+:32] = read_word(address + 4 * i);
    return block;
  endfunction
endclass

module tb_top;

  // build under test, gNB with +define+TB_GNB
`ifdef TB_GNB
  parameter int ENGINES = 1;
  parameter int DEC_N_MAX = 1024;
  parameter int DEC_UPLINK = 1;
  localparam string BUILD_NAME = "gnb";
`else
  parameter int ENGINES = 2;
  parameter int DEC_N_MAX = 512;
  parameter int DEC_UPLINK = 0;
  localparam string BUILD_NAME = "ue";
`endif
  parameter int LIST_SIZE = 8;

  localparam bit [31:0] ID_VALUE = 32'h4653_0100;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h014;
  localparam bit [11:0] REG_ERROR = 12'h010;
  localparam bit [11:0] REG_CPL_BASE_LO = 12'h080;
  localparam bit [11:0] REG_CPL_BASE_HI = 12'h084;
  localparam bit [11:0] REG_CPL_SIZE = 12'h088;
  localparam bit [11:0] REG_CPL_PROD = 12'h08C;
  localparam bit [11:0] REG_CPL_CONS = 12'h090;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam bit [31:0] ERROR_TIMING = 32'h20;
  // an encode job seen at its tick presents its payload read two cycles later at the earliest
  localparam longint ENC_START_DELAY = 2;
  // a DONE record is produced on the cycle after the last beat is accepted
  localparam longint ENC_DONE_DELAY = 1;
  // the block takes a read beat or a write response on the cycle after its handshake
  localparam longint RESPONSE_DELAY = 1;

  // ports
  logic clk;
  logic rst;
  logic [31:0] slot_time;
  logic symbol_strobe;
  logic irq;

  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [95:0] s_axis_llr_tdata;
  logic [15:0] s_axis_llr_tuser;
  logic s_axis_llr_tlast;
  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;

  logic [63:0] m_axi_araddr;
  logic [3:0] m_axi_arid;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [127:0] m_axi_rdata;
  logic [3:0] m_axi_rid;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [63:0] m_axi_awaddr;
  logic [3:0] m_axi_awid;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  logic [63:0] m_axis_enc_tdata;
  logic [15:0] m_axis_enc_tuser;
  logic m_axis_enc_tlast;
  logic m_axis_enc_tvalid;
  logic m_axis_enc_tready;

  fsl_top #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(DEC_N_MAX),
      .DEC_UPLINK(DEC_UPLINK),
`ifdef TB_CYCLE_W
      .CYCLE_W(`TB_CYCLE_W),
`endif
      .LIST_SIZE(LIST_SIZE)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .slot_time(slot_time),
      .symbol_strobe(symbol_strobe),
      .irq(irq),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .s_axis_llr_tuser(s_axis_llr_tuser),
      .s_axis_llr_tlast(s_axis_llr_tlast),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arid(m_axi_arid),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tuser(m_axis_enc_tuser),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready)
  );

  // bench state
  string case_dir;
  TbConfig cfg;
  TbMemory mem;
  TbRandom rng_axil;
  TbRandom rng_read;
  TbRandom rng_write;
  TbRandom rng_stream;
  longint cyc;
  longint total_cycles;
  int phase;
  int errors;
  bit started;
  bit trace;

  longint unsigned cpl_base;
  int cpl_size_log;
  bit [2:0] ctrl_written;
  int allowed_errors;
  int seen_errors;

  int arready_percent;
  int rvalid_percent;
  int awready_percent;
  int wready_percent;
  int bvalid_percent;
  int llr_percent;
  int axil_percent;
  int axil_order;
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;

  task automatic fail(string text);
    errors++;
    if (errors <= 40) $display("tb_top ERROR cycle %0d phase %0d: %s", cyc, phase, text);
  endtask

  // clock and the cycle counter, equal to the block's counter on every cycle outside reset.
  // The block registers rst, so it is in reset on each cycle after one with rst high
  // (in_reset), and its counter is zero on the cycle after that. The bench's counter reads -1
  // on the cycles in reset, so that the last of them, on which rst is already low, is -1.
  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic in_reset;

  // The block's registered reset copies hold their power-up values until the first clock edge
  // with rst high, so up to the second edge every unit runs from its random initial state and
  // can drive its RAM wrappers with any address. The bound checkers, some of which (the RAM
  // address checks) have no reset, wait for the third edge.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    in_reset <= rst;
    cyc <= rst ? -1 : cyc + 1;
    total_cycles <= total_cycles + 1;
  end

  // timer, with the cycles on which symbol_strobe is high. The block registers the strobe,
  // so it takes each one STROBE_DELAY cycles later. Cycle -1 of a phase is the last cycle of
  // the block's reset before it, with rst low, whose strobe the block takes on cycle 0, and
  // cycle -2 is the last cycle with rst high, whose strobe the block must ignore.
  localparam longint STROBE_DELAY = 1;
  int timer_phase[$];
  longint timer_cycle[$];
  longint unsigned timer_slot[$];
  int timer_index;
  int reset_length;
  int reset_edges;

  function automatic longint tick_cycle(int in_phase, longint unsigned slot);
    for (int i = 0; i < timer_slot.size(); i++)
    if (timer_phase[i] == in_phase && timer_slot[i] == slot && timer_cycle[i] + STROBE_DELAY >= 0)
      return timer_cycle[i] + STROBE_DELAY;
    return -1;
  endfunction

  always @(posedge clk) reset_edges <= rst ? reset_edges + 1 : 0;

  // slot_time is sampled only with symbol_strobe, so it carries other values in between
  always @(negedge clk) begin
    symbol_strobe = 1'b0;
    slot_time = 32'(cyc) * 32'h9E37_79B9;
    if (rst && started && reset_edges == reset_length - 1) begin
      for (int i = timer_index; i < timer_cycle.size(); i++)
      if (timer_phase[i] == phase + 1 && timer_cycle[i] == -2) begin
        symbol_strobe = 1'b1;
        slot_time = timer_slot[i][31:0];
      end
    end
    if (!rst && started) begin
      while (timer_index < timer_cycle.size() && (timer_phase[timer_index] < phase ||
             (timer_phase[timer_index] == phase && timer_cycle[timer_index] < cyc)))
        timer_index++;
      if (timer_index < timer_cycle.size() && timer_phase[timer_index] == phase &&
          timer_cycle[timer_index] == cyc) begin
        symbol_strobe = 1'b1;
        slot_time = timer_slot[timer_index][31:0];
        timer_index++;
      end
    end
  end

  // demapper stream
  int occasion_phase[$];
  int occasion_seq[$];
  longint occasion_present[$];
  int occasion_beats[$];
  int occasion_first[$];
  bit [95:0] stream_beats[$];
  int occasion_index;
  int occasion_beat;
  bit stream_pending;
  int stream_phase;
  longint stream_accepted;
  longint last_beat_cycle[longint];

  always @(negedge clk) begin
    if (rst || !started) begin
      s_axis_llr_tvalid = 1'b0;
      stream_pending = 1'b0;
    end else begin
      if (stream_phase != phase) begin
        stream_phase = phase;
        occasion_beat = 0;
        stream_pending = 1'b0;
        while (occasion_index < occasion_seq.size() && occasion_phase[occasion_index] < phase)
          occasion_index++;
      end
      if (!stream_pending) begin
        s_axis_llr_tvalid = 1'b0;
        if (occasion_index < occasion_seq.size() && occasion_phase[occasion_index] == phase &&
            cyc >= occasion_present[occasion_index] && loop_open(occasion_index)) begin
          if ((occasion_present[occasion_index] == 0 && occasion_beat == 0 && cyc == 0) ||
              rng_stream.chance(llr_percent)) begin
            s_axis_llr_tvalid = 1'b1;
            s_axis_llr_tdata = stream_beats[occasion_first[occasion_index]+occasion_beat];
            s_axis_llr_tuser = occasion_seq[occasion_index][15:0];
            s_axis_llr_tlast = occasion_beat == occasion_beats[occasion_index] - 1;
            stream_pending = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && s_axis_llr_tvalid && s_axis_llr_tready) begin
      stream_pending = 1'b0;
      stream_accepted++;
      if (s_axis_llr_tlast) begin
        last_beat_cycle[{32'(phase), 32'(occasion_seq[occasion_index])}] = cyc;
        occasion_index++;
        occasion_beat = 0;
      end else begin
        occasion_beat++;
      end
    end
  end

  // memory on m_axi: reads
  typedef struct {
    longint unsigned address;
    int beats;
    longint ready_at;
    bit [1:0] resp;
    int resp_beat;
  } burst_t;

  burst_t read_queue[$];
  longint enc_response_cycle[longint unsigned];

  // encode descriptors are read in two beats, like payloads, so reads inside the encode
  // ring, as programmed through the register port, are told apart by address
  longint unsigned enc_ring_base;
  int enc_ring_size_log;

  function automatic bit in_enc_ring(longint unsigned address);
    return address >= enc_ring_base && address < enc_ring_base + (64 << enc_ring_size_log);
  endfunction
  int read_beat;
  bit read_pending;
  int reads_outstanding;
  longint unsigned inject_read_address[$];
  bit [1:0] inject_read_resp[$];
  // an error on one beat of a read, the others OKAY
  longint unsigned inject_beat_address[$];
  int inject_beat_index[$];
  bit [1:0] inject_beat_resp[$];
  // a read beat or a write response with no transaction outstanding
  bit stray_read;
  bit stray_read_on;
  bit [1:0] stray_read_resp;
  bit stray_write;
  bit stray_write_on;
  bit [1:0] stray_write_resp;
  int stray_taken;
  // set with the stray's valid, and cleared by the port monitor when the block takes it
  bit stray_read_presented;
  bit stray_write_presented;
  // read and write response IDs, which the block ignores
  TbRandom rng_id;
  bit response_ids;
  longint unsigned inject_write_address[$];
  bit [1:0] inject_write_resp[$];
  longint unsigned hold_read_address[$];
  longint hold_read_cycle[$];
  longint unsigned hold_write_address[$];
  longint hold_write_cycle[$];

  // a held read answers its first beat no earlier than the given cycle
  function automatic longint take_hold(input longint unsigned address, input longint ready_at);
    for (int i = 0; i < hold_read_address.size(); i++)
    if (hold_read_address[i] == address) begin
      longint held = hold_read_cycle[i];
      hold_read_address.delete(i);
      hold_read_cycle.delete(i);
      return held > ready_at ? held : ready_at;
    end
    return ready_at;
  endfunction

  // a held write answers its response no earlier than the given cycle
  function automatic longint take_write_hold(input longint unsigned address,
                                             input longint ready_at);
    for (int i = 0; i < hold_write_address.size(); i++)
    if (hold_write_address[i] == address) begin
      longint held = hold_write_cycle[i];
      hold_write_address.delete(i);
      hold_write_cycle.delete(i);
      return held > ready_at ? held : ready_at;
    end
    return ready_at;
  endfunction

  function automatic bit [1:0] take_injection(ref longint unsigned addresses[$],
                                              ref bit [1:0] responses[$],
                                              input longint unsigned address);
    for (int i = 0; i < addresses.size(); i++)
    if (addresses[i] == address) begin
      bit [1:0] resp = responses[i];
      addresses.delete(i);
      responses.delete(i);
      return resp;
    end
    return 2'b00;
  endfunction

  function automatic int take_beat_injection(input longint unsigned address,
                                             output bit [1:0] resp);
    for (int i = 0; i < inject_beat_address.size(); i++)
    if (inject_beat_address[i] == address) begin
      int beat = inject_beat_index[i];
      resp = inject_beat_resp[i];
      inject_beat_address.delete(i);
      inject_beat_index.delete(i);
      inject_beat_resp.delete(i);
      return beat;
    end
    resp = 2'b00;
    return -1;
  endfunction

  task automatic check_burst(string channel, logic [63:0] address, logic [7:0] len,
                             logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                             logic [2:0] prot, logic [3:0] id);
    longint unsigned bytes = 16 * (longint'(len) + 1);
    if (id != 0 || size != 3'd4 || burst != 2'd1 || cache != 4'b0011 || prot != 0)
      fail($sformatf("%s attributes id %0d size %0d burst %0d cache %0d prot %0d", channel, id,
                     size, burst, cache, prot));
    if (!(len == 8'd3 || (channel == "AR" && len == 8'd1)))
      fail($sformatf("%s length %0d beats", channel, len + 1));
    if (address % bytes != 0) fail($sformatf("%s address %h not aligned to %0d", channel, address,
                                             bytes));
    if ((address >> 12) != ((address + bytes - 1) >> 12))
      fail($sformatf("%s burst at %h crosses 4 KB", channel, address));
  endtask

  always @(negedge clk) begin
    if (rst || !started) begin
      m_axi_arready = 1'b0;
      m_axi_rvalid = 1'b0;
      read_pending = 1'b0;
    end else begin
      m_axi_arready = rng_read.chance(arready_percent);
      if (!read_pending) begin
        m_axi_rvalid = 1'b0;
        if (stray_read && read_queue.size() == 0 && reads_outstanding == 0) begin
          m_axi_rvalid = 1'b1;
          m_axi_rdata = {4{32'hDEAD_BEEF}};
          m_axi_rresp = stray_read_resp;
          m_axi_rlast = 1'b1;
          m_axi_rid = response_ids ? 4'(rng_id.next()) : 4'd0;
          read_pending = 1'b1;
          stray_read = 1'b0;
          stray_read_on = 1'b1;
          stray_read_presented = 1'b1;
        end else if (read_queue.size() != 0 && cyc >= read_queue[0].ready_at &&
            rng_read.chance(rvalid_percent)) begin
          m_axi_rvalid = 1'b1;
          m_axi_rdata = mem.read_beat(read_queue[0].address + 16 * read_beat);
          m_axi_rresp = read_queue[0].resp_beat < 0 || read_queue[0].resp_beat == read_beat ?
              read_queue[0].resp : 2'b00;
          m_axi_rlast = read_beat == read_queue[0].beats - 1;
          m_axi_rid = response_ids ? 4'(rng_id.next()) : 4'd0;
          read_pending = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      read_queue.delete();
      read_beat = 0;
      reads_outstanding = 0;
      stray_read_on = 1'b0;
    end else if (started) begin
      if (m_axi_rready !== 1'b1 && !in_reset) fail("m_axi_rready low outside reset");
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        if (trace) $display("tb_top trace cycle %0d: AR %h len %0d", cyc, m_axi_araddr, m_axi_arlen);
        check_burst("AR", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                    m_axi_arprot, m_axi_arid);
        burst.address = m_axi_araddr;
        burst.beats = int'(m_axi_arlen) + 1;
        burst.ready_at = cyc + longint'(rng_read.range(read_latency_min, read_latency_max));
        burst.ready_at = take_hold(m_axi_araddr, burst.ready_at);
        burst.resp = take_injection(inject_read_address, inject_read_resp, m_axi_araddr);
        burst.resp_beat = -1;
        if (burst.resp == 2'b00)
          burst.resp_beat = take_beat_injection(m_axi_araddr, burst.resp);
        read_queue.push_back(burst);
        reads_outstanding++;
        if (reads_outstanding > 8) fail("more than eight reads outstanding");
      end
      if (m_axi_rvalid && m_axi_rready && stray_read_on) begin
        read_pending = 1'b0;
        stray_read_on = 1'b0;
        stray_taken++;
        if (trace) $display("tb_top trace cycle %0d: stray R resp %0d", cyc, m_axi_rresp);
      end else if (m_axi_rvalid && m_axi_rready) begin
        read_pending = 1'b0;
        if (m_axi_rlast) begin
          if (trace)
            $display("tb_top trace cycle %0d: R last %h resp %0d", cyc, read_queue[0].address,
                     m_axi_rresp);
          if (read_queue[0].beats == 2 && !in_enc_ring(read_queue[0].address) &&
              !enc_response_cycle.exists(read_queue[0].address))
            enc_response_cycle[read_queue[0].address] = cyc;
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_outstanding--;
        end else begin
          read_beat++;
        end
      end
    end
  end

  // memory on m_axi: writes
  burst_t write_queue[$];
  burst_t response_queue[$];
  int write_beat;
  int writes_outstanding;
  bit response_pending;
  longint record_write_cycle[$];

  always @(negedge clk) begin
    if (rst || !started) begin
      m_axi_awready = 1'b0;
      m_axi_wready = 1'b0;
      m_axi_bvalid = 1'b0;
      response_pending = 1'b0;
    end else begin
      m_axi_awready = rng_write.chance(awready_percent);
      m_axi_wready = rng_write.chance(wready_percent);
      if (!response_pending) begin
        m_axi_bvalid = 1'b0;
        if (stray_write && writes_outstanding == 0 && write_queue.size() == 0) begin
          m_axi_bvalid = 1'b1;
          m_axi_bresp = stray_write_resp;
          m_axi_bid = response_ids ? 4'(rng_id.next()) : 4'd0;
          response_pending = 1'b1;
          stray_write = 1'b0;
          stray_write_on = 1'b1;
          stray_write_presented = 1'b1;
        end else if (response_queue.size() != 0 && cyc >= response_queue[0].ready_at &&
            rng_write.chance(bvalid_percent)) begin
          m_axi_bvalid = 1'b1;
          m_axi_bresp = response_queue[0].resp;
          m_axi_bid = response_ids ? 4'(rng_id.next()) : 4'd0;
          response_pending = 1'b1;
        end
      end
    end
  end

  // a record write address is first presented at least three cycles after the one before,
  // and the beats of a burst follow on consecutive cycles while wready stays high
  localparam longint RECORD_ADDRESS_SPACING = 3;
  bit aw_prev_valid;
  bit aw_prev_accepted;
  longint aw_last_first;
  bit w_next_due;

  always @(posedge clk) begin
    if (rst) begin
      aw_prev_valid = 1'b0;
      aw_last_first = -1000;
      w_next_due = 1'b0;
    end else if (started) begin
      if (m_axi_awvalid && !(aw_prev_valid && !aw_prev_accepted)) begin
        if (cyc - aw_last_first < RECORD_ADDRESS_SPACING)
          fail($sformatf("record write address first presented %0d cycles after the one before",
                         cyc - aw_last_first));
        aw_last_first = cyc;
      end
      aw_prev_valid = m_axi_awvalid;
      aw_prev_accepted = m_axi_awvalid && m_axi_awready;
      if (w_next_due && !m_axi_wvalid) fail("m_axi_wvalid low inside a burst after a beat was taken");
      w_next_due = m_axi_wvalid && m_axi_wready && !m_axi_wlast;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_queue.delete();
      response_queue.delete();
      write_beat = 0;
      writes_outstanding = 0;
      stray_write_on = 1'b0;
    end else if (started) begin
      if (m_axi_bready !== 1'b1 && !in_reset) fail("m_axi_bready low outside reset");
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        if (trace) $display("tb_top trace cycle %0d: AW %h len %0d", cyc, m_axi_awaddr, m_axi_awlen);
        check_burst("AW", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                    m_axi_awprot, m_axi_awid);
        burst.address = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        burst.resp = take_injection(inject_write_address, inject_write_resp, m_axi_awaddr);
        write_queue.push_back(burst);
        writes_outstanding++;
        if (writes_outstanding > 4) fail("more than four writes outstanding");
        if (m_axi_awaddr >= cpl_base && m_axi_awaddr < cpl_base + (64 << cpl_size_log))
          record_write_cycle.push_back(cyc);
      end
      if (m_axi_wvalid && write_queue.size() == 0)
        fail("m_axi_wvalid before the address handshake of its burst");
      if (m_axi_wvalid && m_axi_wready && write_queue.size() != 0) begin
        if (m_axi_wstrb != 16'hFFFF) fail($sformatf("wstrb %h", m_axi_wstrb));
        if (m_axi_wlast != (write_beat == write_queue[0].beats - 1))
          fail($sformatf("wlast %0d on beat %0d", m_axi_wlast, write_beat));
        mem.write_beat(write_queue[0].address + 16 * write_beat, m_axi_wdata);
        if (write_beat == write_queue[0].beats - 1) begin
          burst_t burst;
          burst = write_queue.pop_front();
          burst.ready_at = cyc + longint'(rng_write.range(write_latency_min, write_latency_max));
          burst.ready_at = take_write_hold(burst.address, burst.ready_at);
          response_queue.push_back(burst);
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready && stray_write_on) begin
        response_pending = 1'b0;
        stray_write_on = 1'b0;
        stray_taken++;
        if (trace) $display("tb_top trace cycle %0d: stray B resp %0d", cyc, m_axi_bresp);
      end else if (m_axi_bvalid && m_axi_bready) begin
        response_pending = 1'b0;
        void'(response_queue.pop_front());
        writes_outstanding--;
      end
    end
  end

  // nothing moves in reset: every ready and valid output is low on each cycle with rst high
  // and on each cycle after one, on which the block is in reset
  always @(posedge clk) begin
    if ((rst || in_reset) && started) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axis_llr_tready ||
          m_axi_rready || m_axi_bready)
        fail($sformatf({"a ready output is high in reset (rst %0d, registered %0d): awready %0d ",
                        "wready %0d arready %0d llr_tready %0d rready %0d bready %0d"}, rst,
                       in_reset, s_axil_awready, s_axil_wready, s_axil_arready, s_axis_llr_tready,
                       m_axi_rready, m_axi_bready));
      if (s_axil_bvalid || s_axil_rvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid ||
          m_axis_enc_tvalid)
        fail($sformatf({"a valid output is high in reset (rst %0d, registered %0d): bvalid %0d ",
                        "rvalid %0d arvalid %0d awvalid %0d wvalid %0d enc_tvalid %0d"}, rst,
                       in_reset, s_axil_bvalid, s_axil_rvalid, m_axi_arvalid, m_axi_awvalid,
                       m_axi_wvalid, m_axis_enc_tvalid));
    end
    if (!rst && !in_reset && started && irq === 1'bx) fail("irq unknown");
    // the interrupt registers leave reset clear, so irq is low on the first cycle after it
    if (!rst && !in_reset && started && cyc == 0 && irq !== 1'b0)
      fail("irq high on the first cycle after reset");
  end

  // s_axis_llr_tready is high on the first cycle after reset, with both buffers free, and
  // from an occasion's first beat until its last beat is accepted
  bit llr_inside;

  always @(posedge clk) begin
    if (rst || in_reset) begin
      llr_inside = 1'b0;
    end else if (started) begin
      if (cyc == 0 && s_axis_llr_tready !== 1'b1)
        fail("s_axis_llr_tready low on the first cycle after reset");
      if (llr_inside && s_axis_llr_tready !== 1'b1)
        fail("s_axis_llr_tready low inside an occasion");
      if (s_axis_llr_tvalid && s_axis_llr_tready) llr_inside = !s_axis_llr_tlast;
    end
  end

  // Register state behind irq, followed from the ports alone: the register slave's holding
  // registers and responses, the ring enables, sizes, indices and busy spans, the coalescing
  // timer and ERROR. Each cycle's irq must equal the rule of Interrupts applied to this state
  // on the cycle before. Whether an occasion longer than a buffer was stored, and so sets
  // LLR_OVERFLOW, hangs on the watermark, which the ports do not show. That bit is left open
  // from its cycle until a read of ERROR or IRQ_STATUS settles it.
  localparam int RING_DEC = 0;
  localparam int RING_ENC = 1;
  localparam int RING_CPL = 2;
  localparam int RING_PAYLOAD = 3;
  localparam int OCCASION_BEATS = 1024;
  localparam bit [5:0] ERROR_DEC_FETCH = 6'h01;
  localparam bit [5:0] ERROR_ENC_FETCH = 6'h02;
  localparam bit [5:0] ERROR_RECORD_WRITE = 6'h04;
  localparam bit [5:0] ERROR_DOORBELL = 6'h08;
  localparam bit [5:0] ERROR_LLR_OVERFLOW = 6'h10;
  localparam int IRQ_TIMER_MAX = 65535;
  localparam longint DESC_READ_SPACING = 3;

  typedef struct {
    longint due;
    int ring;
    bit error;
    longint issue;
  } retire_t;

  typedef struct {
    int ring;
    int beats;
    longint issue;
  } port_read_t;

  bit slave_aw_full;
  bit slave_w_full;
  bit slave_ar_full;
  bit slave_b_owed;
  bit slave_r_owed;
  bit [11:0] slave_aw_addr;
  bit [31:0] slave_w_data;
  bit [3:0] slave_w_strb;
  bit [11:0] slave_ar_addr;
  longint slave_read_cycle;
  bit slave_read_error_open;
  bit slave_read_error_known;

  bit [2:0] shadow_ctrl;
  bit [3:0] shadow_size[3];
  bit [63:0] shadow_enc_base;
  bit [15:0] shadow_prod[3];
  bit [15:0] shadow_cons[3];
  int shadow_busy[3];
  longint shadow_halt[2];
  bit [1:0] shadow_irq_enable;
  bit [15:0] shadow_irq_count;
  bit [15:0] shadow_irq_timeout;
  bit [15:0] shadow_timer;
  bit [5:0] shadow_error;
  bit [5:0] shadow_error_open;
  longint shadow_open_cycle;
  longint shadow_error_write_cycle;

  bit shadow_strobe;
  bit shadow_b_taken;
  bit [1:0] shadow_b_resp;
  retire_t shadow_retire[$];
  longint shadow_overflow_due[$];
  port_read_t port_reads[$];
  int port_read_beat;
  bit port_read_error;
  int port_writes_done;
  int port_occasion_beat;
  bit port_ar_prev_valid;
  bit port_ar_prev_accepted;
  longint port_ar_first;
  logic irq_expect;
  bit irq_expect_armed;
  longint irq_checked;
  longint irq_open;

  // A ring whose descriptor read failed issues no read from the effect cycle, the read's
  // retire cycle, through the write cycle of the CTRL write that sets its enable again after
  // one that cleared HALTED. A descriptor read is issued on the cycle before its address is
  // first presented. The counts survive resets, so a case can require its halts.
  longint halt_effect[2];
  bit halt_cleared[2];
  longint halt_restart[2];
  int halt_windows[2];
  int halt_windows_due;
  int halt_reads_after;
  longint halt_desc_first;

  function automatic bit shadow_in_enc_ring(bit [63:0] address);
    return address >= shadow_enc_base &&
        address < shadow_enc_base + (64'd64 << shadow_size[RING_ENC]);
  endfunction

  function automatic bit shadow_cpl_set();
    bit [15:0] pending = shadow_prod[RING_CPL] - shadow_cons[RING_CPL];
    return (shadow_irq_count != 0 && pending >= shadow_irq_count) ||
        (shadow_irq_timeout != 0 && shadow_timer >= shadow_irq_timeout);
  endfunction

  task automatic shadow_reset();
    slave_aw_full = 1'b0;
    slave_w_full = 1'b0;
    slave_ar_full = 1'b0;
    slave_b_owed = 1'b0;
    slave_r_owed = 1'b0;
    slave_read_error_open = 1'b0;
    shadow_ctrl = '0;
    shadow_enc_base = '0;
    for (int r = 0; r < 3; r++) begin
      shadow_size[r] = '0;
      shadow_prod[r] = '0;
      shadow_cons[r] = '0;
      shadow_busy[r] = 0;
    end
    shadow_halt[RING_DEC] = -1;
    shadow_halt[RING_ENC] = -1;
    shadow_irq_enable = '0;
    shadow_irq_count = 16'd1;
    shadow_irq_timeout = '0;
    shadow_timer = '0;
    shadow_error = '0;
    shadow_error_open = '0;
    shadow_open_cycle = -1;
    shadow_error_write_cycle = -1;
    shadow_b_taken = 1'b0;
    shadow_retire.delete();
    shadow_overflow_due.delete();
    port_reads.delete();
    port_read_beat = 0;
    port_read_error = 1'b0;
    port_writes_done = 0;
    port_occasion_beat = 0;
    port_ar_prev_valid = 1'b0;
    for (int r = RING_DEC; r <= RING_ENC; r++) begin
      halt_effect[r] = -1;
      halt_cleared[r] = 1'b0;
      halt_restart[r] = -1;
    end
    halt_desc_first = -1000;
  endtask

  // a descriptor read issued on the given cycle
  task automatic check_halted_read(int ring, longint issue);
    if (halt_effect[ring] < 0) return;
    if (halt_restart[ring] >= 0 && issue > halt_restart[ring]) begin
      halt_effect[ring] = -1;
      halt_reads_after++;
    end else if (issue >= halt_effect[ring]) begin
      fail($sformatf("%s descriptor read %h issued on cycle %0d, halted by a read error on %0d %s",
                     ring == RING_DEC ? "decode" : "encode", m_axi_araddr, issue,
                     halt_effect[ring], halt_restart[ring] >= 0 ?
                     $sformatf("and restarted on %0d", halt_restart[ring]) : "and not restarted"));
    end
  endtask

  // The spacing rule and the ring's count allow its next read on the effect cycle. Credits
  // and the eight outstanding reads are left out, so a case that counts on this keeps them
  // free.
  function automatic bit halt_read_due(int ring);
    return cyc == halt_desc_first + DESC_READ_SPACING - 1 &&
        int'(16'(shadow_prod[ring] - shadow_cons[ring])) > shadow_busy[ring] + 1;
  endfunction

  // a register write performed on this cycle, judged on the state at its start
  task automatic shadow_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobes,
                              ref bit [5:0] error_set, ref bit [5:0] error_clear,
                              ref bit timer_clear);
    int ring;
    int field;
    bit enabled;
    bit idle;
    bit [15:0] value = data[15:0];
    bit [15:0] count;
    if (strobes != 4'hF) return;
    case ({address[11:2], 2'b00})
      12'h008: begin
        // HALTED is cleared by a write with the enable clear after the effect cycle, and the
        // error wins on that cycle
        for (int r = RING_DEC; r <= RING_ENC; r++)
        if (halt_effect[r] >= 0 && halt_restart[r] < 0) begin
          if (!data[r] && cyc > halt_effect[r]) halt_cleared[r] = 1'b1;
          else if (data[r] && halt_cleared[r]) halt_restart[r] = cyc;
        end
        shadow_ctrl = data[2:0];
      end
      12'h010: begin
        error_clear = data[5:0];
        shadow_error_write_cycle = cyc;
      end
      12'h018: shadow_irq_enable = data[1:0];
      12'h01C: shadow_irq_count = data[15:0];
      12'h020: shadow_irq_timeout = data[15:0];
      default: ;
    endcase
    if (address[11:5] < 7'h2 || address[11:5] > 7'h4 || address[4:2] > 3'd4) return;
    ring = int'(address[11:5]) - 2;
    field = int'(address[4:2]);
    enabled = shadow_ctrl[ring];
    idle = !enabled && shadow_busy[ring] == 0;
    if (field == 4 && ring == RING_CPL) timer_clear = 1'b1;
    case (field)
      0: if (idle && ring == RING_ENC) shadow_enc_base[31:0] = {data[31:6], 6'd0};
      1: if (idle && ring == RING_ENC) shadow_enc_base[63:32] = data;
      2: if (idle) shadow_size[ring] = data[3:0];
      3: begin
        if (idle) begin
          shadow_prod[ring] = value;
        end else if (enabled && ring != RING_CPL) begin
          count = value - shadow_cons[ring];
          if (shadow_prod[ring] - shadow_cons[ring] <= count &&
              32'(count) <= (32'd1 << shadow_size[ring]))
            shadow_prod[ring] = value;
          else error_set |= ERROR_DOORBELL;
        end
      end
      default: begin
        if (idle) begin
          shadow_cons[ring] = value;
        end else if (enabled && ring == RING_CPL) begin
          if (16'(value - shadow_cons[ring]) <= 16'(shadow_prod[ring] - shadow_cons[ring]))
            shadow_cons[ring] = value;
          else error_set |= ERROR_DOORBELL;
        end
      end
    endcase
  endtask

  function automatic bit shadow_irq();
    return (shadow_irq_enable[0] && shadow_cpl_set()) ||
        (shadow_irq_enable[1] && (shadow_error & ~shadow_error_open) != 0);
  endfunction

  // irq is fixed unless the only enabled cause left is an error bit in doubt
  function automatic bit shadow_irq_decided();
    return shadow_irq() || !shadow_irq_enable[1] || shadow_error_open == 0;
  endfunction

  always @(posedge clk) begin
    bit [5:0] error_set;
    bit [5:0] error_clear;
    bit timer_clear;
    bit [15:0] pending;
    bit strobe;
    if (started) begin
      if (irq_expect_armed) begin
        irq_checked++;
        if (irq !== irq_expect)
          fail($sformatf("irq %0d, expected %0d from the register state of the cycle before",
                         irq, irq_expect));
      end else if (total_cycles >= 2) begin
        irq_open++;
      end
    end
    if (!started) begin
      irq_expect_armed = 1'b0;
    end else if (rst || in_reset) begin
      // Cycle a runs on the state of the cycles before it, and what it changes is cleared by
      // the reset at the end of cycle a + 1, so only the state on cycle a reaches irq. irq is
      // low on every cycle after one in reset.
      irq_expect = in_reset ? 1'b0 : shadow_irq();
      irq_expect_armed = total_cycles >= 1 && (in_reset || shadow_irq_decided());
      if (in_reset) shadow_reset();
      // the peers drop their valids while rst is high, and a stray presented on the last
      // cycle in reset waits for the first cycle after it
      if (rst) begin
        stray_read_presented = 1'b0;
        stray_write_presented = 1'b0;
      end
      shadow_strobe = symbol_strobe && !rst;
    end else begin
      // a descriptor read holds its ring busy and a completion slot from its address's first
      // cycle on the port, the cycle after its issue
      if (m_axi_arvalid && !(port_ar_prev_valid && !port_ar_prev_accepted)) begin
        port_ar_first = cyc;
        if (m_axi_arlen == 8'd3 || shadow_in_enc_ring(m_axi_araddr)) begin
          check_halted_read(m_axi_arlen == 8'd3 ? RING_DEC : RING_ENC, cyc - 1);
          halt_desc_first = cyc;
          shadow_busy[m_axi_arlen == 8'd3 ? RING_DEC : RING_ENC]++;
          shadow_busy[RING_CPL]++;
        end
      end
      port_ar_prev_valid = m_axi_arvalid;
      port_ar_prev_accepted = m_axi_arvalid && m_axi_arready;

      // interrupt on the next cycle, from the state on this one
      irq_expect = shadow_irq();
      irq_expect_armed = shadow_irq_decided();

      // the slave answers exactly the writes and reads it performed
      if (s_axil_bvalid !== slave_b_owed)
        fail($sformatf("s_axil_bvalid %0d with %0d write responses owed", s_axil_bvalid,
                       slave_b_owed));
      if (s_axil_rvalid !== slave_r_owed)
        fail($sformatf("s_axil_rvalid %0d with %0d read responses owed", s_axil_rvalid,
                       slave_r_owed));

      error_set = '0;
      error_clear = '0;
      timer_clear = 1'b0;
      pending = shadow_prod[RING_CPL] - shadow_cons[RING_CPL];
      strobe = shadow_strobe;
      shadow_strobe = symbol_strobe;

      // register write and read performed on this cycle
      if (slave_aw_full && slave_w_full && !slave_b_owed) begin
        shadow_write(slave_aw_addr, slave_w_data, slave_w_strb, error_set, error_clear,
                     timer_clear);
        slave_aw_full = 1'b0;
        slave_w_full = 1'b0;
        slave_b_owed = 1'b1;
      end
      if (slave_ar_full && !slave_r_owed) begin
        slave_ar_full = 1'b0;
        slave_r_owed = 1'b1;
        slave_read_cycle = cyc;
        slave_read_error_open = shadow_error_open != 0;
        slave_read_error_known = (shadow_error & ~shadow_error_open) != 0;
      end

      // coalescing timer
      if (pending == 0 || timer_clear) shadow_timer = '0;
      else if (strobe && shadow_timer != 16'(IRQ_TIMER_MAX)) shadow_timer++;

      // a record's write response, taken on the cycle after its handshake
      if (shadow_b_taken) begin
        shadow_prod[RING_CPL]++;
        shadow_busy[RING_CPL]--;
        if (shadow_b_resp != 2'b00) error_set |= ERROR_RECORD_WRITE;
      end
      shadow_b_taken = 1'b0;

      // descriptor reads retire on the second cycle after their last beat's handshake
      while (shadow_retire.size() != 0 && shadow_retire[0].due <= cyc) begin
        retire_t done;
        done = shadow_retire.pop_front();
        shadow_busy[done.ring]--;
        if (shadow_halt[done.ring] >= 0 && done.issue < shadow_halt[done.ring]) begin
          shadow_busy[RING_CPL]--;
        end else if (done.error) begin
          shadow_busy[RING_CPL]--;
          shadow_halt[done.ring] = cyc;
          halt_effect[done.ring] = cyc;
          halt_cleared[done.ring] = 1'b0;
          halt_restart[done.ring] = -1;
          halt_windows[done.ring]++;
          if (halt_read_due(done.ring)) halt_windows_due++;
          error_set |= done.ring == RING_DEC ? ERROR_DEC_FETCH : ERROR_ENC_FETCH;
        end else begin
          shadow_cons[done.ring]++;
        end
      end

      // W1C, where a new error of the same bit wins
      shadow_error = (shadow_error & ~error_clear) | error_set;
      shadow_error_open &= ~(error_clear & ~error_set);

      // A beat that does not fit its buffer sets LLR_OVERFLOW two cycles after its handshake
      // only if its occasion was stored, and it wins over a W1C write on that cycle.
      while (shadow_overflow_due.size() != 0 && shadow_overflow_due[0] <= cyc) begin
        void'(shadow_overflow_due.pop_front());
        if ((shadow_error & ~shadow_error_open & ERROR_LLR_OVERFLOW) == 0) begin
          shadow_error_open |= ERROR_LLR_OVERFLOW;
          shadow_open_cycle = cyc;
        end
      end

      // register port handshakes
      if (s_axil_awvalid && s_axil_awready) begin
        slave_aw_full = 1'b1;
        slave_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        slave_w_full = 1'b1;
        slave_w_data = s_axil_wdata;
        slave_w_strb = s_axil_wstrb;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        slave_ar_full = 1'b1;
        slave_ar_addr = s_axil_araddr;
      end
      if (s_axil_bvalid && s_axil_bready) slave_b_owed = 1'b0;
      if (s_axil_rvalid && s_axil_rready) begin
        slave_r_owed = 1'b0;
        // a read of ERROR, or of IRQ_STATUS while LLR_OVERFLOW is the only error bit in
        // doubt, settles that bit, unless it was opened or written since the read cycle
        if (s_axil_rresp == 2'b00 && slave_read_error_open && shadow_error_open != 0 &&
            shadow_open_cycle < slave_read_cycle && shadow_error_write_cycle < slave_read_cycle)
        begin
          if ({slave_ar_addr[11:2], 2'b00} == REG_ERROR) begin
            shadow_error = (shadow_error & ~shadow_error_open) |
                (s_axil_rdata[5:0] & shadow_error_open);
            shadow_error_open = '0;
          end else if ({slave_ar_addr[11:2], 2'b00} == REG_IRQ_STATUS &&
                       !slave_read_error_known) begin
            shadow_error = (shadow_error & ~shadow_error_open) |
                (s_axil_rdata[1] ? shadow_error_open : 6'd0);
            shadow_error_open = '0;
          end
        end
      end

      // m_axi reads, from address handshake to last beat
      if (m_axi_arvalid && m_axi_arready) begin
        port_read_t read;
        read.beats = int'(m_axi_arlen) + 1;
        read.ring = m_axi_arlen == 8'd3 ? RING_DEC :
            shadow_in_enc_ring(m_axi_araddr) ? RING_ENC : RING_PAYLOAD;
        read.issue = port_ar_first - 1;
        port_reads.push_back(read);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (port_reads.size() == 0) begin
          if (!stray_read_presented) fail("m_axi read beat with no read outstanding");
          stray_read_presented = 1'b0;
        end else begin
          bit error;
          error = port_read_error || m_axi_rresp != 2'b00;
          if (m_axi_rid != 4'd0 && !response_ids)
            fail($sformatf("m_axi read beat with ID %0d", m_axi_rid));
          if (m_axi_rlast != (port_read_beat == port_reads[0].beats - 1))
            fail($sformatf("m_axi rlast %0d on beat %0d of %0d", m_axi_rlast, port_read_beat,
                           port_reads[0].beats));
          if (port_read_beat == port_reads[0].beats - 1) begin
            port_read_t read;
            read = port_reads.pop_front();
            if (read.ring != RING_PAYLOAD) begin
              retire_t done;
              done.due = cyc + 2;
              done.ring = read.ring;
              done.error = error;
              done.issue = read.issue;
              shadow_retire.push_back(done);
            end
            port_read_beat = 0;
            port_read_error = 1'b0;
          end else begin
            port_read_beat++;
            port_read_error = error;
          end
        end
      end

      // m_axi writes, from the last W beat to the response
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) port_writes_done++;
      if (m_axi_bvalid && m_axi_bready) begin
        if (port_writes_done == 0) begin
          if (!stray_write_presented) fail("m_axi write response with no write outstanding");
          stray_write_presented = 1'b0;
        end else begin
          if (m_axi_bid != 4'd0 && !response_ids)
            fail($sformatf("m_axi write response with ID %0d", m_axi_bid));
          port_writes_done--;
          shadow_b_taken = 1'b1;
          shadow_b_resp = m_axi_bresp;
        end
      end

      // LLR beats past the end of a buffer
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        if (port_occasion_beat == OCCASION_BEATS) shadow_overflow_due.push_back(cyc + 2);
        port_occasion_beat = s_axis_llr_tlast ? 0 : port_occasion_beat + 1;
      end
    end
  end

  // the former modulator's draw, kept so that the LLR stream's random sequence is unchanged
  always @(negedge clk) if (!rst) void'(rng_stream.chance(llr_percent));

  // register master
  task automatic axil_idle();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_wstrb = 4'hF;
  endtask

  // The slave takes address, data and read address into holding registers whose readies
  // come from their empty flags, so with this master's one access at a time each ready is
  // high on every cycle outside reset until its handshake. A write is performed on the cycle
  // after its later handshake and a read on the cycle after its handshake, and each response
  // rises on the cycle after that (AXI4-Lite slave).
  localparam longint AXIL_RESPONSE_DELAY = 2;

  task automatic axil_write(input bit [11:0] address, input bit [31:0] data,
                            output bit [1:0] resp, input bit [3:0] strobes = 4'hF);
    int waited = 0;
    int data_delay = rng_axil.chance(axil_percent) ? 0 : rng_axil.range(1, 3);
    int address_delay = 0;
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    longint now;
    longint handshake = -1;
    longint response = -1;
    bit reset_now;
    if (axil_order != 0 && rng_axil.chance(50)) begin
      address_delay = rng_axil.range(1, 3);
      data_delay = 0;
    end
    case (address)
      12'h060: enc_ring_base[31:0] = {data[31:6], 6'd0};
      12'h064: enc_ring_base[63:32] = data;
      12'h068: enc_ring_size_log = int'(data[3:0]);
      default: ;
    endcase
    @(negedge clk);
    s_axil_awaddr = address;
    s_axil_wdata = data;
    s_axil_wstrb = strobes;
    s_axil_awvalid = address_delay == 0;
    s_axil_wvalid = data_delay == 0;
    forever begin
      now = cyc;
      reset_now = in_reset;
      @(posedge clk);
      if (!reset_now && !address_done && !s_axil_awready)
        fail($sformatf("awready low on cycle %0d with the address holding register empty", now));
      if (!reset_now && !data_done && !s_axil_wready)
        fail($sformatf("wready low on cycle %0d with the data holding register empty", now));
      if (s_axil_awvalid && s_axil_awready) begin
        address_done = 1'b1;
        handshake = now;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_done = 1'b1;
        if (now > handshake) handshake = now;
      end
      if (address_done && data_done) break;
      if (++waited > 10000) begin
        fail($sformatf("register write %h never accepted", address));
        break;
      end
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      else if (waited >= address_delay) s_axil_awvalid = 1'b1;
      if (data_done) s_axil_wvalid = 1'b0;
      else if (waited >= data_delay) s_axil_wvalid = 1'b1;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    waited = 0;
    forever begin
      s_axil_bready = rng_axil.chance(axil_percent);
      now = cyc;
      @(posedge clk);
      if (s_axil_bvalid && response < 0) response = now;
      if (s_axil_bvalid && s_axil_bready) break;
      if (++waited > 10000) begin
        fail($sformatf("register write %h got no response", address));
        break;
      end
      @(negedge clk);
    end
    if (response != handshake + AXIL_RESPONSE_DELAY)
      fail($sformatf("register write %h: bvalid rose on cycle %0d, its handshake was on %0d",
                     address, response, handshake));
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  logic irq_at_response;
  bit [1:0] irq_enable_written;

  task automatic axil_read(input bit [11:0] address, output bit [31:0] data,
                           output bit [1:0] resp);
    int waited = 0;
    longint now;
    longint handshake = -1;
    longint response = -1;
    bit reset_now;
    @(negedge clk);
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    forever begin
      now = cyc;
      reset_now = in_reset;
      @(posedge clk);
      if (s_axil_arready) break;
      if (!reset_now)
        fail($sformatf("arready low on cycle %0d with the read address holding register empty",
                       now));
      if (++waited > 10000) begin
        fail($sformatf("register read %h never accepted", address));
        break;
      end
      @(negedge clk);
    end
    handshake = now;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    waited = 0;
    forever begin
      s_axil_rready = rng_axil.chance(axil_percent);
      now = cyc;
      @(posedge clk);
      if (s_axil_rvalid && response < 0) begin
        response = now;
        irq_at_response = irq;
      end
      if (s_axil_rvalid && s_axil_rready) break;
      if (++waited > 10000) begin
        fail($sformatf("register read %h got no data", address));
        break;
      end
      @(negedge clk);
    end
    if (response != handshake + AXIL_RESPONSE_DELAY)
      fail($sformatf("register read %h: rvalid rose on cycle %0d, its handshake was on %0d",
                     address, response, handshake));
    data = s_axil_rdata;
    resp = s_axil_rresp;
    // irq is high on the cycle after one with a bit set in both IRQ_STATUS and IRQ_ENABLE,
    // and the read returns IRQ_STATUS of its read cycle with rvalid on the cycle after
    if (address == REG_IRQ_STATUS && resp == 2'b00 &&
        irq_at_response !== ((data[1:0] & irq_enable_written) != 2'b00))
      fail($sformatf("irq %0d on the cycle after a read cycle with IRQ_STATUS %h, IRQ_ENABLE %h",
                     irq_at_response, data, irq_enable_written));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic reg_write(bit [11:0] address, bit [31:0] data);
    bit [1:0] resp;
    axil_write(address, data, resp);
    if (resp != 2'b00) fail($sformatf("register write %h = %h got response %0d", address, data,
                                      resp));
  endtask

  // A strobe added while the case runs, in cycle order behind the strobes already driven.
  task automatic add_strobe(longint cycle, bit [31:0] slot);
    int i = timer_index;
    while (i < timer_cycle.size() && (timer_phase[i] < phase ||
           (timer_phase[i] == phase && timer_cycle[i] <= cycle)))
      i++;
    timer_phase.insert(i, phase);
    timer_cycle.insert(i, cycle);
    timer_slot.insert(i, {32'd0, slot});
  endtask

  // With the modulator holding the stream, wait for the last beat of job tag on the port, let
  // the modulator take it delay cycles later, and add a strobe that the block takes offset
  // cycles from that cycle, so that a record produced around the last beat meets a strobe on
  // a cycle chosen by the case.
  task automatic release_last_beat(int tag, longint delay, longint offset, bit [31:0] slot);
    longint limit = cyc + 400000;
    longint at;
    if (!enc_hold) fail("release of a last beat without a held stream");
    forever begin
      @(negedge clk);
      if (m_axis_enc_tvalid && m_axis_enc_tlast && m_axis_enc_tuser == 16'(tag)) break;
      if (cyc > limit) begin
        fail($sformatf("job %h never presented its last beat", tag));
        return;
      end
    end
    at = cyc + delay;
    if (at + offset - STROBE_DELAY <= cyc) fail("strobe of a released last beat in the past");
    add_strobe(at + offset - STROBE_DELAY, slot);
    while (cyc < at - 1) @(negedge clk);
    @(posedge clk);
    enc_hold = 1'b0;
    @(posedge clk);
    if (!(m_axis_enc_tvalid && m_axis_enc_tready && m_axis_enc_tlast))
      fail($sformatf("last beat of job %h not taken on cycle %0d", tag, at));
  endtask

  // a read performed on the given read cycle, so with its address handshake on the cycle before
  task automatic read_on_cycle(longint at, bit [11:0] address, output bit [31:0] data);
    int waited = 0;
    @(negedge clk);
    if (cyc > at - 1)
      fail($sformatf("read of %h for read cycle %0d reached on cycle %0d", address, at, cyc));
    while (cyc < at - 1) @(negedge clk);
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    @(posedge clk);
    if (!s_axil_arready) fail($sformatf("read of %h not accepted on cycle %0d", address, at - 1));
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_rvalid) break;
      if (++waited > 10000) begin
        fail($sformatf("register read %h got no data", address));
        break;
      end
    end
    if (waited != 1)
      fail($sformatf("read of %h: rvalid %0d cycles after the handshake, expected %0d", address,
                     waited + 1, AXIL_RESPONSE_DELAY));
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00) fail($sformatf("register read %h got response %0d", address,
                                              s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // a write performed on the given write cycle, so with both handshakes on the cycle before
  task automatic write_on_cycle(longint at, bit [11:0] address, bit [31:0] data);
    int waited = 0;
    @(negedge clk);
    if (cyc > at - 1)
      fail($sformatf("write of %h for write cycle %0d reached on cycle %0d", address, at, cyc));
    while (cyc < at - 1) @(negedge clk);
    s_axil_awaddr = address;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    @(posedge clk);
    if (!s_axil_awready || !s_axil_wready)
      fail($sformatf("write of %h not accepted on cycle %0d", address, at - 1));
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_bvalid) break;
      if (++waited > 10000) begin
        fail($sformatf("register write %h got no response", address));
        break;
      end
    end
    if (waited != 1)
      fail($sformatf("write of %h: bvalid %0d cycles after the handshakes, expected %0d", address,
                     waited + 1, AXIL_RESPONSE_DELAY));
    if (s_axil_bresp != 2'b00) fail($sformatf("register write %h got response %0d", address,
                                              s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(address, data, resp);
    if (resp != 2'b00) fail($sformatf("register read %h got response %0d", address, resp));
  endtask

  // scoreboard
  bit [511:0] expected_record[$];
  int expected_phase[$];
  int consumed[int];
  int cpl_consumer;
  longint first_tick;
  longint last_done;
  longint worst_write_lag;
  longint done_cycles[$];

  function automatic string record_text(bit [511:0] record);
    return $sformatf(
        "status %0d tag %h engine %0d rnti %0d crc_ok %0d metric %0d tick %0d pred %0d obs %0d done_slot %0d payload %h",
        record[3:0], record[31:16], record[9:8], record[7:6], record[5], record[43:32],
        record[95:64], record[127:96], record[159:128], record[191:160], record[447:256]);
  endfunction

  function automatic int expected_at(int in_phase, int index);
    int seen = 0;
    for (int i = 0; i < expected_record.size(); i++)
    if (expected_phase[i] == in_phase) begin
      if (seen == index) return i;
      seen++;
    end
    return -1;
  endfunction

  function automatic int expected_count(int in_phase);
    int count = 0;
    foreach (expected_phase[i]) if (expected_phase[i] == in_phase) count++;
    return count;
  endfunction

  task automatic check_record(int index, bit [511:0] record);
    int slot = expected_at(phase, index);
    bit [3:0] status = record[3:0];
    if (slot < 0) begin
      fail($sformatf("unexpected record %0d: %s", index, record_text(record)));
      return;
    end
    if (record != expected_record[slot]) begin
      for (int w = 0; w < 16; w++)
      if (record[32*w+:32] != expected_record[slot][32*w+:32]) begin
        fail($sformatf("record %0d word %0d got %h expected %h", index, w, record[32*w+:32],
                       expected_record[slot][32*w+:32]));
        break;
      end
      $display("  got      %s", record_text(record));
      $display("  expected %s", record_text(expected_record[slot]));
    end
    if (status == 0 || status == 1 || status == 6 || status == 7) begin
      longint tick = tick_cycle(phase, 64'(record[95:64]));
      longint done = tick + 64'(record[159:128]);
      if (record[159:128] != record[127:96])
        fail($sformatf("record %0d observed %0d differs from predicted %0d", index,
                       record[159:128], record[127:96]));
      if (tick >= 0) begin
        if (first_tick < 0 || tick < first_tick) first_tick = tick;
        if (done > last_done) last_done = done;
        done_cycles.push_back(done);
        if (index < record_write_cycle.size()) begin
          if (record_write_cycle[index] < done)
            fail($sformatf("record %0d written on cycle %0d before its completion %0d", index,
                           record_write_cycle[index], done));
          else if (record_write_cycle[index] - done > worst_write_lag)
            worst_write_lag = record_write_cycle[index] - done;
        end
      end
    end
  endtask

  // interrupt service: errors first, then every record up to the producer index
  task automatic service();
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] producer;
    reg_read(REG_IRQ_STATUS, status);
    if (status[1]) begin
      reg_read(REG_ERROR, value);
      seen_errors |= value;
      if ((value & ~allowed_errors) != 0) fail($sformatf("ERROR register %h", value));
      if ((value & ERROR_TIMING) != 0) fail("TIMING error: a completion missed its prediction");
      reg_write(REG_ERROR, value);
    end
    reg_read(REG_CPL_PROD, producer);
    while (16'(cpl_consumer) != producer[15:0]) begin
      longint unsigned address = cpl_base + 64 * (longint'(cpl_consumer) % (1 << cpl_size_log));
      bit [511:0] block = mem.read_block(address);
      if (!consumed.exists(phase)) consumed[phase] = 0;
      if (block[4]) begin
        check_encode_record(block);
      end else begin
        check_record(consumed[phase], mem.read_block(address));
        consumed[phase]++;
      end
      cpl_consumer = (cpl_consumer + 1) % 65536;
    end
    reg_write(REG_CPL_CONS, 32'(cpl_consumer));
  endtask

  task automatic consume(int count, longint timeout);
    longint limit = cyc + timeout;
    if (!consumed.exists(phase)) consumed[phase] = 0;
    while (consumed[phase] < count) begin
      while (!irq && cyc < limit) @(posedge clk);
      if (cyc >= limit) begin
        fail($sformatf("%0d of %0d records after %0d cycles", consumed[phase], count, timeout));
        return;
      end
      service();
    end
  endtask

  task automatic poll(bit [11:0] address, bit [31:0] expect_value, bit [31:0] mask,
                      longint timeout);
    bit [31:0] value;
    longint limit = cyc + timeout;
    do begin
      reg_read(address, value);
    end while ((value & mask) != expect_value && cyc < limit);
    if ((value & mask) != expect_value)
      fail($sformatf("register %h reads %h, expected %h under mask %h", address, value,
                     expect_value, mask));
  endtask

  // completion interval of back-to-back decodes, with the record channel never stalled
  task automatic measure_interval(int jobs, longint target);
    longint sorted[$];
    longint worst = -1;
    sorted = done_cycles;
    sorted.sort();
    if (awready_percent != 100 || wready_percent != 100 || bvalid_percent != 100)
      fail("the interval is measured with the record channel stalled");
    if (sorted.size() < jobs) begin
      fail($sformatf("%0d completions to measure, %0d needed", sorted.size(), jobs));
      return;
    end
    for (int i = 1; i < sorted.size(); i++)
    if (sorted[i] - sorted[i-1] > worst) worst = sorted[i] - sorted[i-1];
    $display("tb_top measure: %0d decodes, longest interval between consecutive completions %0d cycles (target %0d), worst record write %0d cycles after completion",
             sorted.size(), worst, target, worst_write_lag);
    if (worst > target) fail("completion interval over its cycle target");
  endtask

  // traffic that a reset in mid-traffic must hit: with reset_in_write a record write between
  // its first and last W beat, otherwise reads, an occasion and, with reset_in_stream, an
  // encode job
  function automatic bit traffic_in_flight();
    if (cfg.get("reset_in_write", 0) != 0) return write_beat != 0;
    return reads_outstanding != 0 && occasion_beat != 0 &&
        (cfg.get("reset_in_stream", 0) == 0 || enc_beat != 0);
  endfunction

  task automatic do_reset(int cycles, bit aligned = 1'b0);
    if (!aligned) @(posedge clk);
    $display("tb_top reset at cycle %0d: %0d reads and %0d writes outstanding, beat %0d of an occasion, beat %0d of an encode job",
             cyc, reads_outstanding, writes_outstanding, occasion_beat, enc_beat);
    if (cfg.get("reset_in_traffic", 0) != 0 && (reads_outstanding == 0 || occasion_beat == 0))
      fail("reset did not hit a read and an occasion in flight");
    if (cfg.get("reset_in_write", 0) != 0 && write_beat == 0)
      fail("reset did not hit a record write between its W beats");
    reset_length = cycles;
    if (aligned) rst = 1'b1;
    else #0.5 rst = 1'b1;
    axil_idle();
    repeat (cycles) @(posedge clk);
    phase++;
    cpl_consumer = 0;
    ctrl_written = 3'd0;
    irq_enable_written = 2'd0;
    record_write_cycle.delete();
    done_cycles.delete();
    #0.5 rst = 1'b0;
  endtask

  // case files
  task automatic load_case();
    int fd;
    int phase_value;
    int seq;
    longint cycle;
    longint unsigned slot;
    int beats;
    string tag;
    bit [95:0] beat;
    bit [31:0] words[16];
    bit [511:0] record;
    cfg = new({case_dir, "/cfg.txt"});

    fd = $fopen({case_dir, "/timer.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: no timer.txt in %s", case_dir);
    while ($fscanf(fd, "%d %d %d", phase_value, cycle, slot) == 3) begin
      timer_phase.push_back(phase_value);
      timer_cycle.push_back(cycle);
      timer_slot.push_back(slot);
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/stream.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: no stream.txt in %s", case_dir);
    while ($fscanf(fd, "%s %d %d %d %d", tag, phase_value, seq, cycle, beats) == 5) begin
      occasion_phase.push_back(phase_value);
      occasion_seq.push_back(seq);
      occasion_present.push_back(cycle);
      occasion_beats.push_back(beats);
      occasion_first.push_back(stream_beats.size());
      for (int i = 0; i < beats; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_top: stream.txt ends inside an occasion");
        stream_beats.push_back(beat);
      end
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: no expect.txt in %s", case_dir);
    while ($fscanf(fd, "%d", phase_value) == 1) begin
      for (int w = 0; w < 16; w++)
      if ($fscanf(fd, "%h", words[w]) != 1) $fatal(1, "tb_top: short line in expect.txt");
      for (int w = 0; w < 16; w++) record[32*w+:32] = words[w];
      expected_phase.push_back(phase_value);
      expected_record.push_back(record);
    end
    $fclose(fd);
  endtask

  task automatic run_firmware();
    int fd;
    string command;
    bit [31:0] address;
    bit [31:0] data;
    bit [31:0] mask;
    bit [31:0] value;
    bit [1:0] resp;
    longint count;
    longint timeout;
    bit [31:0] words[16];
    string text;
    fd = $fopen({case_dir, "/fw.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: no fw.txt in %s", case_dir);
    while ($fscanf(fd, "%s", command) == 1) begin
      case (command)
        "W": begin
          void'($fscanf(fd, "%h %h", address, data));
          reg_write(address[11:0], data);
          // firmware collects records from the completion ring it last programmed, from the
          // consumer index it last wrote while the ring was disabled
          case (address[11:0])
            REG_CPL_BASE_LO: cpl_base[31:0] = data & 32'hffff_ffc0;
            REG_CPL_BASE_HI: cpl_base[63:32] = data;
            REG_CPL_SIZE: cpl_size_log = int'(data[3:0]);
            REG_CPL_CONS: if (!ctrl_written[2]) cpl_consumer = int'(data[15:0]);
            REG_CTRL: ctrl_written = data[2:0];
            REG_IRQ_ENABLE: irq_enable_written = data[1:0];
            default: ;
          endcase
        end
        "B": begin
          void'($fscanf(fd, "%h %h %d", address, data, count));
          axil_write(address[11:0], data, resp);
          if (resp != 2'(count))
            fail($sformatf("register write %h got response %0d, expected %0d", address, resp,
                           count));
        end
        "U": begin
          void'($fscanf(fd, "%h %h %h %d", address, data, mask, count));
          axil_write(address[11:0], data, resp, mask[3:0]);
          if (resp != 2'(count))
            fail($sformatf("register write %h strobes %h got response %0d, expected %0d", address,
                           mask[3:0], resp, count));
        end
        "A": begin
          void'($fscanf(fd, "%h %h %h %d", address, data, mask, count));
          axil_read(address[11:0], value, resp);
          if (resp != 2'(count) || (value & mask) != data)
            fail($sformatf("register read %h got %h response %0d, expected %h response %0d",
                           address, value, resp, data, count));
        end
        "R": begin
          void'($fscanf(fd, "%h %h %h", address, data, mask));
          reg_read(address[11:0], value);
          if ((value & mask) != data)
            fail($sformatf("register %h reads %h, expected %h under mask %h", address, value, data,
                           mask));
        end
        "Z": begin
          void'($fscanf(fd, "%d %h %h %h", count, address, data, mask));
          read_on_cycle(count, address[11:0], value);
          if ((value & mask) != data)
            fail($sformatf("register %h read on cycle %0d gives %h, expected %h under mask %h",
                           address, count, value, data, mask));
        end
        "D": begin
          void'($fscanf(fd, "%d %h %h", count, address, data));
          write_on_cycle(count, address[11:0], data);
        end
        "F": begin
          // a write and a read of one register on chosen write and read cycles, side by side
          void'($fscanf(fd, "%d %h %h %d %h", count, address, data, timeout, mask));
          fork
            write_on_cycle(count, address[11:0], data);
            read_on_cycle(timeout, address[11:0], value);
          join
          if (value != mask)
            fail($sformatf("register %h read on cycle %0d beside a write on %0d gives %h, expected %h",
                           address, timeout, count, value, mask));
        end
        "P": begin
          void'($fscanf(fd, "%h %h %h %d", address, data, mask, timeout));
          poll(address[11:0], data, mask, timeout);
        end
        "M": begin
          void'($fscanf(fd, "%h", address));
          for (int w = 0; w < 16; w++) void'($fscanf(fd, "%h", words[w]));
          for (int w = 0; w < 16; w++) mem.write_word(longint'(address) + 4 * w, words[w]);
        end
        "T": begin
          void'($fscanf(fd, "%d", count));
          while (cyc < count) @(posedge clk);
        end
        "C": begin
          void'($fscanf(fd, "%d %d", count, timeout));
          consume(int'(count), timeout);
        end
        "J": begin
          void'($fscanf(fd, "%s %h %d", text, address, count));
          if (text == "h") begin
            hold_read_address.push_back(longint'(address));
            hold_read_cycle.push_back(count);
          end else if (text == "a") begin
            hold_write_address.push_back(longint'(address));
            hold_write_cycle.push_back(count);
          end else if (text == "b") begin
            // SLVERR or DECERR on one beat of the read, given as beat and response
            void'($fscanf(fd, "%d", timeout));
            inject_beat_address.push_back(longint'(address));
            inject_beat_index.push_back(int'(count));
            inject_beat_resp.push_back(2'(timeout));
          end else if (text == "r") begin
            inject_read_address.push_back(longint'(address));
            inject_read_resp.push_back(2'(count));
          end else begin
            inject_write_address.push_back(longint'(address));
            inject_write_resp.push_back(2'(count));
          end
        end
        "O": begin
          // a read beat (r) or a write response (b) with the given response, presented once
          // no transaction of its kind is outstanding, and accepted within the time-out
          void'($fscanf(fd, "%s %d %d", text, count, timeout));
          value = 32'(stray_taken);
          if (text == "r") begin
            stray_read_resp = 2'(count);
            stray_read = 1'b1;
          end else begin
            stray_write_resp = 2'(count);
            stray_write = 1'b1;
          end
          timeout += cyc;
          while (stray_taken == int'(value) && cyc < timeout) @(posedge clk);
          if (stray_taken == int'(value)) fail($sformatf("stray %s response never accepted", text));
          else $display("tb_top stray %s response %0d accepted by cycle %0d", text, count, cyc);
        end
        "X": begin
          void'($fscanf(fd, "%d", count));
          do_reset(int'(count));
        end
        "Y": begin
          // reset on the first cycle from address to data on which reads, an occasion and,
          // where the case asks for it, an encode job are all in flight
          void'($fscanf(fd, "%d %d %d", address, data, count));
          while (cyc < longint'(address)) @(posedge clk);
          forever begin
            @(posedge clk);
            #0.5;
            if (traffic_in_flight() || cyc >= longint'(data)) break;
          end
          do_reset(int'(count), 1'b1);
        end
        "S": begin
          void'($fscanf(fd, "%s", text));
          $display("tb_top step %s at cycle %0d", text, cyc);
        end
        "K": begin
          void'($fscanf(fd, "%d", count));
          if (first_tick < 0) begin
            fail("no completion to measure");
          end else begin
            $display("tb_top measure: %0d cycles from the first start to the last completion (target %0d)",
                     last_done - first_tick, count);
            if (last_done - first_tick > count) fail("blind search over its cycle target");
          end
        end
        "I": begin
          void'($fscanf(fd, "%d %d", count, timeout));
          measure_interval(int'(count), timeout);
        end
        "H": begin
          void'($fscanf(fd, "%d", count));
          enc_hold = count != 0;
        end
        "N": begin
          void'($fscanf(fd, "%h %d %d %d", address, count, timeout, data));
          release_last_beat(int'(address), count, timeout, data);
        end
        "L": begin
          // last beat of an occasion of this phase on the given cycle
          void'($fscanf(fd, "%d %d", address, count));
          if (!last_beat_cycle.exists({32'(phase), address}))
            fail($sformatf("occasion %0d: last beat not accepted", address));
          else if (last_beat_cycle[{32'(phase), address}] != count)
            fail($sformatf("occasion %0d: last beat accepted on cycle %0d, expected %0d", address,
                           last_beat_cycle[{32'(phase), address}], count));
        end
        "E": begin
          void'($fscanf(fd, "%d %d", count, timeout));
          consume_encode(int'(count), timeout);
        end
        "G": begin
          void'($fscanf(fd, "%h %d %d", address, count, timeout));
          measure_encode(int'(address), int'(count), timeout);
        end
        "V": begin
          void'($fscanf(fd, "%d %d", count, timeout));
          timeout += cyc;
          while (longint'(enc_beat) < count && cyc < timeout) @(posedge clk);
          if (longint'(enc_beat) < count) fail($sformatf("no encode job reached beat %0d", count));
        end
        "Q": begin
          finish_encode();
`ifndef TB_GATES
          if (u_dut.u_fsl_top_ring_chk.unfinished_jobs() != 0)
            fail("a delivered job has no record, or a record is not written and answered");
`endif
          if (consumed.exists(phase) ? consumed[phase] != expected_count(phase) :
              expected_count(phase) != 0)
            fail($sformatf("%0d records consumed, %0d expected",
                           consumed.exists(phase) ? consumed[phase] : 0, expected_count(phase)));
          return;
        end
        default: $fatal(1, "tb_top: unknown firmware command %s", command);
      endcase
    end
    fail("fw.txt ended without Q");
  endtask

  // encoder stream: expected beats, modulator, payload reads and encode records
  int enc_job_phase[$];
  int enc_job_tag[$];
  int enc_job_beats[$];
  int enc_job_first[$];
  bit [63:0] enc_beats[$];
  int enc_job_index;
  int enc_beat;
  bit enc_cases;
  int enc_ready_percent;
  bit enc_hold;
  TbRandom rng_enc;
  bit enc_stalled;
  bit [80:0] enc_stalled_beat;
  bit enc_request_open;
  bit enc_reset_seen;
  longint enc_first_cycle[int];
  longint enc_last_cycle[int];
  longint enc_request_cycle[longint unsigned];
  // first cycle of the address presented on the cycle before each payload read's, or -1
  longint enc_request_behind[longint unsigned];
  bit ar_prev_valid;
  bit ar_prev_accepted;
  longint ar_prev_first;
  longint ar_first;
  bit [63:0] enc_captured[int][$];
  longint desc_last_first;

  bit [511:0] enc_expect_record[$];
  int enc_expect_phase[$];
  bit enc_expect_taken[$];
  longint unsigned enc_expect_address[$];
  longint enc_expect_latest[$];
  int enc_consumed[int];

  int loop_phase[$];
  int loop_seq[$];
  int loop_tag[$];
  int loop_magnitude[$];
  int loop_offset[$];
  int loop_length[$];
  bit loop_filled[$];

  task automatic load_encode_case();
    int fd;
    int phase_value;
    int tag;
    int beats;
    int values[4];
    longint unsigned address;
    longint latest;
    string letter;
    bit [63:0] beat;
    bit [31:0] words[16];
    bit [511:0] record;
    enc_cases = cfg.get("encode", 0) != 0;
    enc_ready_percent = int'(cfg.get("enc_ready_percent", 100));
    rng_enc = new(int'(cfg.get("seed", 1)) * 5 + 5);
    enc_reset_seen = 1'b1;
    fd = $fopen({case_dir, "/enc_stream.txt"}, "r");
    if (fd == 0 && enc_cases) $fatal(1, "tb_top: no enc_stream.txt in %s", case_dir);
    if (fd != 0) begin
      while ($fscanf(fd, "%s %d %h %d", letter, phase_value, tag, beats) == 4) begin
        enc_job_phase.push_back(phase_value);
        enc_job_tag.push_back(tag);
        enc_job_beats.push_back(beats);
        enc_job_first.push_back(enc_beats.size());
        for (int i = 0; i < beats; i++) begin
          if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_top: enc_stream.txt ends inside a job");
          enc_beats.push_back(beat);
        end
      end
      $fclose(fd);
    end
    fd = $fopen({case_dir, "/enc_expect.txt"}, "r");
    if (fd == 0 && enc_cases) $fatal(1, "tb_top: no enc_expect.txt in %s", case_dir);
    if (fd != 0) begin
      while ($fscanf(fd, "%d %h %d", phase_value, address, latest) == 3) begin
        for (int w = 0; w < 16; w++)
        if ($fscanf(fd, "%h", words[w]) != 1) $fatal(1, "tb_top: short line in enc_expect.txt");
        for (int w = 0; w < 16; w++) record[32*w+:32] = words[w];
        enc_expect_phase.push_back(phase_value);
        enc_expect_taken.push_back(1'b0);
        enc_expect_address.push_back(address);
        enc_expect_latest.push_back(latest);
        enc_expect_record.push_back(record);
      end
      $fclose(fd);
    end
    fd = $fopen({case_dir, "/loop.txt"}, "r");
    if (fd == 0 && enc_cases) $fatal(1, "tb_top: no loop.txt in %s", case_dir);
    if (fd != 0) begin
      while ($fscanf(fd, "%d %d %h %d %d %d", phase_value, values[0], tag, values[1], values[2],
                     values[3]) == 6) begin
        loop_phase.push_back(phase_value);
        loop_seq.push_back(values[0]);
        loop_tag.push_back(tag);
        loop_magnitude.push_back(values[1]);
        loop_offset.push_back(values[2]);
        loop_length.push_back(values[3]);
        loop_filled.push_back(1'b0);
      end
      $fclose(fd);
    end
  endtask

  // a loopback occasion waits until its encode job has streamed
  function automatic bit loop_open(int index);
    foreach (loop_seq[i])
    if (loop_phase[i] == occasion_phase[index] && loop_seq[i] == occasion_seq[index] &&
        !loop_filled[i])
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic fill_loopback(int tag);
    foreach (loop_tag[i])
    if (loop_phase[i] == phase && loop_tag[i] == tag && !loop_filled[i]) begin
      int target = -1;
      for (int o = occasion_index; o < occasion_seq.size(); o++)
      if (occasion_phase[o] == phase && occasion_seq[o] == loop_seq[i]) begin
        target = o;
        break;
      end
      if (target < 0) begin
        fail($sformatf("no occasion %0d left for the loopback of tag %h", loop_seq[i], tag));
        continue;
      end
      for (int j = 0; j < loop_length[i]; j++) begin
        int position = loop_offset[i] + j;
        bit coded = enc_captured[tag][j/64][j%64];
        bit [5:0] llr = coded ? 6'(-loop_magnitude[i]) : 6'(loop_magnitude[i]);
        stream_beats[occasion_first[target]+position/16][6*(position%16)+:6] = llr;
      end
      loop_filled[i] = 1'b1;
    end
  endtask

  task automatic check_encode_beat();
    int tag;
    bit [63:0] expected;
    bit last;
    while (enc_job_index < enc_job_tag.size() && enc_job_phase[enc_job_index] < phase) begin
      enc_job_index++;
      enc_beat = 0;
    end
    if (enc_job_index >= enc_job_tag.size() || enc_job_phase[enc_job_index] != phase) begin
      fail($sformatf("unexpected m_axis_enc beat, tag %h data %h", m_axis_enc_tuser,
                     m_axis_enc_tdata));
      return;
    end
    tag = enc_job_tag[enc_job_index];
    expected = enc_beats[enc_job_first[enc_job_index]+enc_beat];
    last = enc_beat == enc_job_beats[enc_job_index] - 1;
    if (m_axis_enc_tuser != 16'(tag))
      fail($sformatf("m_axis_enc beat %0d of job %h carries tag %h", enc_beat, tag,
                     m_axis_enc_tuser));
    if (m_axis_enc_tdata != expected)
      fail($sformatf("m_axis_enc job %h beat %0d: got %h expected %h (differing bits %h)", tag,
                     enc_beat, m_axis_enc_tdata, expected, m_axis_enc_tdata ^ expected));
    if (m_axis_enc_tlast != last)
      fail($sformatf("m_axis_enc job %h beat %0d of %0d has tlast %0d", tag, enc_beat,
                     enc_job_beats[enc_job_index], m_axis_enc_tlast));
    enc_captured[tag].push_back(m_axis_enc_tdata);
    if (enc_beat == 0) enc_first_cycle[tag] = cyc;
    enc_beat++;
    if (last) begin
      enc_last_cycle[tag] = cyc;
      fill_loopback(tag);
      enc_job_index++;
      enc_beat = 0;
    end
  endtask

  // modulator
  always @(negedge clk) begin
    if (!started || rst) m_axis_enc_tready = 1'b0;
    else m_axis_enc_tready = !enc_hold && (cyc == 0 || rng_enc.chance(enc_ready_percent));
  end

  always @(posedge clk) begin
    if (rst) begin
      if (started && !enc_reset_seen && cfg.get("reset_in_stream", 0) != 0 && enc_beat == 0)
        fail("reset did not hit an encode job in mid-stream");
      enc_reset_seen = 1'b1;
      enc_stalled = 1'b0;
      enc_request_open = 1'b0;
      enc_request_cycle.delete();
      enc_request_behind.delete();
      ar_prev_valid = 1'b0;
      desc_last_first = -1000;
      enc_response_cycle.delete();
      enc_first_cycle.delete();
      enc_last_cycle.delete();
      enc_captured.delete();
    end else if (started) begin
      enc_reset_seen = 1'b0;
      if (m_axi_arvalid && m_axi_arlen == 8'd1 && !in_enc_ring(m_axi_araddr) &&
          !enc_request_open) begin
        if (!enc_request_cycle.exists(m_axi_araddr)) begin
          enc_request_cycle[m_axi_araddr] = cyc;
          enc_request_behind[m_axi_araddr] = ar_prev_valid ? ar_prev_first : -1;
        end
        enc_request_open = 1'b1;
      end
      if (m_axi_arvalid && m_axi_arready) enc_request_open = 1'b0;
      // the first cycle of the address on the port, kept for the next cycle
      ar_first = ar_prev_valid && !ar_prev_accepted ? ar_prev_first : cyc;
      // a descriptor read is issued only on a cycle that begins with the read address buffer
      // empty, the cycle before its address is first presented, so no address was on the port
      if (m_axi_arvalid && ar_first == cyc && ar_prev_valid &&
          (m_axi_arlen == 8'd3 || in_enc_ring(m_axi_araddr)))
        fail($sformatf("descriptor read %h first presented on the cycle after another address",
                       m_axi_araddr));
      // descriptor reads are issued at most once every three cycles
      if (m_axi_arvalid && ar_first == cyc && (m_axi_arlen == 8'd3 || in_enc_ring(m_axi_araddr)))
      begin
        if (cyc - desc_last_first < DESC_READ_SPACING)
          fail($sformatf("descriptor read %h first presented %0d cycles after the one before",
                         m_axi_araddr, cyc - desc_last_first));
        desc_last_first = cyc;
      end
      ar_prev_valid = m_axi_arvalid;
      ar_prev_accepted = m_axi_arvalid && m_axi_arready;
      ar_prev_first = ar_first;
      if (enc_stalled) begin
        if (!m_axis_enc_tvalid) fail("m_axis_enc_tvalid fell before its beat was accepted");
        else if ({m_axis_enc_tlast, m_axis_enc_tuser, m_axis_enc_tdata} != enc_stalled_beat)
          fail("m_axis_enc beat changed while it waited for tready");
      end
      enc_stalled = m_axis_enc_tvalid && !m_axis_enc_tready;
      enc_stalled_beat = {m_axis_enc_tlast, m_axis_enc_tuser, m_axis_enc_tdata};
      if (m_axis_enc_tvalid && m_axis_enc_tready) check_encode_beat();
    end
  end

  // slot_time of the latest strobe on the production cycle, counting a strobe on that cycle
  function automatic bit [31:0] slot_seen(int in_phase, longint cycle);
    bit [31:0] latest = 0;
    foreach (timer_cycle[i])
    if (timer_phase[i] == in_phase && timer_cycle[i] + STROBE_DELAY >= 0 &&
        timer_cycle[i] + STROBE_DELAY <= cycle)
      latest = timer_slot[i][31:0];
    return latest;
  endfunction

  // Records enter the ring in production order, so a refusal may pass the DONE or BUS_ERROR
  // of an earlier job and a BUS_ERROR may pass an earlier DONE, and nothing else passes.
  function automatic int encode_expected_for(int in_phase, bit [511:0] record);
    int found = -1;
    bit [3:0] earlier;
    foreach (enc_expect_phase[i])
    if (enc_expect_phase[i] == in_phase && !enc_expect_taken[i] &&
        enc_expect_record[i][31:16] == record[31:16]) begin
      found = i;
      break;
    end
    if (found < 0) return -1;
    for (int i = 0; i < found; i++)
    if (enc_expect_phase[i] == in_phase && !enc_expect_taken[i]) begin
      earlier = enc_expect_record[i][3:0];
      if (record[3:0] == 4'd8) return -1;
      if (record[3:0] == 4'd9 && earlier != 4'd8) return -1;
      if (earlier != 4'd8 && earlier != 4'd9) return -1;
    end
    return found;
  endfunction

  // The start s of an encode job, from the ports. Its payload read is issued on s - 1 and
  // presented from s, unless an address still on the port on s - 1 holds it until the cycle
  // after that address's handshake, so s lies from the cycle after that address's first cycle
  // up to the payload address's own first cycle. The earliest start is c + 2, where c is at
  // or after the tick and after the job ahead left the head on its own s - 1 (Encode timing),
  // so s is at least tick + 2 and the start of the job ahead + 2. Where that leaves one
  // cycle, the start is exact. The cycle on which a payload slot frees is not given at the
  // ports, so a wider window is the most the specification fixes.
  int waited_starts;
  int closed_starts;

  function automatic void start_bounds(int slot, output longint low, output longint high);
    longint unsigned address = enc_expect_address[slot];
    longint behind = enc_request_behind[address];
    longint tick = tick_cycle(enc_expect_phase[slot], 64'(enc_expect_record[slot][95:64]));
    high = enc_request_cycle[address];
    low = behind >= 0 && behind < high - 1 ? behind + 1 : high;
    if (low < tick + ENC_START_DELAY) low = tick + ENC_START_DELAY;
    for (int i = slot - 1; i >= 0; i--)
    if (enc_expect_phase[i] == enc_expect_phase[slot] &&
        (enc_expect_record[i][3:0] == 4'd8 || enc_expect_record[i][3:0] == 4'd9) &&
        enc_request_cycle.exists(enc_expect_address[i])) begin
      longint ahead_low;
      longint ahead_high;
      start_bounds(i, ahead_low, ahead_high);
      if (low < ahead_low + ENC_START_DELAY) low = ahead_low + ENC_START_DELAY;
      break;
    end
  endfunction

  // DONE and BUS_ERROR times are checked against what the bench saw at the ports
  task automatic check_encode_record(bit [511:0] record);
    int index;
    int slot;
    int tag;
    bit [511:0] expected;
    longint tick;
    longint produced = -1;
    longint unsigned address;
    if (!enc_consumed.exists(phase)) enc_consumed[phase] = 0;
    if (!consumed.exists(phase)) consumed[phase] = 0;
    index = enc_consumed[phase];
    enc_consumed[phase]++;
    slot = encode_expected_for(phase, record);
    if (slot < 0) begin
      fail($sformatf("unexpected encode record %0d: %s", index, record_text(record)));
      return;
    end
    enc_expect_taken[slot] = 1'b1;
    expected = enc_expect_record[slot];
    address = enc_expect_address[slot];
    tag = int'(expected[31:16]);
    tick = tick_cycle(phase, 64'(expected[95:64]));
    if (expected[3:0] == 4'd8 || expected[3:0] == 4'd9) begin
      if (!enc_request_cycle.exists(address)) begin
        fail($sformatf("encode job %h has no payload read at %h", tag, address));
      end else begin
        longint low;
        longint high;
        longint reported = longint'(record[223:192]) + tick;
        start_bounds(slot, low, high);
        if (low > high)
          fail($sformatf("encode job %h presented its payload read on cycle %0d, before its earliest start %0d",
                         tag, high, low));
        expected[223:192] = 32'(high - tick);
        if (reported >= low && reported <= high) expected[223:192] = record[223:192];
        if (low == high && enc_request_behind[address] >= 0 &&
            enc_request_behind[address] < high - 1)
          closed_starts++;
        if (low < high) begin
          waited_starts++;
          $display("tb_top encode job %h: start from its tick in [%0d, %0d], record %0d", tag,
                   low - tick, high - tick, record[223:192]);
        end
        if (high - tick > enc_expect_latest[slot])
          fail($sformatf("encode job %h started %0d cycles from its tick, latest %0d", tag,
                         high - tick, enc_expect_latest[slot]));
      end
      // a DONE record is produced on the cycle after the last beat and counts OBSERVED and
      // DONE_SLOT on the cycle of the last beat
      if (expected[3:0] == 4'd8 && enc_last_cycle.exists(tag))
        produced = enc_last_cycle[tag] + ENC_DONE_DELAY;
      if (expected[3:0] == 4'd9 && enc_response_cycle.exists(address))
        produced = enc_response_cycle[address] + RESPONSE_DELAY;
      if (produced < 0) begin
        fail($sformatf("encode record of job %h before its last beat or read", tag));
        // the times hang on the missing port event, so they are not compared again
        expected[159:128] = record[159:128];
        expected[191:160] = record[191:160];
      end else begin
        if (expected[3:0] == 4'd8) begin
          expected[159:128] = 32'(produced - ENC_DONE_DELAY - tick);
          expected[191:160] = slot_seen(phase, produced - ENC_DONE_DELAY);
        end else begin
          expected[191:160] = slot_seen(phase, produced);
        end
      end
    end else if (enc_request_cycle.exists(address)) begin
      fail($sformatf("refused encode job %h read its payload", tag));
    end
    if (record != expected) begin
      for (int w = 0; w < 16; w++)
      if (record[32*w+:32] != expected[32*w+:32]) begin
        fail($sformatf("encode record %0d word %0d got %h expected %h", index, w, record[32*w+:32],
                       expected[32*w+:32]));
        break;
      end
      $display("  got      %s start %0d", record_text(record), record[223:192]);
      $display("  expected %s start %0d", record_text(expected), expected[223:192]);
    end
    // keep the record write cycles of the decode records in step
    if (consumed[phase] < record_write_cycle.size()) begin
      if (produced >= 0 && record_write_cycle[consumed[phase]] < produced)
        fail($sformatf("encode record of job %h written on cycle %0d before its production %0d",
                       tag, record_write_cycle[consumed[phase]], produced));
      record_write_cycle.delete(consumed[phase]);
    end
  endtask

  task automatic consume_encode(int count, longint timeout);
    longint limit = cyc + timeout;
    if (!enc_consumed.exists(phase)) enc_consumed[phase] = 0;
    while (enc_consumed[phase] < count) begin
      while (!irq && cyc < limit) @(posedge clk);
      if (cyc >= limit) begin
        fail($sformatf("%0d of %0d encode records after %0d cycles", enc_consumed[phase], count,
                       timeout));
        return;
      end
      service();
    end
  endtask

  // first beats of jobs k and k + 2 of a run, against 2I of Encode timing
  task automatic measure_encode(int first_tag, int count, longint target);
    int first = -1;
    longint longest = 0;
    longint shortest = -1;
    longint span;
    longint gap;
    foreach (enc_job_tag[i])
    if (enc_job_phase[i] == phase && enc_job_tag[i] == first_tag) first = i;
    if (first < 0 || first + count > enc_job_tag.size() || count < 3) begin
      fail($sformatf("encode measure: no run of %0d jobs from tag %h", count, first_tag));
      return;
    end
    for (int i = first; i < first + count; i++)
    if (!enc_first_cycle.exists(enc_job_tag[i])) begin
      fail($sformatf("encode measure: job %h never streamed", enc_job_tag[i]));
      return;
    end
    for (int i = first; i + 2 < first + count; i++) begin
      gap = enc_first_cycle[enc_job_tag[i+2]] - enc_first_cycle[enc_job_tag[i]];
      if (gap > longest) longest = gap;
      if (shortest < 0 || gap < shortest) shortest = gap;
    end
    span = enc_first_cycle[enc_job_tag[first+count-1]] - enc_first_cycle[enc_job_tag[first]];
    $display("tb_top measure: encode interval over %0d jobs, first beats of jobs k and k + 2: mean %0.2f, shortest %0d, longest %0d cycles (closed form 2I = %0d)",
             count, 2.0 * real'(span) / real'(count - 1), shortest, longest, target);
    if (target <= 0) fail("encode measure: no closed-form encode interval to check against");
    else if (longest > target) fail("encode interval over its closed form");
  endtask

  task automatic finish_encode();
    int expected_records = 0;
    foreach (enc_expect_phase[i]) if (enc_expect_phase[i] == phase) expected_records++;
    if ((enc_consumed.exists(phase) ? enc_consumed[phase] : 0) != expected_records)
      fail($sformatf("%0d encode records consumed, %0d expected",
                     enc_consumed.exists(phase) ? enc_consumed[phase] : 0, expected_records));
    for (int i = enc_job_index; i < enc_job_tag.size(); i++)
    if (enc_job_phase[i] == phase)
      fail($sformatf("encode job %h streamed %0d of %0d beats", enc_job_tag[i],
                     i == enc_job_index ? enc_beat : 0, enc_job_beats[i]));
    foreach (loop_filled[i])
    if (loop_phase[i] == phase && !loop_filled[i])
      fail($sformatf("loopback occasion %0d never filled", loop_seq[i]));
  endtask

  // a count of read-error halts that the case requires, where cfg.txt gives one
  task automatic check_halt_count(string key, int seen);
    if (cfg.get(key, -1) >= 0 && longint'(seen) != cfg.get(key, -1))
      fail($sformatf("%s: %0d read-error halts watched, the case requires %0d", key, seen,
                     cfg.get(key, -1)));
  endtask

  // run
  longint timeout_cycles;

  always @(posedge clk) begin
    if (started && timeout_cycles > 0 && total_cycles > timeout_cycles) begin
      fail($sformatf("time-out after %0d cycles", total_cycles));
      $display("tb_top FAIL %s (%0d errors)", case_dir, errors);
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_top: +case=<directory> missing");
    trace = $test$plusargs("trace");
    load_case();
    load_encode_case();
    seed = int'(cfg.get("seed", 1));
    rng_axil = new(seed * 5 + 1);
    rng_read = new(seed * 5 + 2);
    rng_write = new(seed * 5 + 3);
    rng_stream = new(seed * 5 + 4);
    rng_id = new(seed * 5 + 6);
    response_ids = cfg.get("response_ids", 0) != 0;
    stray_taken = 0;
    irq_checked = 0;
    halt_windows = '{0, 0};
    halt_windows_due = 0;
    halt_reads_after = 0;
    irq_open = 0;
    mem = new();
    cpl_base = longint'(cfg.get("cpl_base", 0));
    cpl_size_log = int'(cfg.get("cpl_size_log", 0));
    allowed_errors = int'(cfg.get("allowed_errors", 0));
    arready_percent = int'(cfg.get("arready_percent", 100));
    rvalid_percent = int'(cfg.get("rvalid_percent", 100));
    awready_percent = int'(cfg.get("awready_percent", 100));
    wready_percent = int'(cfg.get("wready_percent", 100));
    bvalid_percent = int'(cfg.get("bvalid_percent", 100));
    llr_percent = int'(cfg.get("llr_percent", 100));
    axil_percent = int'(cfg.get("axil_percent", 100));
    axil_order = int'(cfg.get("axil_order", 0));
    read_latency_min = int'(cfg.get("read_latency_min", 4));
    read_latency_max = int'(cfg.get("read_latency_max", 4));
    write_latency_min = int'(cfg.get("write_latency_min", 4));
    write_latency_max = int'(cfg.get("write_latency_max", 4));
    timeout_cycles = cfg.get("timeout", 1000000);
    if (cfg.get_text("build", "ue") != BUILD_NAME ||
        cfg.get("engines", longint'(ENGINES)) != longint'(ENGINES) ||
        cfg.get("n_max", longint'(BUILD_NAME == "gnb" ? 1024 : 512)) != longint'(DEC_N_MAX) ||
        cfg.get("list_size", 8) != longint'(LIST_SIZE) || cfg.get("cycle_w", 32) !=
`ifdef TB_CYCLE_W
        `TB_CYCLE_W
`else
        32
`endif
        )
      $fatal(1, "tb_top: %s needs another build of the bench", case_dir);
    errors = 0;
    phase = 0;
    first_tick = -1;
    last_done = -1;
    worst_write_lag = 0;
    cpl_consumer = 0;
    total_cycles = 0;
    stream_phase = 0;
    slot_time = '0;
    symbol_strobe = 1'b0;
    s_axis_llr_tvalid = 1'b0;
    m_axis_enc_tready = 1'b0;
    axil_idle();
    rst = 1'b1;
    started = 1'b1;
    repeat (8) @(posedge clk);
    #0.5 rst = 1'b0;
    run_firmware();
    $display("tb_top %s: %0d cycles, %0d LLR beats, worst record write %0d cycles after completion, errors seen %h, encode starts behind another address %0d exact and %0d in a window",
             case_dir, total_cycles, stream_accepted, worst_write_lag, seen_errors, closed_starts,
             waited_starts);
    $display("tb_top irq checked on %0d cycles, left open on %0d cycles with LLR_OVERFLOW in doubt",
             irq_checked, irq_open);
    $display("tb_top read-error halts watched: decode %0d, encode %0d, %0d with the ring's next read allowed on the effect cycle, %0d ended by a read after restart",
             halt_windows[RING_DEC], halt_windows[RING_ENC], halt_windows_due, halt_reads_after);
    check_halt_count("fetch_halts_dec", halt_windows[RING_DEC]);
    check_halt_count("fetch_halts_enc", halt_windows[RING_ENC]);
    check_halt_count("fetch_halts_due", halt_windows_due);
    if ((seen_errors & int'(cfg.get("required_errors", 0))) != int'(cfg.get("required_errors", 0)))
      fail($sformatf("errors seen %h, expected at least %h", seen_errors,
                     cfg.get("required_errors", 0)));
    if (errors == 0) $display("tb_top PASS %s", case_dir);
    else $display("tb_top FAIL %s (%0d errors)", case_dir, errors);
    $finish;
  end

endmodule
