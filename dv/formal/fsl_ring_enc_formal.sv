`include "fsl_defs.vh"

module fsl_ring_enc_formal #(
    parameter int ENGINES = 1,
    parameter int SIZE_MAX = 1,
    parameter int ENC_DELAY = 8,
    parameter bit COVERS = 1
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

    // job layer: decode queue pops and records by source (refusal, then engines)
    input logic dec_queue_pop,
    input logic [ENGINES:0] src_valid,
    input logic [(ENGINES+1)*`FSL_STATUS_W-1:0] src_status,

    // encoder: queue pops, payload read requests and records by source
    // (refusal, BUS_ERROR, DONE)
    input logic enc_queue_pop,
    input logic pay_valid,
    input logic [2:0] enc_src_valid,
    input logic [3*`FSL_STATUS_W-1:0] enc_src_status
);

  localparam int DEC_SOURCES = ENGINES + 1;
  localparam int SOURCES = DEC_SOURCES + 3;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  logic [58:0] pay_address;

  // design under test: registers, descriptor fetch and record writer, and the
  // record merge of the scheduler, with both submission rings active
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

  // the result queue is cut from 128 to 8 entries to keep the proof small.
  // a_in_flight holds at most 8 records between production and their first
  // write beat, one of them being pushed, so the cut queue never overflows
  defparam u_dma.u_record.QUEUE_DEPTH = 8;

  fsl_dma #(
      .ENCODER(1)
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

  // records: each carries the next production number as its tag, in source
  // order within a cycle. an encoder record also carries the number of its
  // encode job, in the encoder's own order, in TICK_SLOT
  logic [15:0] made_count;
  logic [15:0] enc_made_count;
  logic [SOURCES-1:0] all_valid;
  logic [SOURCES*`FSL_STATUS_W-1:0] all_status;
  logic [SOURCES*16-1:0] src_tag;
  logic [SOURCES*2-1:0] src_engine;
  logic [SOURCES*32-1:0] src_tick_slot;
  logic [4:0] made_now;
  logic [2:0] enc_made_now;

  assign all_valid = {enc_src_valid, src_valid};
  assign all_status = {enc_src_status, src_status};

  always_comb begin
    made_now = '0;
    enc_made_now = '0;
    for (int s = 0; s < SOURCES; s++) begin
      src_tag[16*s+:16] = made_count + 16'(made_now);
      src_engine[2*s+:2] = (s == 0 || s >= DEC_SOURCES) ? 2'd0 : 2'(s - 1);
      src_tick_slot[32*s+:32] = (s >= DEC_SOURCES) ? 32'(enc_made_count + 16'(enc_made_now)) : 32'd0;
      made_now = made_now + 5'(all_valid[s]);
      if (s >= DEC_SOURCES) enc_made_now = enc_made_now + 3'(all_valid[s]);
    end
  end

  fsl_sched_record #(
      .ENGINES(ENGINES),
      .ENC_SOURCES(3)
  ) u_record (
      .clk(clk),
      .rst(rst),
      .src_valid(all_valid),
      .src_status(all_status),
      .src_crc_ok('0),
      .src_rnti_index('0),
      .src_engine(src_engine),
      .src_tag(src_tag),
      .src_metric('0),
      .src_tick_slot(src_tick_slot),
      .src_predicted('0),
      .src_observed('0),
      .src_done_slot('0),
      .src_start_offset('0),
      .src_payload('0),
      .rec_valid(rec_valid),
      .rec_data(rec_data)
  );

  // register master: the write channel holds its request until taken, ring
  // sizes stay small
  always_ff @(posedge clk) begin
    if (started && !$past(rst)) begin
      if ($past(s_axil_awvalid && !s_axil_awready)) begin
        assume (s_axil_awvalid && s_axil_awaddr == $past(s_axil_awaddr));
      end
      if ($past(s_axil_wvalid && !s_axil_wready)) begin
        assume (s_axil_wvalid && s_axil_wdata == $past(s_axil_wdata) &&
                s_axil_wstrb == $past(s_axil_wstrb));
      end
    end
  end

  wire [9:0] write_word = s_axil_awaddr[11:2];

  always_comb begin
    if (!started) assume (rst);
    if (s_axil_wvalid && (write_word == 10'h012 || write_word == 10'h01a || write_word == 10'h022)) begin
      assume (s_axil_wdata[3:0] <= 4'(SIZE_MAX));
    end

    // firmware leaves both submission rings' consumer indices to the block.
    // every completion-ring register is free to firmware, at any time
    if (s_axil_awvalid) assume (write_word != 10'h014 && write_word != 10'h01c);
  end

  // memory: reads answered in order, four beats a decode descriptor and two an
  // encode descriptor or payload, any response on any beat. beat 0 returns the
  // read address. a read's kind is the one given when it entered the address
  // register
  localparam int READS = 8;

  logic [READS-1:0][63:0] read_addr;
  logic [READS-1:0] read_short;
  logic [READS-1:0] read_payload;
  logic address_payload;
  logic address_short;
  logic [3:0] reads_out;
  logic [1:0] read_beat;
  logic read_error;
  logic [63:0] last_addr;
  logic last_error;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_final = read_beat == (read_short[0] ? 2'd1 : 2'd3);
  wire r_last = r_take && r_final;
  wire beat_error = m_axi_rresp != 2'b00;
  wire head_payload = read_payload[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_out <= '0;
      read_beat <= '0;
      read_error <= 1'b0;
      last_error <= 1'b1;
      address_payload <= 1'b0;
      address_short <= 1'b0;
    end else begin
      if (pay_issue || dec_reserve || enc_reserve) begin
        address_payload <= pay_issue;
        address_short <= !dec_reserve;
      end
      if (r_last) begin
        for (int i = 0; i < READS - 1; i++) begin
          read_addr[i] <= read_addr[i+1];
          read_short[i] <= read_short[i+1];
          read_payload[i] <= read_payload[i+1];
        end
        last_addr <= read_addr[0];
        last_error <= read_error || beat_error;
      end
      if (ar_take) begin
        read_addr[reads_out-4'(r_last)] <= m_axi_araddr;
        read_short[reads_out-4'(r_last)] <= address_short;
        read_payload[reads_out-4'(r_last)] <= address_payload;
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

  // write bursts: the response comes after the address and all four beats
  logic [3:0] aw_count;
  logic [3:0] w_done_count;
  logic [1:0] write_beat;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= '0;
      w_done_count <= '0;
      write_beat <= '0;
    end else begin
      aw_count <= aw_count + 4'(aw_take) - 4'(b_take);
      w_done_count <= w_done_count + 4'(w_take && write_beat == 2'd3) - 4'(b_take);
      if (w_take) write_beat <= write_beat + 2'd1;
    end
  end

  always_comb begin
    if (m_axi_bvalid) assume (aw_count != 4'd0 && w_done_count != 4'd0);
  end

  // decode job layer: a pop takes a delivered descriptor from the queue, and
  // every record finishes a popped job
  logic [15:0] delivered_count;
  logic [15:0] popped_count;
  logic [15:0] dec_made_count;

  wire [4:0] dec_made_now = made_now - 5'(enc_made_now);

  always_ff @(posedge clk) begin
    if (rst) begin
      delivered_count <= '0;
      popped_count <= '0;
      made_count <= '0;
      dec_made_count <= '0;
    end else begin
      delivered_count <= delivered_count + 16'(dec_desc_valid);
      popped_count <= popped_count + 16'(dec_queue_pop);
      made_count <= made_count + 16'(made_now);
      dec_made_count <= dec_made_count + 16'(dec_made_now);
    end
  end

  always_comb begin
    if (dec_queue_pop) assume (popped_count != delivered_count);
    assume (16'(dec_made_now) <= popped_count - dec_made_count);
  end

  // encoder: a pop takes a delivered encode descriptor, a popped job may ask
  // for one payload read (at the payload's number), and
  // every popped job yields one record within ENC_DELAY cycles of becoming the
  // oldest job without one
  logic [15:0] enc_delivered_count;
  logic [15:0] enc_popped_count;
  logic [15:0] pay_issued_count;
  logic [15:0] pay_done_count;
  logic pay_second;
  logic [3:0] enc_wait;

  assign pay_address = {1'b1, 42'd0, pay_issued_count};

  wire enc_waiting = enc_popped_count != enc_made_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      enc_delivered_count <= '0;
      enc_popped_count <= '0;
      enc_made_count <= '0;
      pay_issued_count <= '0;
      pay_done_count <= '0;
      pay_second <= 1'b0;
      enc_wait <= '0;
    end else begin
      enc_delivered_count <= enc_delivered_count + 16'(enc_desc_valid);
      enc_popped_count <= enc_popped_count + 16'(enc_queue_pop);
      enc_made_count <= enc_made_count + 16'(enc_made_now);
      pay_issued_count <= pay_issued_count + 16'(pay_issue);
      if (pay_beat) begin
        pay_second <= !pay_second;
        if (pay_second) pay_done_count <= pay_done_count + 16'd1;
      end
      enc_wait <= (enc_waiting && enc_made_now == 3'd0) ? enc_wait + 4'd1 : 4'd0;
    end
  end

  always_comb begin
    if (enc_queue_pop) assume (enc_popped_count != enc_delivered_count);
    assume (16'(enc_made_now) <= enc_popped_count - enc_made_count);
    if (enc_waiting && enc_wait >= 4'(ENC_DELAY)) assume (enc_made_now != 3'd0);
    if (pay_valid) assume (pay_issued_count != enc_popped_count);
  end

  // checks on the fetch side: descriptors of each ring leave in ring order from
  // its consumer index, never one whose read failed, and at most eight reads
  // are outstanding. payload beats, and only they, reach the encoder in issue
  // order
  wire [57:0] ring_mask = (58'd1 << dec_size) - 58'd1;
  wire [57:0] enc_mask = (58'd1 << enc_size) - 58'd1;
  wire [57:0] cpl_mask = (58'd1 << cpl_size) - 58'd1;

  a_reads_outstanding : assert property (@(posedge clk)
      !checking || !ar_take || reads_out < 4'(READS));
  a_read_length : assert property (@(posedge clk)
      !checking || !ar_take || m_axi_arlen == (address_short ? 8'd1 : 8'd3));
  a_desc_in_order : assert property (@(posedge clk)
      !checking || !dec_desc_valid ||
      (dec_desc_data[63:0] == {dec_base + (58'(dec_cons) & ring_mask), 6'd0} &&
       last_addr == dec_desc_data[63:0]));
  a_desc_good : assert property (@(posedge clk) !checking || !dec_desc_valid || !last_error);
  a_enc_desc_in_order : assert property (@(posedge clk)
      !checking || !enc_desc_valid ||
      (enc_desc_data[63:0] == {enc_base + (58'(enc_cons) & enc_mask), 6'd0} &&
       last_addr == enc_desc_data[63:0]));
  a_enc_desc_good : assert property (@(posedge clk) !checking || !enc_desc_valid || !last_error);
  a_pay_beat_kind : assert property (@(posedge clk)
      !checking || pay_beat == (r_take && head_payload));
  a_pay_beat_order : assert property (@(posedge clk)
      !checking || !pay_beat || pay_second ||
      pay_beat_data[63:0] == {1'b1, 42'd0, pay_done_count, 5'd0});
  a_pay_beat_error : assert property (@(posedge clk)
      !checking || !pay_beat || pay_beat_error == beat_error);

  // checks on the completion side: records reach memory in production order,
  // each once, at consecutive slots from the producer index, never over a
  // record that firmware has not consumed. encoder records reach it in the
  // encoder's order, each once, and each write response returns the result
  // credit of its record's ring
  logic [15:0] written_count;
  logic [15:0] enc_written_count;
  logic [15:0] slot_index;
  logic [3:0] writes_out;
  logic [3:0] write_kind;
  logic [2:0] kinds_held;

  wire w_first = w_take && write_beat == 2'd0;
  wire w_encode = m_axi_wdata[`FSL_STATUS_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      written_count <= '0;
      enc_written_count <= '0;
      writes_out <= '0;
      kinds_held <= '0;
    end else begin
      if (w_first) written_count <= written_count + 16'd1;
      if (w_first && w_encode) enc_written_count <= enc_written_count + 16'd1;
      writes_out <= writes_out + 4'(aw_take) - 4'(b_take);
      if (b_take) write_kind <= write_kind >> 1;
      if (w_first) write_kind[kinds_held-3'(b_take)] <= w_encode;
      kinds_held <= kinds_held + 3'(w_first) - 3'(b_take);
    end
  end

  assign slot_index = cpl_prod + 16'(writes_out);

  wire [15:0] slot_ahead = slot_index - cpl_cons;

  a_record_order : assert property (@(posedge clk)
      !checking || !w_first || m_axi_wdata[31:16] == written_count);
  a_record_made : assert property (@(posedge clk)
      !checking || !w_first || written_count != made_count);
  a_enc_record_order : assert property (@(posedge clk)
      !checking || !w_first || !w_encode || m_axi_wdata[79:64] == enc_written_count);
  a_enc_record_made : assert property (@(posedge clk)
      !checking || !w_first || !w_encode || enc_written_count != enc_made_count);
  a_credit_return : assert property (@(posedge clk)
      !checking || (enc_result_return == (b_take && kinds_held != 3'd0 && write_kind[0]) &&
                    dec_result_return == (b_take && kinds_held != 3'd0 && !write_kind[0])));
  a_record_slot : assert property (@(posedge clk)
      !checking || !aw_take ||
      m_axi_awaddr == {cpl_base + (58'(slot_index) & cpl_mask), 6'd0});
  a_record_room : assert property (@(posedge clk)
      !checking || !aw_take || 17'(slot_ahead) < (17'd1 << cpl_size));
  a_in_flight : assert property (@(posedge clk)
      !checking || 16'(made_count - written_count) <= 16'd8);

  // CPL_BUSY, read from STATUS, is set while a descriptor read is outstanding
  // or a delivered job's record write is unanswered
  logic [15:0] answered_count;
  logic status_read_reg;
  logic expect_busy_reg;

  wire jobs_open = reads_out != 4'd0 ||
      16'(delivered_count + enc_delivered_count) != answered_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      answered_count <= '0;
      status_read_reg <= 1'b0;
      expect_busy_reg <= 1'b0;
    end else begin
      answered_count <= answered_count + 16'(b_take);
      status_read_reg <= s_axil_arvalid && s_axil_arready;
      expect_busy_reg <= jobs_open;
    end
  end

  a_busy_open : assert property (@(posedge clk)
      !checking || !status_read_reg || !expect_busy_reg || (s_axil_rvalid && s_axil_rdata[4]));

  always_comb begin
    if (COVERS && checking) begin
      c_encode_second : cover (w_first && w_encode && written_count == 16'd1 && enc_written_count == 16'd0);
      c_enc_record_written : cover (b_take && kinds_held != 3'd0 && write_kind[0]);
      c_enc_fetch_error : cover (enc_fetch_error && enc_delivered_count != 16'd0);
      c_pay_error : cover (pay_beat && pay_beat_error && pay_second);
      c_ring_full : cover (aw_take && 17'(slot_ahead) + 17'd1 == (17'd1 << cpl_size) &&
                           cpl_size != 4'd0);
      c_two_rings_reading : cover (enc_desc_valid && reads_out != 4'd0 && !head_payload &&
                                   !read_short[0]);
    end
  end

endmodule
