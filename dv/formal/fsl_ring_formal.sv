`include "fsl_defs.vh"

module fsl_ring_formal #(
    parameter int ENGINES = 2,
    parameter int SIZE_MAX = 2,
    parameter bit ENCODER = 0,
    parameter int COVERS = 1,
    parameter bit INVARIANTS = 1,
    parameter bit ENC_RULE = 1
) (
    input logic clk,
    input logic rst,

    // register master
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,

    // memory
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rvalid,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,

    // decode job layer: queue pops and records by source (refusal, then engines)
    input logic dec_queue_pop,
    input logic [ENGINES:0] src_valid,

    // encoder: queue pops with the class of the job's record, payload read
    // requests, and records by class (refusal, BUS_ERROR, DONE), each for the
    // job in the picked slot. enc_mark picks the job whose order is checked
    input logic enc_queue_pop,
    input logic [1:0] enc_pop_class,
    input logic enc_mark,
    input logic pay_valid,
    input logic [2:0] enc_src_valid,
    input logic [5:0] enc_pick
);

  localparam int DEC_SOURCES = ENGINES + 1;
  localparam int ENC_SOURCES = ENCODER ? 3 : 0;
  localparam int SOURCES = DEC_SOURCES + ENC_SOURCES;
  localparam int MERGE_BANKS = (SOURCES <= 4) ? 4 : 8;
  localparam int READS = 8;
  localparam int SLOTS = 4;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  logic [58:0] pay_address;

  // design under test: registers, descriptor fetch and record writer, and the
  // record merge of the scheduler. the encode ring is fetched only with
  // ENCODER set
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic s_axil_rvalid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic [127:0] m_axi_rdata;
  logic m_axi_rlast;
  logic m_axi_rready;
  logic [63:0] m_axi_awaddr;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic dec_enable;
  logic dec_halted;
  logic [57:0] dec_base;
  logic [3:0] dec_size;
  logic [15:0] dec_prod;
  logic [15:0] dec_cons;
  logic cpl_enable;
  logic [57:0] cpl_base;
  logic [3:0] cpl_size;
  logic [15:0] cpl_prod;
  logic [15:0] cpl_cons;
  logic dec_busy;
  logic cpl_busy;
  logic dec_cons_advance;
  logic cpl_prod_advance;
  logic dec_fetch_error;
  logic record_write_error;
  logic dec_reserve;
  logic dec_discard;
  logic dec_result_return;
  logic dec_can_reserve;
  logic dec_desc_valid;
  logic [351:0] dec_desc_data;
  logic enc_enable;
  logic enc_halted;
  logic [57:0] enc_base;
  logic [3:0] enc_size;
  logic [15:0] enc_prod;
  logic [15:0] enc_cons;
  logic enc_busy;
  logic enc_cons_advance;
  logic enc_fetch_error;
  logic enc_reserve;
  logic enc_discard;
  logic enc_result_return;
  logic enc_can_reserve;
  logic enc_desc_valid;
  logic [223:0] enc_desc_data;
  logic rec_valid;
  logic [511:0] rec_data;
  logic pay_issue;
  logic pay_beat;
  logic pay_beat_error;
  logic [127:0] pay_beat_data;

  fsl_regs #(
      .ENGINES(ENGINES)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(12'h00c),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .irq(),
      .symbol_strobe(1'b0),
      .cycle(32'd0),
      .strobe_seen(1'b0),
      .strobe_slot(32'd0),
      .strobe_cycle(32'd0),
      .err_timing(1'b0),
      .dec_enable(dec_enable),
      .dec_halted(dec_halted),
      .dec_base(dec_base),
      .dec_size(dec_size),
      .dec_prod(dec_prod),
      .dec_cons(dec_cons),
      .enc_enable(enc_enable),
      .enc_halted(enc_halted),
      .enc_base(enc_base),
      .enc_size(enc_size),
      .enc_prod(enc_prod),
      .enc_cons(enc_cons),
      .cpl_enable(cpl_enable),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod),
      .cpl_cons(cpl_cons),
      .dec_busy(dec_busy),
      .enc_busy(enc_busy),
      .cpl_busy(cpl_busy),
      .dec_cons_advance(dec_cons_advance),
      .enc_cons_advance(enc_cons_advance),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_fetch_error(dec_fetch_error),
      .enc_fetch_error(enc_fetch_error),
      .record_write_error(record_write_error),
      .dec_reserve(dec_reserve),
      .enc_reserve(enc_reserve),
      .dec_discard(dec_discard),
      .enc_discard(enc_discard),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .dec_queue_pop(dec_queue_pop),
      .enc_queue_pop(enc_queue_pop),
      // There is no scheduler here, so no job reserves time: no record holds its credit past
      // its write response and no reservation leaves. The decode records still enter the
      // credit unit's record order, as in the block.
      .dec_record(rec_valid && !rec_data[`FSL_STATUS_W]),
      .dec_record_hold(1'b0),
      .late_leave(1'b0),
      .dec_can_reserve(dec_can_reserve),
      .enc_can_reserve(enc_can_reserve),
      .fw_release_valid(),
      .fw_release_seq(),
      .occ_watermark(16'd0),
      .occ_watermark_valid(1'b0),
      .occ_drops(32'd0),
      .occ_status(8'd0),
      .occ_seq(32'd0),
      .llr_overflow(1'b0)
  );

  // the result queue is cut from 128 to 16 entries, the smallest depth built
  // as RAM and output buffer like the shipped queue. a_queue_counts holds it
  // below full
  fsl_dma #(
      .ENCODER(ENCODER),
      .RESULT_DEPTH(16)
  ) u_dma (
      .clk(clk),
      .rst(rst),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arid(),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(4'd0),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awid(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(4'd0),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .dec_enable(dec_enable),
      .dec_halted(dec_halted),
      .dec_base(dec_base),
      .dec_size(dec_size),
      .dec_prod(dec_prod),
      .dec_cons(dec_cons),
      .enc_enable(enc_enable),
      .enc_halted(enc_halted),
      .enc_base(enc_base),
      .enc_size(enc_size),
      .enc_prod(enc_prod),
      .enc_cons(enc_cons),
      .cpl_enable(cpl_enable),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod),
      .dec_can_reserve(dec_can_reserve),
      .enc_can_reserve(enc_can_reserve),
      .dec_busy(dec_busy),
      .enc_busy(enc_busy),
      .cpl_busy(cpl_busy),
      .dec_cons_advance(dec_cons_advance),
      .enc_cons_advance(enc_cons_advance),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_fetch_error(dec_fetch_error),
      .enc_fetch_error(enc_fetch_error),
      .record_write_error(record_write_error),
      .dec_reserve(dec_reserve),
      .enc_reserve(enc_reserve),
      .dec_discard(dec_discard),
      .enc_discard(enc_discard),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .dec_desc_valid(dec_desc_valid),
      .dec_desc_data(dec_desc_data),
      .enc_desc_valid(enc_desc_valid),
      .enc_desc_data(enc_desc_data),
      .dec_rec_valid(rec_valid),
      .dec_rec_data(rec_data),
      .pay_valid(pay_valid),
      .pay_address(pay_address),
      .pay_issue(pay_issue),
      .pay_beat(pay_beat),
      .pay_beat_error(pay_beat_error),
      .pay_beat_data(pay_beat_data)
  );

  // memory: reads answered in order, four beats a decode descriptor and two an
  // encode descriptor or payload, any response on any beat. beat 0 returns the
  // read address. a read's kind is the one given when it entered the read
  // address buffer, which holds up to two reads
  logic [READS-1:0][63:0] read_addr;
  logic [READS-1:0] read_short;
  logic [READS-1:0] read_payload;
  logic [1:0] address_payload;
  logic [1:0] address_short;
  logic [1:0] address_count;
  logic [3:0] reads_out;
  logic [1:0] read_beat;
  logic read_error;
  logic last_error;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_final = read_beat == (read_short[0] ? 2'd1 : 2'd3);
  wire r_last = r_take && r_final;
  wire beat_error = m_axi_rresp != 2'b00;
  wire head_payload = read_payload[0];
  wire address_issue = pay_issue || dec_reserve || enc_reserve;
  wire [1:0] address_slot = address_count - 2'(ar_take);

  // the fetch unit takes each beat from its read data register, a cycle after
  // the handshake. the _q copies hold the memory's view of that cycle
  logic r_take_q;
  logic r_last_q;
  logic beat_error_q;
  logic [1:0] read_beat_q;
  logic read_error_q;
  logic [63:0] head_addr_q;
  logic head_short_q;
  logic head_payload_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      r_take_q <= 1'b0;
      r_last_q <= 1'b0;
    end else begin
      r_take_q <= r_take && reads_out != 4'd0;
      r_last_q <= r_last;
    end
    beat_error_q <= beat_error;
    read_beat_q <= read_beat;
    read_error_q <= read_error;
    head_addr_q <= read_addr[0];
    head_short_q <= read_short[0];
    head_payload_q <= read_payload[0];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_out <= '0;
      read_beat <= '0;
      read_error <= 1'b0;
      last_error <= 1'b1;
      address_count <= '0;
    end else begin
      if (ar_take) begin
        address_payload[0] <= address_payload[1];
        address_short[0] <= address_short[1];
      end
      if (address_issue) begin
        address_payload[address_slot] <= pay_issue;
        address_short[address_slot] <= !dec_reserve;
      end
      address_count <= address_count + 2'(address_issue) - 2'(ar_take);
      if (r_last) begin
        for (int i = 0; i < READS - 1; i++) begin
          read_addr[i] <= read_addr[i+1];
          read_short[i] <= read_short[i+1];
          read_payload[i] <= read_payload[i+1];
        end
        last_error <= read_error || beat_error;
      end
      if (ar_take) begin
        read_addr[reads_out-4'(r_last)] <= m_axi_araddr;
        read_short[reads_out-4'(r_last)] <= address_short[0];
        read_payload[reads_out-4'(r_last)] <= address_payload[0];
      end
      reads_out <= reads_out + 4'(ar_take) - 4'(r_last);
      if (r_take) begin
        read_beat <= r_last ? 2'd0 : read_beat + 2'd1;
        read_error <= !r_last && (read_error || beat_error);
      end
    end
  end

  assign m_axi_rlast = r_final;
  assign m_axi_rdata = (read_beat == 2'd0) ? {64'd0, read_addr[0]} : 128'd0;

  always_comb begin
    if (m_axi_rvalid) assume (reads_out != 4'd0);
  end

  // reads in flight per ring
  wire [3:0] dec_issued = u_dma.u_fetch.issued_reg[0];
  wire [3:0] enc_issued = u_dma.u_fetch.issued_reg[1];

  `define FSL_RING_WRITER u_dma.u_record
  `include "fsl_ring_records.svh"
  `undef FSL_RING_WRITER

  // payload reads of the encoder stand-in: a popped job may ask for one
  logic [15:0] pay_issued_count;
  logic [15:0] pay_done_count;
  logic pay_second;

  assign pay_address = {1'b1, 42'd0, pay_issued_count};

  always_ff @(posedge clk) begin
    if (rst) begin
      pay_issued_count <= '0;
      pay_done_count <= '0;
      pay_second <= 1'b0;
    end else begin
      pay_issued_count <= pay_issued_count + 16'(pay_issue);
      if (pay_beat) begin
        pay_second <= !pay_second;
        if (pay_second) pay_done_count <= pay_done_count + 16'd1;
      end
    end
  end

  always_comb begin
    if (!ENCODER) assume (!pay_valid);
    if (pay_valid) assume (pay_issued_count != enc_popped_count);
  end

  // checks on the fetch side: descriptors of each ring leave in ring order from
  // its consumer index, never one whose read failed, and at most eight reads
  // are outstanding. payload beats, and only they, reach the encoder in issue
  // order
  wire [57:0] dec_mask = (58'd1 << dec_size) - 58'd1;
  wire [57:0] enc_mask = (58'd1 << enc_size) - 58'd1;

  function automatic logic [63:0] ring_address(input logic ring, input logic [15:0] index);
    return ring ? {enc_base + (58'(index) & enc_mask), 6'd0} : {dec_base + (58'(index) & dec_mask), 6'd0};
  endfunction

  function automatic logic [63:0] payload_address(input logic [15:0] number);
    return {1'b1, 42'd0, number, 5'd0};
  endfunction

  a_reads_outstanding : assert property (@(posedge clk)
      !checking || !ar_take || reads_out < 4'(READS));
  a_read_length : assert property (@(posedge clk)
      !checking || !ar_take || m_axi_arlen == (address_short[0] ? 8'd1 : 8'd3));
  // a descriptor read is issued only into an empty read address buffer
  a_descriptor_into_empty : assert property (@(posedge clk)
      !checking || !(dec_reserve || enc_reserve) || address_count == 2'd0);
  a_desc_in_order : assert property (@(posedge clk)
      !checking || !dec_desc_valid || dec_desc_data[63:0] == ring_address(1'b0, dec_cons));
  a_desc_good : assert property (@(posedge clk) !checking || !dec_desc_valid || !last_error);
  a_enc_desc_in_order : assert property (@(posedge clk)
      !checking || !enc_desc_valid || enc_desc_data[63:0] == ring_address(1'b1, enc_cons));
  a_enc_desc_good : assert property (@(posedge clk) !checking || !enc_desc_valid || !last_error);
  a_pay_beat_kind : assert property (@(posedge clk)
      !checking || pay_beat == (r_take_q && head_payload_q));
  a_pay_beat_order : assert property (@(posedge clk)
      !checking || !pay_beat || pay_second || pay_beat_data[63:0] == payload_address(pay_done_count));
  a_pay_beat_error : assert property (@(posedge clk)
      !checking || !pay_beat || pay_beat_error == beat_error_q);

  // CPL_BUSY, read from STATUS, is set while a descriptor read is outstanding
  // or a delivered job's record write is unanswered
  logic status_read_reg;
  logic expect_busy_reg;

  // a payload read of the stand-in need not belong to a job that holds a slot,
  // so only descriptor reads count
  logic descriptor_reads;

  always_comb begin
    descriptor_reads = 1'b0;
    for (int i = 0; i < READS; i++) descriptor_reads |= 4'(i) < reads_out && !read_payload[i];
  end

  wire jobs_open = descriptor_reads || delivered_all != answered_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_read_reg <= 1'b0;
      expect_busy_reg <= 1'b0;
    end else begin
      status_read_reg <= u_regs.read_cycle;
      expect_busy_reg <= jobs_open;
    end
  end

  a_busy_open : assert property (@(posedge clk)
      !checking || !status_read_reg || !expect_busy_reg || (s_axil_rvalid && s_axil_rdata[4]));

  // induction strengthening, each term also proved. the fetch unit's order
  // queue holds the read whose last beat is in its read data register, the
  // reads that memory has not finished, in the memory's order, and the reads
  // in the read address buffer last. the reads of a ring that are not doomed
  // are for its slots from the consumer index on
  wire [3:0] dec_doomed = u_dma.u_fetch.doomed_reg[0];
  wire [3:0] enc_doomed = u_dma.u_fetch.doomed_reg[1];
  wire [3:0] payload_count = u_dma.u_fetch.payload_reg;
  wire [3:0] order_count = u_dma.u_fetch.order_count_reg;
  wire [2:0] order_head = u_dma.u_fetch.order_head_reg;
  wire [7:0] order_ring = u_dma.u_fetch.order_reg;
  wire [7:0] order_payload = u_dma.u_fetch.order_payload_reg;
  wire fetch_retire = u_dma.u_fetch.retire_reg;
  wire retire_ring = u_dma.u_fetch.retire_ring_reg;
  wire [1:0] address_valid = u_dma.u_address.valid_reg;
  wire address_read = u_dma.u_address.read_ptr_reg;
  wire [1:0] address_held = 2'(address_valid[0]) + 2'(address_valid[1]);
  wire [63:0] first_beat = u_dma.u_fetch.beat0_reg[63:0];
  wire read_pending = r_take_q && r_last_q;
  wire block_has_head = r_take_q || reads_out != 4'd0;
  wire [1:0] block_beat = r_take_q ? read_beat_q : read_beat;
  wire block_error = r_take_q ? read_error_q : read_error;
  wire [63:0] block_head_addr = r_take_q ? head_addr_q : read_addr[0];
  wire block_head_payload = r_take_q ? head_payload_q : read_payload[0];

  logic [3:0] ring_reads[2];
  logic [3:0] payload_reads;
  logic fetch_ok;

  function automatic logic [15:0] ring_cons(input logic ring);
    return ring ? enc_cons : dec_cons;
  endfunction

  function automatic logic [3:0] ring_doomed(input logic ring);
    return ring ? enc_doomed : dec_doomed;
  endfunction

  always_comb begin
    fetch_ok = 1'b1;
    ring_reads[0] = 4'(fetch_retire && !retire_ring);
    ring_reads[1] = 4'(fetch_retire && retire_ring);
    payload_reads = '0;
    for (int i = 0; i < READS; i++) begin
      logic ring;
      logic payload;
      logic [3:0] position;
      logic [3:0] memory_place;
      logic buffer_place;
      logic [63:0] address;

      ring = order_ring[3'(order_head + 3'(i))];
      payload = order_payload[3'(order_head + 3'(i))];
      position = payload ? payload_reads : ring_reads[ring];
      memory_place = 4'(i) - 4'(read_pending);
      buffer_place = 1'(memory_place - reads_out);
      if (read_pending && i == 0) begin
        address = head_addr_q;
      end else if (memory_place < reads_out) begin
        address = read_addr[3'(memory_place)];
      end else begin
        address = u_dma.u_address.entry_reg[address_read^buffer_place][63:0];
      end
      if (4'(i) < order_count) begin
        fetch_ok &= ENCODER || (!ring && !payload);
        if (read_pending && i == 0) begin
          fetch_ok &= head_payload_q == payload && head_short_q == (payload || ring);
        end else if (memory_place < reads_out) begin
          fetch_ok &= read_payload[3'(memory_place)] == payload &&
              read_short[3'(memory_place)] == (payload || ring);
        end else begin
          fetch_ok &= address_payload[buffer_place] == payload &&
              address_short[buffer_place] == (payload || ring) &&
              u_dma.u_address.entry_reg[address_read^buffer_place][71:64] ==
              ((payload || ring) ? 8'd1 : 8'd3);
        end
        if (payload) begin
          fetch_ok &= address == payload_address(pay_done_count + 16'(position));
          payload_reads = payload_reads + 4'd1;
        end else begin
          if (position >= ring_doomed(ring)) begin
            fetch_ok &= address == ring_address(ring, ring_cons(ring) + 16'(position - ring_doomed(ring)));
          end
          ring_reads[ring] = ring_reads[ring] + 4'd1;
        end
      end
    end
  end

  a_fetch_counts : assert property (@(posedge clk)
      !INVARIANTS || !checking || (dec_issued == ring_reads[0] && enc_issued == ring_reads[1] &&
                    payload_count == payload_reads &&
                    u_dma.u_fetch.total_reg == dec_issued + enc_issued + payload_count &&
                    order_count == 4'(read_pending) + reads_out + 4'(address_held) &&
                    address_count == address_held &&
                    (address_valid == 2'b00 || address_valid[address_read]) &&
                    u_dma.u_address.write_ptr_reg == (address_read ^ address_valid[0] ^ address_valid[1]) &&
                    u_dma.read_valid_reg == r_take_q && (!r_last_q || r_take_q) &&
                    order_count <= 4'(READS) && reads_out <= 4'(READS) &&
                    3'(u_dma.u_fetch.order_tail_reg - order_head) == 3'(order_count) &&
                    dec_doomed <= dec_issued && enc_doomed <= enc_issued &&
                    pay_issued_count == pay_done_count + 16'(payload_count)));
  a_fetch_beats : assert property (@(posedge clk)
      !INVARIANTS || !checking || (u_dma.u_fetch.beat_reg == block_beat && u_dma.u_fetch.error_reg == block_error &&
                    (reads_out != 4'd0 || (read_beat == 2'd0 && !read_error)) &&
                    (!read_short[0] || reads_out == 4'd0 || read_beat <= 2'd1) &&
                    (!r_take_q || !head_short_q || read_beat_q <= 2'd1) &&
                    (!r_take_q || u_dma.read_error_reg == beat_error_q) &&
                    (!r_take_q || read_beat_q != 2'd0 || head_payload_q ||
                     u_dma.read_data_reg[63:0] == head_addr_q) &&
                    r_last_q == (r_take_q && read_beat_q == (head_short_q ? 2'd1 : 2'd3)) &&
                    pay_second == (block_has_head && block_head_payload && block_beat == 2'd1) &&
                    (!fetch_retire || (u_dma.u_fetch.beat_reg == 2'd0 &&
                                       u_dma.u_fetch.retire_error_reg == last_error))));
  a_fetch_order : assert property (@(posedge clk) !INVARIANTS || !checking || fetch_ok);

  // the fetch unit's contract, which fsl_ring_cpl_formal assumes: a read
  // reserves a completion slot of its ring only when the credits allow, one
  // ring at a time and never on two cycles in a row, and each read in flight
  // retires once, as a delivered descriptor or as a discard
  logic reserved_last;

  always_ff @(posedge clk) begin
    if (rst) reserved_last <= 1'b0;
    else reserved_last <= dec_reserve || enc_reserve;
  end

  a_reserve_rule : assert property (@(posedge clk)
      !checking || (!(dec_reserve && enc_reserve) && (!dec_reserve || dec_can_reserve) &&
                    (!enc_reserve || (ENCODER && enc_can_reserve)) &&
                    (!reserved_last || !(dec_reserve || enc_reserve))));
  a_retire_rule : assert property (@(posedge clk)
      !checking || ((4'(dec_discard) + 4'(dec_desc_valid) + 4'(enc_discard) + 4'(enc_desc_valid) <= 4'd1) &&
                    (!(dec_discard || dec_desc_valid) || dec_issued != 4'd0) &&
                    (!(enc_discard || enc_desc_valid) || enc_issued != 4'd0) &&
                    dec_busy == (dec_issued != 4'd0) && enc_busy == (enc_issued != 4'd0) &&
                    dec_cons_advance == dec_desc_valid && enc_cons_advance == enc_desc_valid &&
                    dec_issued < 4'd8 && enc_issued < 4'd8));

  // a ring reads only submitted slots, and while it may issue, its address
  // pipeline holds the address of its next slot
  logic fetch_ready_ok;

  always_comb begin
    fetch_ready_ok = 1'b1;
    for (int r = 0; r < (ENCODER ? 2 : 1); r++) begin
      logic [15:0] ahead;

      ahead = 16'(u_dma.u_fetch.issued_reg[r] - u_dma.u_fetch.doomed_reg[r]);
      fetch_ready_ok &= ahead <= 16'((r ? enc_prod : dec_prod) - ring_cons(1'(r)));
      if (u_dma.u_fetch.ring_enable[r] && !u_dma.u_fetch.ring_halted[r] &&
          u_dma.u_fetch.avail_reg[r] && u_dma.u_fetch.spacing_reg == 2'b00) begin
        fetch_ready_ok &= {u_dma.u_fetch.address_reg[r], 6'd0} ==
            ring_address(1'(r), ring_cons(1'(r)) + ahead);
      end
    end
  end

  a_fetch_ready : assert property (@(posedge clk) !INVARIANTS || !checking || fetch_ready_ok);
  a_read_submitted : assert property (@(posedge clk)
      !INVARIANTS || !checking || !dec_reserve || 16'(dec_issued - dec_doomed) < 16'(dec_prod - dec_cons));
  a_enc_read_submitted : assert property (@(posedge clk)
      !INVARIANTS || !checking || !enc_reserve || 16'(enc_issued - enc_doomed) < 16'(enc_prod - enc_cons));
  a_fetch_first_beat : assert property (@(posedge clk)
      !INVARIANTS || !checking || ((!fetch_retire || ring_doomed(retire_ring) != 4'd0 ||
                     first_beat == ring_address(retire_ring, ring_cons(retire_ring))) &&
                    (!block_has_head || block_beat == 2'd0 || block_head_payload ||
                     first_beat == block_head_addr)));

  always_comb begin
    if (COVERS == 1 && checking) begin
      c_idle_read : cover (status_read_reg && !s_axil_rdata[4] && answered_count == 16'd1);
      c_record_written : cover (b_take && written_count == 16'd2);
      c_ring_full : cover (aw_take && 17'(slot_ahead) + 17'd1 == (17'd1 << cpl_size) &&
                           cpl_size != 4'd0);
      c_fetch_error : cover (dec_fetch_error && delivered_count != 16'd0);
      if (ENCODER) begin
        c_encode_second : cover (w_first && w_encode && written_count == 16'd1);
        c_enc_record_written : cover (enc_result_return);
        c_enc_fetch_error : cover (enc_fetch_error && enc_delivered_count != 16'd0);
        c_pay_error : cover (pay_beat && pay_beat_error && pay_second);
        c_two_rings_reading : cover (enc_desc_valid && reads_out != 4'd0 && !head_payload &&
                                     !read_short[0]);
        c_enc_overtake : cover (w_first && w_encode && marked_state == MARK_OPEN && write_after);
      end else begin
        c_refusal_and_engine : cover (w_first && written_count == 16'd1 && m_axi_wdata[9:8] == 2'd1);
      end
    end
    // the fetch side's second descriptor of each ring, for the bounded runs
    if (COVERS == 2 && checking) begin
      c_two_delivered : cover (dec_desc_valid && delivered_count == 16'd1);
      if (ENCODER) begin
        c_enc_two_delivered : cover (enc_desc_valid && enc_delivered_count == 16'd1);
      end
    end
  end

endmodule