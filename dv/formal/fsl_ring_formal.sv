`include "fsl_defs.vh"

module fsl_ring_formal #(
    parameter int ENGINES = 2,
    parameter int SIZE_MAX = 2,
    parameter bit ENCODER = 0,
    parameter int COVERS = 1,
    parameter bit INVARIANTS = 1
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
  localparam int WINDOW = 8;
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

  // records: each carries its production number as its tag, in source order
  // within a cycle. an encoder record carries its class in STATUS and its job's
  // number in TICK_SLOT. every record's kind, job and class are kept by
  // production number
  localparam logic [3:0] CLASS_STATUS[3] = '{`FSL_STATUS_LATE, `FSL_STATUS_BUS_ERROR, `FSL_STATUS_DONE};

  logic [15:0] made_count;
  logic [15:0] dec_made_count;
  logic [15:0] enc_made_count;
  logic [SOURCES-1:0] all_valid;
  logic [SOURCES*`FSL_STATUS_W-1:0] all_status;
  logic [SOURCES*16-1:0] src_tag;
  logic [SOURCES*2-1:0] src_engine;
  logic [SOURCES*32-1:0] src_tick_slot;
  logic [4:0] made_now;
  logic [4:0] dec_made_now;
  logic [1:0] pick[3];
  logic [SLOTS-1:0] slot_valid;
  logic [15:0] slot_job[SLOTS];
  logic [1:0] slot_class[SLOTS];

  always_comb begin
    made_now = '0;
    for (int s = 0; s < SOURCES; s++) begin
      all_valid[s] = (s < DEC_SOURCES) ? src_valid[s] : enc_src_valid[s-DEC_SOURCES];
      src_tag[16*s+:16] = made_count + 16'(made_now);
      src_engine[2*s+:2] = (s == 0 || s >= DEC_SOURCES) ? 2'd0 : 2'(s - 1);
      all_status[4*s+:4] = (s < DEC_SOURCES) ? 4'd0 : CLASS_STATUS[s-DEC_SOURCES];
      src_tick_slot[32*s+:32] = (s < DEC_SOURCES) ? 32'd0 : 32'(slot_job[pick[s-DEC_SOURCES]]);
      made_now = made_now + 5'(all_valid[s]);
    end
    dec_made_now = '0;
    for (int s = 0; s < DEC_SOURCES; s++) dec_made_now = dec_made_now + 5'(src_valid[s]);
    for (int t = 0; t < 3; t++) pick[t] = enc_pick[2*t+:2];
  end

  fsl_sched_record #(
      .ENGINES(ENGINES),
      .ENC_SOURCES(ENC_SOURCES)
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

  logic shadow_kind[WINDOW];
  logic [15:0] shadow_job[WINDOW];
  logic [1:0] shadow_class[WINDOW];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (all_valid[s]) begin
        shadow_kind[3'(src_tag[16*s+:16])] <= s >= DEC_SOURCES;
        shadow_job[3'(src_tag[16*s+:16])] <= src_tick_slot[32*s+:16];
        shadow_class[3'(src_tag[16*s+:16])] <= 2'(s - DEC_SOURCES);
      end
    end
  end

  // register master: the write channel holds its request until taken, ring
  // sizes stay small. every other ring register is free to firmware at any
  // time, and the block decides which writes it takes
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
  end

  // memory: reads answered in order, four beats a decode descriptor and two an
  // encode descriptor or payload, any response on any beat. beat 0 returns the
  // read address. a read's kind is the one given when it entered the address
  // register
  logic [READS-1:0][63:0] read_addr;
  logic [READS-1:0] read_short;
  logic [READS-1:0] read_payload;
  logic address_payload;
  logic address_short;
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

  // encoder stand-in: a pop takes a delivered encode descriptor and gives the
  // job a class and a free slot. job numbers are 16 bits, so no job waits for
  // its record while 32,767 later jobs are popped. a popped job may ask for one payload read.
  // the record of a job leaves its slot in any order that the specification
  // allows: a record of class c may pass the record of an earlier job only if
  // that job's class is later than c (refusal, then BUS_ERROR, then DONE)
  logic [15:0] enc_delivered_count;
  logic [15:0] enc_popped_count;
  logic [15:0] pay_issued_count;
  logic [15:0] pay_done_count;
  logic pay_second;
  logic [1:0] free_slot;
  logic enc_pick_legal;

  assign pay_address = {1'b1, 42'd0, pay_issued_count};

  // serial order of 16-bit job numbers
  function automatic logic earlier(input logic [15:0] first, input logic [15:0] second);
    return first != second && !(16'(second - first) >= 16'h8000);
  endfunction

  always_comb begin
    free_slot = '0;
    for (int u = SLOTS - 1; u >= 0; u--) if (!slot_valid[u]) free_slot = 2'(u);
    enc_pick_legal = 1'b1;
    for (int t = 0; t < 3; t++) begin
      if (enc_src_valid[t]) begin
        enc_pick_legal &= slot_valid[pick[t]] && slot_class[pick[t]] == 2'(t);
        for (int u = 0; u < SLOTS; u++) begin
          if (slot_valid[u] && 2'(u) != pick[t] && earlier(slot_job[u], slot_job[pick[t]])) begin
            enc_pick_legal &= slot_class[u] > 2'(t) ||
                (enc_src_valid[slot_class[u]] && pick[slot_class[u]] == 2'(u));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      enc_delivered_count <= '0;
      enc_popped_count <= '0;
      enc_made_count <= '0;
      pay_issued_count <= '0;
      pay_done_count <= '0;
      pay_second <= 1'b0;
      slot_valid <= '0;
    end else begin
      enc_delivered_count <= enc_delivered_count + 16'(enc_desc_valid);
      enc_popped_count <= enc_popped_count + 16'(enc_queue_pop);
      enc_made_count <= enc_made_count + 16'(made_now - dec_made_now);
      pay_issued_count <= pay_issued_count + 16'(pay_issue);
      if (pay_beat) begin
        pay_second <= !pay_second;
        if (pay_second) pay_done_count <= pay_done_count + 16'd1;
      end
      for (int t = 0; t < 3; t++) if (enc_src_valid[t]) slot_valid[pick[t]] <= 1'b0;
      if (enc_queue_pop) begin
        slot_valid[free_slot] <= 1'b1;
        slot_job[free_slot] <= enc_popped_count;
        slot_class[free_slot] <= enc_pop_class;
      end
    end
  end

  always_comb begin
    if (!ENCODER) assume (!enc_queue_pop && enc_src_valid == 3'd0 && !pay_valid);
    if (enc_queue_pop) begin
      assume (enc_popped_count != enc_delivered_count && enc_pop_class <= 2'd2 &&
              !slot_valid[free_slot]);
      for (int u = 0; u < SLOTS; u++) begin
        if (slot_valid[u]) assume (16'(enc_popped_count - slot_job[u]) < 16'h7fff);
      end
    end
    assume (enc_pick_legal);
    if (pay_valid) assume (pay_issued_count != enc_popped_count);
  end

  // checks on the fetch side: descriptors of each ring leave in ring order from
  // its consumer index, never one whose read failed, and at most eight reads
  // are outstanding. payload beats, and only they, reach the encoder in issue
  // order
  wire [57:0] dec_mask = (58'd1 << dec_size) - 58'd1;
  wire [57:0] enc_mask = (58'd1 << enc_size) - 58'd1;
  wire [57:0] cpl_mask = (58'd1 << cpl_size) - 58'd1;

  function automatic logic [63:0] ring_address(input logic ring, input logic [15:0] index);
    return ring ? {enc_base + (58'(index) & enc_mask), 6'd0} : {dec_base + (58'(index) & dec_mask), 6'd0};
  endfunction

  function automatic logic [63:0] payload_address(input logic [15:0] number);
    return {1'b1, 42'd0, number, 5'd0};
  endfunction

  a_reads_outstanding : assert property (@(posedge clk)
      !checking || !ar_take || reads_out < 4'(READS));
  a_read_length : assert property (@(posedge clk)
      !checking || !ar_take || m_axi_arlen == (address_short ? 8'd1 : 8'd3));
  a_desc_in_order : assert property (@(posedge clk)
      !checking || !dec_desc_valid || dec_desc_data[63:0] == ring_address(1'b0, dec_cons));
  a_desc_good : assert property (@(posedge clk) !checking || !dec_desc_valid || !last_error);
  a_enc_desc_in_order : assert property (@(posedge clk)
      !checking || !enc_desc_valid || enc_desc_data[63:0] == ring_address(1'b1, enc_cons));
  a_enc_desc_good : assert property (@(posedge clk) !checking || !enc_desc_valid || !last_error);
  a_pay_beat_kind : assert property (@(posedge clk)
      !checking || pay_beat == (r_take && head_payload));
  a_pay_beat_order : assert property (@(posedge clk)
      !checking || !pay_beat || pay_second || pay_beat_data[63:0] == payload_address(pay_done_count));
  a_pay_beat_error : assert property (@(posedge clk)
      !checking || !pay_beat || pay_beat_error == beat_error);

  // checks on the completion side: records reach memory in production order,
  // each once, at consecutive slots from the producer index, never over a
  // record that firmware has not consumed, and each write response returns the
  // result credit of its record's ring
  logic [15:0] written_count;
  logic [15:0] answered_count;

  wire w_first = w_take && write_beat == 2'd0;
  wire w_encode = m_axi_wdata[`FSL_STATUS_W];
  wire [15:0] slot_index = cpl_prod + 16'(aw_count);
  wire [15:0] slot_ahead = slot_index - cpl_cons;
  wire [63:0] slot_address = {cpl_base + (58'(slot_index) & cpl_mask), 6'd0};
  wire answered_kind = shadow_kind[3'(answered_count)];

  always_ff @(posedge clk) begin
    if (rst) begin
      written_count <= '0;
      answered_count <= '0;
    end else begin
      if (w_first) written_count <= written_count + 16'd1;
      answered_count <= answered_count + 16'(b_take);
    end
  end

  a_record_order : assert property (@(posedge clk)
      !checking || !w_first || m_axi_wdata[31:16] == written_count);
  a_record_made : assert property (@(posedge clk)
      !checking || !w_first || written_count != made_count);
  a_record_slot : assert property (@(posedge clk)
      !checking || !aw_take || m_axi_awaddr == slot_address);
  a_record_room : assert property (@(posedge clk)
      !checking || !aw_take || 17'(slot_ahead) < (17'd1 << cpl_size));
  a_credit_return : assert property (@(posedge clk)
      !checking || (enc_result_return == (b_take && answered_kind) &&
                    dec_result_return == (b_take && !answered_kind)));

  // encode records follow the rule on the job picked by enc_mark at its pop: no
  // later job's record of the same or a later class is written before it, and
  // its record carries its own class. as the mark is free, this covers every
  // pair of encode jobs. the mark is released when its record is written
  logic [1:0] marked_state;
  logic [15:0] marked_job;
  logic [1:0] marked_class;
  logic marked_made;
  logic [15:0] marked_index;

  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_OPEN = 2'd1;

  wire [15:0] write_job = m_axi_wdata[79:64];
  wire [3:0] write_status = m_axi_wdata[3:0];
  wire [1:0] write_class = (write_status == `FSL_STATUS_DONE) ? 2'd2 :
      (write_status == `FSL_STATUS_BUS_ERROR) ? 2'd1 : 2'd0;
  wire write_marked = w_first && w_encode && write_job == marked_job && marked_state != MARK_NONE;
  logic marked_made_now;
  logic [15:0] marked_index_now;

  always_comb begin
    marked_made_now = 1'b0;
    marked_index_now = marked_index;
    for (int t = 0; t < 3; t++) begin
      if (ENCODER && enc_src_valid[t] && slot_job[pick[t]] == marked_job) begin
        marked_made_now = 1'b1;
        marked_index_now = src_tag[16*(DEC_SOURCES+t)+:16];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      marked_state <= MARK_NONE;
      marked_made <= 1'b0;
    end else begin
      if (marked_state == MARK_NONE && enc_queue_pop && enc_mark) begin
        marked_state <= MARK_OPEN;
        marked_job <= enc_popped_count;
        marked_class <= enc_pop_class;
      end
      if (marked_state == MARK_OPEN && !marked_made && marked_made_now) begin
        marked_made <= 1'b1;
        marked_index <= marked_index_now;
      end
      if (write_marked) begin
        marked_state <= MARK_NONE;
        marked_made <= 1'b0;
      end
    end
  end

  a_enc_rule : assert property (@(posedge clk)
      !checking || !(w_first && w_encode && marked_state == MARK_OPEN && earlier(marked_job, write_job) &&
                     write_class >= marked_class));
  a_enc_once : assert property (@(posedge clk)
      !checking || !write_marked || (marked_state == MARK_OPEN && write_class == marked_class));
  a_enc_popped : assert property (@(posedge clk)
      !checking || !(w_first && w_encode) || earlier(write_job, enc_popped_count));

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

  wire [15:0] delivered_all = delivered_count + enc_delivered_count;
  wire jobs_open = descriptor_reads || delivered_all != answered_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_read_reg <= 1'b0;
      expect_busy_reg <= 1'b0;
    end else begin
      status_read_reg <= s_axil_arvalid && s_axil_arready;
      expect_busy_reg <= jobs_open;
    end
  end

  a_busy_open : assert property (@(posedge clk)
      !checking || !status_read_reg || !expect_busy_reg || (s_axil_rvalid && s_axil_rdata[4]));

  // induction strengthening, each term also proved. the fetch unit's order
  // queue holds the reads that memory has not finished, in the memory's
  // order, with the read in the address register last. the reads of a ring
  // that are not doomed are for its slots from the consumer index on
  wire [3:0] dec_issued = u_dma.u_fetch.issued_reg[0];
  wire [3:0] enc_issued = u_dma.u_fetch.issued_reg[1];
  wire [3:0] dec_doomed = u_dma.u_fetch.doomed_reg[0];
  wire [3:0] enc_doomed = u_dma.u_fetch.doomed_reg[1];
  wire [3:0] payload_count = u_dma.u_fetch.payload_reg;
  wire [3:0] order_count = u_dma.u_fetch.order_count_reg;
  wire [2:0] order_head = u_dma.u_fetch.order_head_reg;
  wire [7:0] order_ring = u_dma.u_fetch.order_reg;
  wire [7:0] order_payload = u_dma.u_fetch.order_payload_reg;
  wire fetch_retire = u_dma.u_fetch.retire_reg;
  wire retire_ring = u_dma.u_fetch.retire_ring_reg;
  wire fetch_address_valid = u_dma.u_fetch.address_valid_reg;
  wire [63:0] first_beat = u_dma.u_fetch.beat0_reg[63:0];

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
      logic [63:0] address;

      ring = order_ring[3'(order_head + 3'(i))];
      payload = order_payload[3'(order_head + 3'(i))];
      position = payload ? payload_reads : ring_reads[ring];
      address = (4'(i) < reads_out) ? read_addr[i] : m_axi_araddr;
      if (4'(i) < order_count) begin
        fetch_ok &= ENCODER || (!ring && !payload);
        if (4'(i) < reads_out) begin
          fetch_ok &= read_payload[i] == payload && read_short[i] == (payload || ring);
        end else begin
          fetch_ok &= address_payload == payload && address_short == (payload || ring) &&
              m_axi_arlen == ((payload || ring) ? 8'd1 : 8'd3);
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
                    order_count == reads_out + 4'(fetch_address_valid) &&
                    order_count <= 4'(READS) && reads_out <= 4'(READS) &&
                    3'(u_dma.u_fetch.order_tail_reg - order_head) == 3'(order_count) &&
                    dec_doomed <= dec_issued && enc_doomed <= enc_issued &&
                    pay_issued_count == pay_done_count + 16'(payload_count)));
  a_fetch_beats : assert property (@(posedge clk)
      !INVARIANTS || !checking || (u_dma.u_fetch.beat_reg == read_beat && u_dma.u_fetch.error_reg == read_error &&
                    (reads_out != 4'd0 || (read_beat == 2'd0 && !read_error)) &&
                    (!read_short[0] || reads_out == 4'd0 || read_beat <= 2'd1) &&
                    pay_second == (reads_out != 4'd0 && read_payload[0] && read_beat == 2'd1) &&
                    (!fetch_retire || (read_beat == 2'd0 && u_dma.u_fetch.retire_error_reg == last_error))));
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
                    (reads_out == 4'd0 || read_beat == 2'd0 || read_payload[0] ||
                     first_beat == read_addr[0])));

  // every stage of the record path holds its records at their production
  // numbers, oldest first: the writer's data and address stages, the result
  // queue (output buffer, RAM read in flight, RAM), the staging register, the
  // merge's output register and its buffer
  wire data_staged = u_dma.u_record.data_staged_reg;
  wire address_staged = u_dma.u_record.address_staged_reg;
  wire address_done = u_dma.u_record.address_done_reg;
  wire record_address_valid = u_dma.u_record.address_valid_reg;
  wire [2:0] writer_pending = u_dma.u_record.pending_reg;
  wire [1:0] kind_head = u_dma.u_record.kind_head_reg;
  wire [3:0] writer_kinds = u_dma.u_record.kind_reg;
  wire staged_valid = u_dma.u_record.staged_valid_reg;
  wire [4:0] queue_count = u_dma.u_record.u_queue.count_reg;
  wire [1:0] buffer_count = u_dma.u_record.u_queue.g_ram.buffer_count_reg;
  wire buffer_read = u_dma.u_record.u_queue.g_ram.buffer_read_ptr_reg;
  wire in_flight = u_dma.u_record.u_queue.g_ram.in_flight_reg;
  wire [4:0] ram_count = u_dma.u_record.u_queue.g_ram.ram_count_reg;
  wire [3:0] ram_read = u_dma.u_record.u_queue.g_ram.ram_read_ptr_reg;
  wire [4:0] merge_held = u_record.write_ptr_reg - u_record.read_ptr_reg;
  wire [3:0] merge_read = u_record.read_ptr_reg[3:0];
  wire [415:0] buffer_words[2];
  wire [415:0] ram_words[16];
  wire [389:0] merge_entries[16];

  assign buffer_words[0] = u_dma.u_record.u_queue.g_ram.buffer_reg[0];
  assign buffer_words[1] = u_dma.u_record.u_queue.g_ram.buffer_reg[1];

  for (genvar i = 0; i < 16; i++) begin : g_words
    assign ram_words[i] = u_dma.u_record.u_queue.g_ram.u_ram.g_flops.memory[i];
    if (MERGE_BANKS == 4) begin : g_four
      assign merge_entries[i] = u_record.g_bank[i%4].entry_reg[i/4];
    end else begin : g_eight
      assign merge_entries[i] = u_record.g_bank[i%8].entry_reg[i/8];
    end
  end

  wire [15:0] first_index = written_count - 16'(data_staged && write_beat != 2'd0);
  wire [15:0] address_index = written_count + 16'(data_staged && write_beat == 2'd0);
  wire [15:0] queue_index = address_index + 16'(address_staged);
  wire [15:0] staged_index = queue_index + 16'(queue_count);
  wire [15:0] output_index = staged_index + 16'(staged_valid);
  wire [15:0] merge_index = output_index + 16'(rec_valid);

  // a record as the writer stores it and as the merge stores it, against the
  // kind, job and class kept for its production number
  function automatic logic record_ok(input logic [15:0] tag, input logic kind, input logic [15:0] job,
                                     input logic [3:0] status, input logic [15:0] index);
    return tag == index && kind == shadow_kind[3'(index)] &&
        (!kind || (job == shadow_job[3'(index)] && status == CLASS_STATUS[shadow_class[3'(index)]]));
  endfunction

  function automatic logic stored_ok(input logic [415:0] data, input logic [15:0] index);
    return record_ok(data[31:16], data[4], data[79:64], data[3:0], index);
  endfunction

  function automatic logic fields_ok(input logic [389:0] data, input logic [15:0] index);
    return record_ok(data[379:364], data[385], data[335:320], data[389:386], index);
  endfunction

  a_writer_stages : assert property (@(posedge clk)
      !INVARIANTS || !checking || (u_dma.u_record.beat_reg == write_beat && (data_staged || write_beat == 2'd0) &&
                    (!address_done || address_staged) &&
                    (!record_address_valid || (address_staged && !address_done)) &&
                    writer_pending == 3'(aw_count) + 3'(record_address_valid) &&
                    aw_count == w_done_count + 4'(data_staged) + 4'(address_staged && address_done) &&
                    2'(u_dma.u_record.kind_tail_reg - kind_head) == 2'(writer_pending) &&
                    writer_pending <= 3'd4 && aw_count <= 4'd4 && w_done_count <= aw_count &&
                    (!record_address_valid || m_axi_awaddr == slot_address)));
  // while the writer may start an address, its address pipeline holds the
  // address of the next completion slot
  wire writer_ready = address_staged && !address_done && !record_address_valid && cpl_enable &&
      u_dma.u_record.spacing_reg == 2'b00 && writer_pending != 3'd4;
  wire [15:0] writer_index = cpl_prod + 16'(writer_pending);

  a_writer_ready : assert property (@(posedge clk)
      !INVARIANTS || !checking || !writer_ready ||
      {u_dma.u_record.address_reg, 6'd0} == {cpl_base + (58'(writer_index) & cpl_mask), 6'd0});
  a_queue_counts : assert property (@(posedge clk)
      !INVARIANTS || !checking || (queue_count == 5'(buffer_count) + 5'(in_flight) + ram_count &&
                    queue_count <= 5'd8 && ram_count <= 5'd16 && buffer_count <= 2'd2 &&
                    u_dma.u_record.u_queue.full_reg == queue_count[4] &&
                    5'(buffer_count) + 5'(in_flight) <= 5'd2 &&
                    (ram_count == '0 || 5'(buffer_count) + 5'(in_flight) == 5'd2) &&
                    u_dma.u_record.u_queue.g_ram.buffer_write_ptr_reg == (buffer_read ^ buffer_count[0]) &&
                    4'(u_dma.u_record.u_queue.g_ram.ram_write_ptr_reg - ram_read) == 4'(ram_count)));
  a_record_counts : assert property (@(posedge clk)
      !INVARIANTS || !checking || (made_count == merge_index + 16'(merge_held) && merge_held <= 5'd8 &&
                    16'(written_count - answered_count) == 16'(w_done_count) +
                        16'(data_staged && write_beat != 2'd0)));

  logic records_ok;

  always_comb begin
    records_ok = 1'b1;
    if (data_staged) records_ok &= stored_ok(u_dma.u_record.data_record_reg, first_index);
    if (address_staged) records_ok &= stored_ok(u_dma.u_record.address_record_reg, address_index);
    if (buffer_count != 2'd0) records_ok &= stored_ok(buffer_words[buffer_read], queue_index);
    if (buffer_count == 2'd2) records_ok &= stored_ok(buffer_words[!buffer_read], queue_index + 16'd1);
    if (in_flight) begin
      records_ok &= stored_ok(u_dma.u_record.u_queue.g_ram.u_ram.g_flops.rdata_reg,
                              queue_index + 16'(buffer_count));
    end
    for (int e = 0; e < 16; e++) begin
      logic [3:0] ram_place;
      logic [3:0] merge_place;

      ram_place = 4'(4'(e) - ram_read);
      merge_place = 4'(4'(e) - merge_read);
      if (5'(ram_place) < ram_count) begin
        records_ok &= stored_ok(ram_words[e], queue_index + 16'(buffer_count) + 16'(in_flight) +
                                16'(ram_place));
      end
      if (5'(merge_place) < merge_held) begin
        records_ok &= fields_ok(merge_entries[e], merge_index + 16'(merge_place));
      end
    end
    if (staged_valid) records_ok &= stored_ok(u_dma.u_record.staged_data_reg, staged_index);
    if (rec_valid) records_ok &= stored_ok({rec_data[447:256], rec_data[223:0]}, output_index);
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < writer_pending) begin
        records_ok &= writer_kinds[2'(kind_head + 2'(i))] == shadow_kind[3'(answered_count + 16'(i))];
      end
    end
  end

  a_records_held : assert property (@(posedge clk) !INVARIANTS || !checking || records_ok);

  // completion slots: the credit unit's reserved count is every read issued
  // and every delivered job whose record is unanswered, and these fit in the
  // ring with the records that firmware has not consumed
  wire [15:0] reserved = 16'(dec_issued) + 16'(enc_issued) + 16'(delivered_all - answered_count);
  wire [15:0] unconsumed = cpl_prod - cpl_cons;

  a_reserved_count : assert property (@(posedge clk)
      !INVARIANTS || !checking || (u_regs.u_credit.cpl_pending_reg == 9'(reserved) &&
                    made_count == dec_made_count + enc_made_count &&
                    16'(delivered_count - popped_count) <= reserved &&
                    16'(popped_count - dec_made_count) <= reserved &&
                    16'(enc_delivered_count - enc_popped_count) <= reserved &&
                    16'(enc_popped_count - enc_made_count) <= reserved &&
                    16'(made_count - answered_count) <= reserved &&
                    16'(made_count - written_count) <= 16'(made_count - answered_count) &&
                    dec_size <= 4'(SIZE_MAX) && enc_size <= 4'(SIZE_MAX) && cpl_size <= 4'(SIZE_MAX) &&
                    (reserved == '0 || 17'(unconsumed) + 17'(reserved) <= (17'd1 << cpl_size))));

  // the encoder stand-in's slots hold the popped jobs without a record, and the
  // marked job is in a slot until its record is made, then in flight at its
  // production number until written
  logic slots_ok;
  logic [2:0] slots_used;

  always_comb begin
    slots_ok = 1'b1;
    slots_used = '0;
    for (int u = 0; u < SLOTS; u++) begin
      if (slot_valid[u]) begin
        slots_used = slots_used + 3'd1;
        slots_ok &= earlier(slot_job[u], enc_popped_count) && slot_class[u] <= 2'd2 &&
            !(marked_state != MARK_NONE && slot_job[u] == marked_job &&
              (marked_made || slot_class[u] != marked_class));
        for (int v = 0; v < SLOTS; v++) begin
          if (v != u && slot_valid[v]) slots_ok &= slot_job[u] != slot_job[v];
        end
      end
    end
    slots_ok &= 16'(slots_used) == 16'(enc_popped_count - enc_made_count);
    if (marked_state != MARK_NONE) slots_ok &= earlier(marked_job, enc_popped_count);
    if (marked_state == MARK_NONE) slots_ok &= !marked_made;
    if (marked_state == MARK_OPEN && !marked_made) begin
      logic found;
      found = 1'b0;
      for (int u = 0; u < SLOTS; u++) found |= slot_valid[u] && slot_job[u] == marked_job;
      slots_ok &= found;
    end
    if (marked_state == MARK_OPEN && marked_made) begin
      slots_ok &= 16'(marked_index - written_count) < 16'(made_count - written_count) &&
          shadow_kind[3'(marked_index)] && shadow_job[3'(marked_index)] == marked_job &&
          shadow_class[3'(marked_index)] == marked_class;
    end
    slots_ok &= marked_state <= MARK_OPEN;
    for (int i = 0; i < WINDOW; i++) begin
      logic [15:0] kept;

      kept = answered_count + 16'(i);
      if (16'(i) < 16'(made_count - answered_count) && shadow_kind[3'(kept)]) begin
        slots_ok &= ENCODER && shadow_class[3'(kept)] <= 2'd2;
      end
    end
    for (int i = 0; i < WINDOW; i++) begin
      logic [15:0] index;
      index = written_count + 16'(i);
      if (16'(i) < 16'(made_count - written_count) && shadow_kind[3'(index)]) begin
        slots_ok &= earlier(shadow_job[3'(index)], enc_popped_count);
        if (marked_state == MARK_OPEN && shadow_job[3'(index)] == marked_job) begin
          slots_ok &= marked_made && marked_index == index;
        end
        if (marked_state == MARK_OPEN && earlier(marked_job, shadow_job[3'(index)]) &&
            shadow_class[3'(index)] >= marked_class) begin
          slots_ok &= marked_made && 16'(marked_index - written_count) < 16'(i);
        end
      end
    end
  end

  a_encoder_slots : assert property (@(posedge clk) !INVARIANTS || !checking || slots_ok);

  always_comb begin
    if (COVERS == 1 && checking) begin
      c_idle_read : cover (status_read_reg && !s_axil_rdata[4] && answered_count == 16'd1);
      c_record_written : cover (b_take && written_count == 16'd2);
      c_ring_full : cover (aw_take && 17'(slot_ahead) + 17'd1 == (17'd1 << cpl_size) &&
                           cpl_size != 4'd0);
      c_fetch_error : cover (dec_fetch_error && delivered_count != 16'd0);
      if (ENCODER) begin
        c_encode_second : cover (w_first && w_encode && written_count == 16'd1);
        c_enc_record_written : cover (b_take && answered_kind);
        c_enc_fetch_error : cover (enc_fetch_error && enc_delivered_count != 16'd0);
        c_pay_error : cover (pay_beat && pay_beat_error && pay_second);
        c_two_rings_reading : cover (enc_desc_valid && reads_out != 4'd0 && !head_payload &&
                                     !read_short[0]);
        c_enc_overtake : cover (w_first && w_encode && marked_state == MARK_OPEN &&
                                earlier(marked_job, write_job));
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
