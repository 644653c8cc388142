`include "fsl_defs.vh"

module fsl_top #(
    parameter ENGINES = 2,
    parameter DEC_N_MAX = 512,
    parameter DEC_UPLINK = 0,
    parameter LIST_SIZE = 8,
    parameter CYCLE_W = 32
) (
    input clk,
    input rst,

    // radio timer and interrupt
    input [31:0] slot_time,
    input symbol_strobe,
    output irq,

    // registers
    input [11:0] s_axil_awaddr,
    input s_axil_awvalid,
    output s_axil_awready,
    input [31:0] s_axil_wdata,
    input [3:0] s_axil_wstrb,
    input s_axil_wvalid,
    output s_axil_wready,
    output [1:0] s_axil_bresp,
    output s_axil_bvalid,
    input s_axil_bready,
    input [11:0] s_axil_araddr,
    input s_axil_arvalid,
    output s_axil_arready,
    output [31:0] s_axil_rdata,
    output [1:0] s_axil_rresp,
    output s_axil_rvalid,
    input s_axil_rready,

    // soft bits from the demapper
    input [16*`FSL_LLR_IN_W-1:0] s_axis_llr_tdata,
    input [15:0] s_axis_llr_tuser,
    input s_axis_llr_tlast,
    input s_axis_llr_tvalid,
    output s_axis_llr_tready,

    // descriptors, payloads and records
    output [63:0] m_axi_araddr,
    output [3:0] m_axi_arid,
    output [7:0] m_axi_arlen,
    output [2:0] m_axi_arsize,
    output [1:0] m_axi_arburst,
    output [3:0] m_axi_arcache,
    output [2:0] m_axi_arprot,
    output m_axi_arvalid,
    input m_axi_arready,
    input [127:0] m_axi_rdata,
    input [3:0] m_axi_rid,
    input [1:0] m_axi_rresp,
    input m_axi_rlast,
    input m_axi_rvalid,
    output m_axi_rready,
    output [63:0] m_axi_awaddr,
    output [3:0] m_axi_awid,
    output [7:0] m_axi_awlen,
    output [2:0] m_axi_awsize,
    output [1:0] m_axi_awburst,
    output [3:0] m_axi_awcache,
    output [2:0] m_axi_awprot,
    output m_axi_awvalid,
    input m_axi_awready,
    output [127:0] m_axi_wdata,
    output [15:0] m_axi_wstrb,
    output m_axi_wlast,
    output m_axi_wvalid,
    input m_axi_wready,
    input [3:0] m_axi_bid,
    input [1:0] m_axi_bresp,
    input m_axi_bvalid,
    output m_axi_bready,

    // coded bits to the modulator
    output [63:0] m_axis_enc_tdata,
    output [15:0] m_axis_enc_tuser,
    output m_axis_enc_tlast,
    output m_axis_enc_tvalid,
    input m_axis_enc_tready
);

  localparam ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam CH_AW = $clog2(DEC_N_MAX / 16);
  localparam SCH_DEPTH = 384;
  localparam SCH_AW = $clog2(SCH_DEPTH);
  localparam LM_AW = $clog2(DEC_N_MAX / 8);

  // registers and rings
  wire [31:0] cycle;
  wire strobe_seen;
  wire [31:0] strobe_cycle;
  wire [31:0] strobe_slot;
  wire err_timing;
  wire dec_queue_pop;
  wire enc_queue_pop;
  wire dec_rec_valid;
  wire [511:0] dec_rec_data;
  wire dec_rec_hold;
  wire late_leave;
  wire dec_enable;
  wire dec_halted;
  wire [57:0] dec_base;
  wire [3:0] dec_size;
  wire [15:0] dec_prod;
  wire [15:0] dec_cons;
  wire enc_enable;
  wire enc_halted;
  wire [57:0] enc_base;
  wire [3:0] enc_size;
  wire [15:0] enc_prod;
  wire [15:0] enc_cons;
  wire cpl_enable;
  wire [57:0] cpl_base;
  wire [3:0] cpl_size;
  wire [15:0] cpl_prod;
  wire [15:0] cpl_cons_unused;
  wire dec_busy;
  wire enc_busy;
  wire cpl_busy;
  wire dec_cons_advance;
  wire enc_cons_advance;
  wire cpl_prod_advance;
  wire dec_fetch_error;
  wire enc_fetch_error;
  wire record_write_error;
  wire dec_reserve;
  wire enc_reserve;
  wire dec_discard;
  wire enc_discard;
  wire dec_result_return;
  wire enc_result_return;
  wire dec_can_reserve;
  wire enc_can_reserve;
  wire fw_release_valid;
  wire [15:0] fw_release_seq;
  wire [15:0] occ_watermark;
  wire occ_watermark_valid;
  wire [31:0] occ_drops;
  wire [7:0] occ_status;
  wire [31:0] occ_seq;
  wire llr_overflow;

  // valid and ready ports of the units
  wire s_axil_awready_unit;
  wire s_axil_wready_unit;
  wire s_axil_bvalid_unit;
  wire s_axil_arready_unit;
  wire s_axil_rvalid_unit;
  wire s_axis_llr_tready_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_rready_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_bready_unit;
  wire m_axis_enc_tvalid_unit;

  // The units reset from registered copies of rst, so on the first cycle of rst their
  // valids and readies still run. The ports are held low from that cycle on.
  assign s_axil_awready = s_axil_awready_unit && !rst;
  assign s_axil_wready = s_axil_wready_unit && !rst;
  assign s_axil_bvalid = s_axil_bvalid_unit && !rst;
  assign s_axil_arready = s_axil_arready_unit && !rst;
  assign s_axil_rvalid = s_axil_rvalid_unit && !rst;
  assign s_axis_llr_tready = s_axis_llr_tready_unit && !rst;
  assign m_axi_arvalid = m_axi_arvalid_unit && !rst;
  assign m_axi_rready = m_axi_rready_unit && !rst;
  assign m_axi_awvalid = m_axi_awvalid_unit && !rst;
  assign m_axi_wvalid = m_axi_wvalid_unit && !rst;
  assign m_axi_bready = m_axi_bready_unit && !rst;
  assign m_axis_enc_tvalid = m_axis_enc_tvalid_unit && !rst;

  // reset registered at the edge, one copy per unit
  // The copies are kept so that synthesis does not merge them into one flop that drives
  // the reset of the whole block.
  (* keep *) reg regs_rst_reg;
  (* keep *) reg dma_rst_reg;
  (* keep *) reg llr_rst_reg;
  (* keep *) reg enc_rst_reg;
  (* keep *) reg sched_rst_reg;
  (* keep *) reg ratercv_rst_reg;

  always @(posedge clk) begin
    regs_rst_reg <= rst;
    dma_rst_reg <= rst;
    llr_rst_reg <= rst;
    enc_rst_reg <= rst;
    sched_rst_reg <= rst;
    ratercv_rst_reg <= rst;
  end

  // timer inputs, one copy per unit
  // These clear from the port, not from a copy, so that a strobe is dropped exactly when its
  // registered cycle is a cycle in reset.
  reg sched_strobe_reg;
  reg [31:0] sched_slot_reg;
  reg enc_strobe_reg;
  reg [31:0] enc_slot_reg;
  reg regs_strobe_reg;

  always @(posedge clk) begin
    if (rst) begin
      sched_strobe_reg <= 1'b0;
      enc_strobe_reg <= 1'b0;
      regs_strobe_reg <= 1'b0;
    end else begin
      sched_strobe_reg <= symbol_strobe;
      enc_strobe_reg <= symbol_strobe;
      regs_strobe_reg <= symbol_strobe;
    end
  end

  always @(posedge clk) begin
    sched_slot_reg <= slot_time;
    enc_slot_reg <= slot_time;
  end

  // decode records leave the scheduler with KIND clear
  wire dec_record = dec_rec_valid && !dec_rec_data[`FSL_REC_KIND_BIT];

  fsl_regs #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(DEC_N_MAX),
      .DEC_UPLINK(DEC_UPLINK),
      .LIST_SIZE(LIST_SIZE)
  ) u_regs (
      .clk(clk),
      .rst(regs_rst_reg),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready_unit),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready_unit),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid_unit),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready_unit),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid_unit),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .symbol_strobe(regs_strobe_reg),
      .cycle(cycle),
      .strobe_seen(strobe_seen),
      .strobe_slot(strobe_slot),
      .strobe_cycle(strobe_cycle),
      .err_timing(err_timing),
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
      .cpl_cons(cpl_cons_unused),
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
      .dec_record(dec_record),
      .dec_record_hold(dec_rec_hold),
      .late_leave(late_leave),
      .dec_can_reserve(dec_can_reserve),
      .enc_can_reserve(enc_can_reserve),
      .fw_release_valid(fw_release_valid),
      .fw_release_seq(fw_release_seq),
      .occ_watermark(occ_watermark),
      .occ_watermark_valid(occ_watermark_valid),
      .occ_drops(occ_drops),
      .occ_status(occ_status),
      .occ_seq(occ_seq),
      .llr_overflow(llr_overflow)
  );

  // memory port
  wire dec_desc_valid;
  wire [351:0] dec_desc_data;
  wire enc_desc_valid;
  wire [223:0] enc_desc_data;
  wire pay_valid;
  wire [58:0] pay_address;
  wire pay_issue;
  wire pay_beat;
  wire pay_beat_error;
  wire [127:0] pay_beat_data;

  fsl_dma #(
      .ENCODER(1)
  ) u_dma (
      .clk(clk),
      .rst(dma_rst_reg),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arid(m_axi_arid),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid_unit),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(m_axi_rid),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready_unit),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid_unit),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid_unit),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready_unit),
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
      .dec_rec_valid(dec_rec_valid),
      .dec_rec_data(dec_rec_data),
      .pay_valid(pay_valid),
      .pay_address(pay_address),
      .pay_issue(pay_issue),
      .pay_beat(pay_beat),
      .pay_beat_error(pay_beat_error),
      .pay_beat_data(pay_beat_data)
  );

  // occasion buffers
  wire llr_rd_en;
  wire llr_rd_buffer;
  wire [13:0] llr_rd_addr;
  wire [16*`FSL_LLR_IN_W-1:0] llr_rd_data;
  wire [15:0] occ_query_seq;
  wire occ_query_held;
  wire occ_query_buffer;
  wire occ_query_complete;
  wire occ_query_bad;
  wire [14:0] occ_query_length;
  wire [15:0] occ_need_seq0;
  wire [15:0] occ_need_seq1;
  wire [15:0] occ_need_seq2;
  wire [2:0] occ_need;
  wire occ_release_valid;
  wire [15:0] occ_release_seq;

  fsl_llr_buf u_llr_buf (
      .clk(clk),
      .rst(llr_rst_reg),
      .s_axis_llr_tdata(s_axis_llr_tdata),
      .s_axis_llr_tuser(s_axis_llr_tuser),
      .s_axis_llr_tlast(s_axis_llr_tlast),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready_unit),
      .llr_rd_en(llr_rd_en),
      .llr_rd_buffer(llr_rd_buffer),
      .llr_rd_addr(llr_rd_addr),
      .llr_rd_data(llr_rd_data),
      .occ_query_seq(occ_query_seq),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(occ_query_buffer),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(occ_need_seq0),
      .occ_need_seq1(occ_need_seq1),
      .occ_need_seq2(occ_need_seq2),
      .occ_need(occ_need),
      .occ_release_valid(occ_release_valid),
      .occ_release_seq(occ_release_seq),
      .fw_release_valid(fw_release_valid),
      .fw_release_seq(fw_release_seq),
      .occ_watermark(occ_watermark),
      .occ_watermark_valid(occ_watermark_valid),
      .occ_drops(occ_drops),
      .occ_status(occ_status),
      .occ_seq(occ_seq),
      .llr_overflow(llr_overflow)
  );

  // encoder
  wire [2:0] enc_rec_valid;
  wire [3*`FSL_STATUS_W-1:0] enc_rec_status;
  wire [3*16-1:0] enc_rec_tag;
  wire [3*32-1:0] enc_rec_tick_slot;
  wire [3*32-1:0] enc_rec_observed;
  wire [3*32-1:0] enc_rec_start_offset;

  fsl_enc #(
      .CYCLE_W(CYCLE_W)
  ) u_enc (
      .clk(clk),
      .rst(enc_rst_reg),
      .desc_valid(enc_desc_valid),
      .desc_data(enc_desc_data),
      .queue_pop(enc_queue_pop),
      .cycle(cycle),
      .slot_time(enc_slot_reg),
      .symbol_strobe(enc_strobe_reg),
      .strobe_seen(strobe_seen),
      .strobe_cycle(strobe_cycle),
      .strobe_slot(strobe_slot),
      .pay_valid(pay_valid),
      .pay_address(pay_address),
      .pay_issue(pay_issue),
      .pay_beat(pay_beat),
      .pay_beat_error(pay_beat_error),
      .pay_beat_data(pay_beat_data),
      .rec_valid(enc_rec_valid),
      .rec_status(enc_rec_status),
      .rec_tag(enc_rec_tag),
      .rec_tick_slot(enc_rec_tick_slot),
      .rec_observed(enc_rec_observed),
      .rec_start_offset(enc_rec_start_offset),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tuser(m_axis_enc_tuser),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid_unit),
      .m_axis_enc_tready(m_axis_enc_tready)
  );

  // scheduler
  wire [ENGINES-1:0] eng_load_start;
  wire [`FSL_MODE_W-1:0] load_mode;
  wire [`FSL_N_LOG_W-1:0] load_n_log;
  wire [`FSL_A_W-1:0] load_a;
  wire [`FSL_K_W-1:0] load_k;
  wire [`FSL_E_W-1:0] load_e;
  wire [4:0] load_crc_len;
  wire [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti;
  wire [2:0] load_rnti_count;
  wire [ENGINES-1:0] eng_dec_start;
  wire [ENGINES-1:0] eng_done;
  wire [ENGINES*`FSL_STATUS_W-1:0] eng_done_status;
  wire [ENGINES*`FSL_A_MAX-1:0] eng_done_payload;
  wire [ENGINES*`FSL_PM_W-1:0] eng_done_metric;
  wire [ENGINES*`FSL_RNTI_IDX_W-1:0] eng_done_rnti_index;
  wire rr_start;
  wire [ENGINE_W-1:0] rr_engine;
  wire rr_buffer;
  wire rr_descramble;
  wire [30:0] rr_c_init;
  wire rr_pdcch;
  wire [13:0] rr_llr_offset;
  wire [7:0] rr_first_cce;
  wire [2:0] rr_al_log2;
  wire [1:0] rr_duration;
  wire rr_interleaved;
  wire [7:0] rr_coreset_cces;
  wire [1:0] rr_bundle;
  wire [1:0] rr_il_size;
  wire [8:0] rr_shift;

  fsl_sched #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(DEC_N_MAX),
      .DEC_UPLINK(DEC_UPLINK),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W(CYCLE_W)
  ) u_sched (
      .clk(clk),
      .rst(sched_rst_reg),
      .slot_time(sched_slot_reg),
      .symbol_strobe(sched_strobe_reg),
      .cycle(cycle),
      .strobe_seen(strobe_seen),
      .strobe_cycle(strobe_cycle),
      .strobe_slot(strobe_slot),
      .err_timing(err_timing),
      .dec_queue_pop(dec_queue_pop),
      .dec_desc_valid(dec_desc_valid),
      .dec_desc_data(dec_desc_data),
      .dec_rec_valid(dec_rec_valid),
      .dec_rec_data(dec_rec_data),
      .dec_rec_hold(dec_rec_hold),
      .late_leave(late_leave),
      .enc_rec_valid(enc_rec_valid),
      .enc_rec_status(enc_rec_status),
      .enc_rec_tag(enc_rec_tag),
      .enc_rec_tick_slot(enc_rec_tick_slot),
      .enc_rec_observed(enc_rec_observed),
      .enc_rec_start_offset(enc_rec_start_offset),
      .occ_query_seq(occ_query_seq),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(occ_query_buffer),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(occ_need_seq0),
      .occ_need_seq1(occ_need_seq1),
      .occ_need_seq2(occ_need_seq2),
      .occ_need(occ_need),
      .occ_release_valid(occ_release_valid),
      .occ_release_seq(occ_release_seq),
      .eng_load_start(eng_load_start),
      .load_mode(load_mode),
      .load_n_log(load_n_log),
      .load_a(load_a),
      .load_k(load_k),
      .load_e(load_e),
      .load_crc_len(load_crc_len),
      .load_rnti(load_rnti),
      .load_rnti_count(load_rnti_count),
      .eng_dec_start(eng_dec_start),
      .eng_done(eng_done),
      .eng_done_status(eng_done_status),
      .eng_done_payload(eng_done_payload),
      .eng_done_metric(eng_done_metric),
      .eng_done_rnti_index(eng_done_rnti_index),
      .rr_start(rr_start),
      .rr_engine(rr_engine),
      .rr_buffer(rr_buffer),
      .rr_descramble(rr_descramble),
      .rr_c_init(rr_c_init),
      .rr_pdcch(rr_pdcch),
      .rr_llr_offset(rr_llr_offset),
      .rr_first_cce(rr_first_cce),
      .rr_al_log2(rr_al_log2),
      .rr_duration(rr_duration),
      .rr_interleaved(rr_interleaved),
      .rr_coreset_cces(rr_coreset_cces),
      .rr_bundle(rr_bundle),
      .rr_il_size(rr_il_size),
      .rr_shift(rr_shift)
  );

  // rate recovery, shared by the engines
  wire rr_busy_unused;
  wire [ENGINES-1:0] ch_wr_en;
  wire [CH_AW-1:0] ch_wr_addr;
  wire [16*`FSL_LLR_W-1:0] ch_wr_data;

  fsl_ratercv #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(DEC_N_MAX),
      .DEC_UPLINK(DEC_UPLINK),
      .ENGINE_W(ENGINE_W),
      .CH_AW(CH_AW)
  ) u_ratercv (
      .clk(clk),
      .rst(ratercv_rst_reg),
      .start(rr_start),
      .start_engine(rr_engine),
      .start_buffer(rr_buffer),
      .start_n_log(load_n_log),
      .start_k(load_k),
      .start_e(load_e),
      .start_uci(load_mode == `FSL_MODE_UCI),
      .start_descramble(rr_descramble),
      .start_c_init(rr_c_init),
      .start_pdcch(rr_pdcch),
      .start_llr_offset(rr_llr_offset),
      .start_first_cce(rr_first_cce),
      .start_al_log2(rr_al_log2),
      .start_duration(rr_duration),
      .start_interleaved(rr_interleaved),
      .start_coreset_cces(rr_coreset_cces),
      .start_bundle(rr_bundle),
      .start_il_size(rr_il_size),
      .start_shift(rr_shift),
      .busy(rr_busy_unused),
      .llr_rd_en(llr_rd_en),
      .llr_rd_buffer(llr_rd_buffer),
      .llr_rd_addr(llr_rd_addr),
      .llr_rd_data(llr_rd_data),
      .ch_wr_en(ch_wr_en),
      .ch_wr_addr(ch_wr_addr),
      .ch_wr_data(ch_wr_data)
  );

  // decoder engines, each with its own construction unit
  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_engine
      (* keep *) reg engine_rst_reg;

      always @(posedge clk) begin
        engine_rst_reg <= rst;
      end

      wire cons_busy_unused;
      wire cons_done_unused;
      wire [`FSL_N_LOG_W-1:0] cons_n_log_unused;
      wire [`FSL_K_W-1:0] cons_k_unused;
      wire [4:0] cons_crc_len_unused;
      wire [15:0] cons_t_core_unused;
      wire [15:0] cons_t_out_unused;
      wire [15:0] cons_t_cons_unused;
      wire cons_legal_unused;
      wire sch_wr_en;
      wire [SCH_AW-1:0] sch_wr_addr;
      wire [`FSL_INSTR_W-1:0] sch_wr_data;
      wire lm_wr_en;
      wire [LM_AW-1:0] lm_wr_addr;
      wire [8*`FSL_LMAP_W-1:0] lm_wr_data;
      wire crc_ready_unused;
      wire dec_busy_unused;

      fsl_construct #(
          .DEC_N_MAX(DEC_N_MAX),
          .SCH_DEPTH(SCH_DEPTH)
      ) u_construct (
          .clk(clk),
          .rst(engine_rst_reg),
          .start(eng_load_start[unit]),
          .mode(load_mode),
          .a(load_a),
          .e(load_e),
          .busy(cons_busy_unused),
          .done(cons_done_unused),
          .n_log(cons_n_log_unused),
          .k(cons_k_unused),
          .crc_len(cons_crc_len_unused),
          .t_core(cons_t_core_unused),
          .t_out(cons_t_out_unused),
          .t_cons(cons_t_cons_unused),
          .legal(cons_legal_unused),
          .sch_wr_en(sch_wr_en),
          .sch_wr_addr(sch_wr_addr),
          .sch_wr_data(sch_wr_data),
          .lm_wr_en(lm_wr_en),
          .lm_wr_addr(lm_wr_addr),
          .lm_wr_data(lm_wr_data)
      );

      fsl_dec #(
          .DEC_N_MAX (DEC_N_MAX),
          .LIST_SIZE (LIST_SIZE),
          .DEC_UPLINK(DEC_UPLINK),
          .SCH_DEPTH (SCH_DEPTH)
      ) u_dec (
          .clk(clk),
          .rst(engine_rst_reg),
          .load_start(eng_load_start[unit]),
          .load_mode(load_mode),
          .load_n_log(load_n_log),
          .load_a(load_a),
          .load_k(load_k),
          .load_crc_len(load_crc_len),
          .load_rnti(load_rnti),
          .load_rnti_count(load_rnti_count),
          .ch_wr_en(ch_wr_en[unit]),
          .ch_wr_addr(ch_wr_addr),
          .ch_wr_data(ch_wr_data),
          .sch_wr_en(sch_wr_en),
          .sch_wr_addr(sch_wr_addr),
          .sch_wr_data(sch_wr_data),
          .lm_wr_en(lm_wr_en),
          .lm_wr_addr(lm_wr_addr),
          .lm_wr_data(lm_wr_data),
          .crc_ready(crc_ready_unused),
          .dec_start(eng_dec_start[unit]),
          .busy(dec_busy_unused),
          .done(eng_done[unit]),
          .done_status(eng_done_status[`FSL_STATUS_W*unit+:`FSL_STATUS_W]),
          .done_payload(eng_done_payload[`FSL_A_MAX*unit+:`FSL_A_MAX]),
          .done_metric(eng_done_metric[`FSL_PM_W*unit+:`FSL_PM_W]),
          .done_rnti_index(eng_done_rnti_index[`FSL_RNTI_IDX_W*unit+:`FSL_RNTI_IDX_W])
      );
    end
  endgenerate

endmodule
