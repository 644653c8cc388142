`include "fsl_defs.vh"

module fsl_ring_cpl_formal #(
    parameter int ENGINES = 2,
    parameter int SIZE_MAX = 2,
    parameter bit ENCODER = 0,
    parameter bit COVERS = 1,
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
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,

    // descriptor fetch, under the contract that fsl_ring_formal asserts of
    // fsl_dma_fetch: a read of a ring reserves a completion slot, and a read
    // in flight retires as a delivered descriptor or as a discard
    input logic [1:0] fetch_reserve,
    input logic [1:0] fetch_retire,
    input logic fetch_failed,

    // decode job layer: queue pops and records by source (refusal, then engines)
    input logic dec_queue_pop,
    input logic [ENGINES:0] src_valid,

    // encoder: queue pops with the class of the job's record, and records by
    // class (refusal, BUS_ERROR, DONE), each for the job in the picked slot.
    // enc_mark picks the job whose order is checked
    input logic enc_queue_pop,
    input logic [1:0] enc_pop_class,
    input logic enc_mark,
    input logic [2:0] enc_src_valid,
    input logic [5:0] enc_pick
);

  localparam int DEC_SOURCES = ENGINES + 1;
  localparam int ENC_SOURCES = ENCODER ? 3 : 0;
  localparam int SOURCES = DEC_SOURCES + ENC_SOURCES;
  localparam int MERGE_BANKS = (SOURCES <= 4) ? 4 : 8;
  localparam int SLOTS = 4;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  // design under test: registers, record writer and the record merge of the
  // scheduler
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic s_axil_rvalid;
  logic [63:0] m_axi_awaddr;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic dec_enable;
  logic [3:0] dec_size;
  logic enc_enable;
  logic [3:0] enc_size;
  logic cpl_enable;
  logic [57:0] cpl_base;
  logic [3:0] cpl_size;
  logic [15:0] cpl_prod;
  logic [15:0] cpl_cons;
  logic cpl_busy;
  logic cpl_prod_advance;
  logic record_write_error;
  logic dec_result_return;
  logic enc_result_return;
  logic dec_can_reserve;
  logic enc_can_reserve;
  logic rec_valid;
  logic [511:0] rec_data;

  // descriptor fetch stand-in: reads in flight per ring
  logic [3:0] dec_issued;
  logic [3:0] enc_issued;
  logic reserved_last;

  wire dec_reserve = fetch_reserve[0];
  wire enc_reserve = fetch_reserve[1];
  wire dec_discard = fetch_retire[0] && fetch_failed;
  wire enc_discard = fetch_retire[1] && fetch_failed;
  wire dec_desc_valid = fetch_retire[0] && !fetch_failed;
  wire enc_desc_valid = fetch_retire[1] && !fetch_failed;

  always_ff @(posedge clk) begin
    if (rst) begin
      dec_issued <= '0;
      enc_issued <= '0;
      reserved_last <= 1'b0;
    end else begin
      dec_issued <= dec_issued + 4'(dec_reserve) - 4'(fetch_retire[0]);
      enc_issued <= enc_issued + 4'(enc_reserve) - 4'(fetch_retire[1]);
      reserved_last <= fetch_reserve != 2'b00;
    end
  end

  always_comb begin
    assume (fetch_reserve != 2'b11 && fetch_retire != 2'b11);
    assume (!dec_reserve || dec_can_reserve);
    assume (!enc_reserve || (ENCODER && enc_can_reserve));
    assume (!reserved_last || fetch_reserve == 2'b00);
    assume (!fetch_retire[0] || dec_issued != 4'd0);
    assume (!fetch_retire[1] || enc_issued != 4'd0);
    assume (dec_issued < 4'd8 && enc_issued < 4'd8);
  end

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
      .dec_halted(),
      .dec_base(),
      .dec_size(dec_size),
      .dec_prod(),
      .dec_cons(),
      .enc_enable(enc_enable),
      .enc_halted(),
      .enc_base(),
      .enc_size(enc_size),
      .enc_prod(),
      .enc_cons(),
      .cpl_enable(cpl_enable),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod),
      .cpl_cons(cpl_cons),
      .dec_busy(dec_issued != 4'd0),
      .enc_busy(enc_issued != 4'd0),
      .cpl_busy(cpl_busy),
      .dec_cons_advance(dec_desc_valid),
      .enc_cons_advance(enc_desc_valid),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_fetch_error(1'b0),
      .enc_fetch_error(1'b0),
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
  fsl_dma_record #(
      .QUEUE_DEPTH(16)
  ) u_writer (
      .clk(clk),
      .rst(rst),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .cpl_enable(cpl_enable),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod[14:0]),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .record_write_error(record_write_error),
      .cpl_busy(cpl_busy)
  );

  `define FSL_RING_WRITER u_writer
  `include "fsl_ring_records.svh"
  `undef FSL_RING_WRITER

  // CPL_BUSY, read from STATUS, is set while a descriptor read is in flight
  // or a delivered job's record write is unanswered
  logic status_read_reg;
  logic expect_busy_reg;

  wire jobs_open = dec_issued != 4'd0 || enc_issued != 4'd0 || delivered_all != answered_count;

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

  // records written by kind
  logic [1:0] dec_written;
  logic [1:0] enc_written;

  always_ff @(posedge clk) begin
    if (rst) begin
      dec_written <= '0;
      enc_written <= '0;
    end else if (w_first) begin
      if (w_encode && enc_written != 2'd3) enc_written <= enc_written + 2'd1;
      if (!w_encode && dec_written != 2'd3) dec_written <= dec_written + 2'd1;
    end
  end

  always_comb begin
    if (COVERS && checking) begin
      c_idle_read : cover (status_read_reg && !s_axil_rdata[4] && answered_count == 16'd1);
      c_record_written : cover (b_take && written_count == 16'd2);
      c_ring_full : cover (aw_take && 17'(slot_ahead) + 17'd1 == (17'd1 << cpl_size) &&
                           cpl_size != 4'd0);
      c_discard : cover (dec_discard && delivered_count != 16'd0);
      if (ENCODER) begin
        c_encode_second : cover (w_first && w_encode && written_count == 16'd1);
        c_enc_record_written : cover (enc_result_return);
        c_enc_discard : cover (enc_discard && enc_delivered_count != 16'd0);
        c_two_each_first : cover (w_first && (w_encode ? (enc_written == 2'd1 && dec_written == 2'd2) :
                                              (dec_written == 2'd1 && enc_written == 2'd2)));
        c_two_each_written : cover (b_take && dec_written == 2'd2 && enc_written == 2'd2);
        if (ENC_RULE) begin
          c_enc_overtake : cover (w_first && w_encode && marked_state == MARK_OPEN && write_after);
        end
      end else begin
        c_refusal_and_engine : cover (w_first && written_count == 16'd1 && m_axi_wdata[9:8] == 2'd1);
      end
    end
  end

endmodule
