module fsl_ring_room_formal #(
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
    input logic [11:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_rready,

    // fetch and record writer
    input logic dec_busy,
    input logic enc_busy,
    input logic cpl_busy,
    input logic dec_reserve,
    input logic enc_reserve,
    input logic dec_discard,
    input logic enc_discard,
    input logic dec_queue_pop,
    input logic enc_queue_pop,
    input logic dec_result_return,
    input logic enc_result_return
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  // design under test: the register file with every firmware write allowed
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic s_axil_rvalid;
  logic cpl_enable;
  logic [57:0] cpl_base;
  logic [3:0] cpl_size;
  logic [15:0] cpl_prod;
  logic [15:0] cpl_cons;
  logic dec_can_reserve;
  logic enc_can_reserve;

  wire cpl_prod_advance = dec_result_return || enc_result_return;

  fsl_regs u_regs (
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
      .s_axil_bvalid(),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(),
      .symbol_strobe(1'b0),
      .cycle(32'd0),
      .strobe_seen(1'b0),
      .strobe_slot(32'd0),
      .strobe_cycle(32'd0),
      .err_timing(1'b0),
      .dec_enable(),
      .dec_halted(),
      .dec_base(),
      .dec_size(),
      .dec_prod(),
      .dec_cons(),
      .enc_enable(),
      .enc_halted(),
      .enc_base(),
      .enc_size(),
      .enc_prod(),
      .enc_cons(),
      .cpl_enable(cpl_enable),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod),
      .cpl_cons(cpl_cons),
      .dec_busy(dec_busy),
      .enc_busy(enc_busy),
      .cpl_busy(cpl_busy),
      .dec_cons_advance(1'b0),
      .enc_cons_advance(1'b0),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_fetch_error(1'b0),
      .enc_fetch_error(1'b0),
      .record_write_error(1'b0),
      .dec_reserve(dec_reserve),
      .enc_reserve(enc_reserve),
      .dec_discard(dec_discard),
      .enc_discard(enc_discard),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .dec_queue_pop(dec_queue_pop),
      .enc_queue_pop(enc_queue_pop),
      // There is no scheduler or record path here. With no record in the credit unit's order
      // and no reservation, each write response returns its credit at once (a_no_held_credit).
      .dec_record(1'b0),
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

  // register master: the write channel holds its request until taken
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

  // the fetch side reserves at most once every three cycles and only with a
  // credit; a job leaves its queue, or its record is answered, at most once
  logic [1:0] spacing;
  logic [8:0] dec_queued;
  logic [8:0] enc_queued;
  logic [8:0] dec_held;
  logic [8:0] enc_held;

  wire reserve = dec_reserve || enc_reserve;
  wire [8:0] held = dec_held + enc_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      spacing <= '0;
      dec_queued <= '0;
      enc_queued <= '0;
      dec_held <= '0;
      enc_held <= '0;
    end else begin
      spacing <= reserve ? 2'd2 : (spacing != 2'd0 ? spacing - 2'd1 : 2'd0);
      dec_queued <= dec_queued + 9'(dec_reserve) - 9'(dec_discard) - 9'(dec_queue_pop);
      enc_queued <= enc_queued + 9'(enc_reserve) - 9'(enc_discard) - 9'(enc_queue_pop);
      dec_held <= dec_held + 9'(dec_reserve) - 9'(dec_discard) - 9'(dec_result_return);
      enc_held <= enc_held + 9'(enc_reserve) - 9'(enc_discard) - 9'(enc_result_return);
    end
  end

  always_comb begin
    if (!started) assume (rst);
    assume (!(dec_reserve && enc_reserve));
    assume (!(dec_result_return && enc_result_return));
    if (reserve) assume (spacing == 2'd0);
    if (dec_reserve) assume (dec_can_reserve);
    if (enc_reserve) assume (enc_can_reserve);
    if (dec_discard) assume (!dec_reserve && dec_queued != 9'd0 && dec_held != 9'd0);
    if (enc_discard) assume (!enc_reserve && enc_queued != 9'd0 && enc_held != 9'd0);
    if (dec_queue_pop) assume (!dec_discard && dec_queued != 9'd0);
    if (enc_queue_pop) assume (!enc_discard && enc_queued != 9'd0);
    if (dec_result_return) assume (!dec_discard && dec_held > dec_queued);
    if (enc_result_return) assume (!enc_discard && enc_held > enc_queued);
  end

  // while any completion slot is reserved, the completion ring keeps its base
  // and size and its block index moves only with a record, and the records
  // held and reserved fit in it
  logic held_before;
  logic [57:0] base_before;
  logic [3:0] size_before;
  logic [15:0] prod_before;
  logic advance_before;

  always_ff @(posedge clk) begin
    held_before <= !rst && held != 9'd0;
    base_before <= cpl_base;
    size_before <= cpl_size;
    prod_before <= cpl_prod;
    advance_before <= cpl_prod_advance;
  end

  a_config_held : assert property (@(posedge clk)
      !checking || !held_before || (cpl_base == base_before && cpl_size == size_before &&
                                    cpl_prod == prod_before + 16'(advance_before)));
  wire [15:0] written = cpl_prod - cpl_cons;

  a_room : assert property (@(posedge clk)
      !checking || held == 9'd0 || 17'(written) + 17'(held) <= (17'd1 << cpl_size));

  // CPL_BUSY, read from STATUS, is set while a slot is reserved
  logic status_read;
  logic expect_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_read <= 1'b0;
      expect_busy <= 1'b0;
    end else if (u_regs.read_cycle) begin
      status_read <= u_regs.read_word == 10'h003;
      expect_busy <= held != 9'd0;
    end else if (s_axil_rready) begin
      status_read <= 1'b0;
    end
  end

  a_busy_held : assert property (@(posedge clk)
      !checking || !(status_read && expect_busy) || s_axil_rdata[4]);

  // induction strengthening: the credit unit counts what the harness counts, and
  // its used count is the previous cycle's written and reserved slots
  logic counted_before;
  logic [15:0] written_before;
  logic [8:0] held_count_before;

  always_ff @(posedge clk) begin
    counted_before <= checking;
    written_before <= written;
    held_count_before <= held;
  end

  a_pending_count : assert property (@(posedge clk)
      !checking || u_regs.u_credit.cpl_pending_reg == held);
  a_used_count : assert property (@(posedge clk)
      !checking || !counted_before ||
      u_regs.u_credit.cpl_used_reg == 17'(written_before) + 17'(held_count_before));
  a_queue_credits : assert property (@(posedge clk)
      !checking || (u_regs.u_credit.dec_queue_reg == 8'd64 - 8'(dec_queued) &&
                    u_regs.u_credit.enc_queue_reg == 8'd16 - 8'(enc_queued)));
  a_result_credits : assert property (@(posedge clk)
      !checking || (u_regs.u_credit.dec_result_reg == 8'd64 - 8'(dec_held) &&
                    u_regs.u_credit.enc_result_reg == 8'd16 - 8'(enc_held)));
  a_no_held_credit : assert property (@(posedge clk)
      !checking || (u_regs.u_credit.u_hold.count_reg == '0 && !u_regs.u_credit.u_hold.full_reg &&
                    !u_regs.u_credit.u_hold.g_flops.valid_reg &&
                    u_regs.u_credit.held_answered_reg == '0 && u_regs.u_credit.held_left_reg == '0));
  a_counts_bounded : assert property (@(posedge clk)
      !checking || (dec_queued <= dec_held && enc_queued <= enc_held &&
                    dec_held <= 9'd64 && enc_held <= 9'd16));

  always_comb begin
    if (COVERS && checking) begin
      c_full_then_resize : cover (held == 9'd0 && cpl_size == 4'd1 && size_before == 4'd3);
      c_ring_full : cover (held == 9'd2 && 17'(written) + 17'(held) == (17'd1 << cpl_size));
    end
  end

endmodule
