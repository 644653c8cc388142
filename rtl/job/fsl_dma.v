module fsl_dma #(
    parameter ENCODER      = 0,
    parameter RESULT_DEPTH = 128
) (
    input wire clk,
    input wire rst,

    output wire [63:0] m_axi_araddr,
    output wire [3:0] m_axi_arid,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [127:0] m_axi_rdata,
    // read and write ids are ignored, the burst length is known
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] m_axi_rid,
    input wire m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [63:0] m_axi_awaddr,
    output wire [3:0] m_axi_awid,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [15:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    input wire dec_enable,
    input wire dec_halted,
    input wire [57:0] dec_base,
    input wire [3:0] dec_size,
    input wire [15:0] dec_prod,
    input wire [15:0] dec_cons,
    input wire enc_enable,
    input wire enc_halted,
    input wire [57:0] enc_base,
    input wire [3:0] enc_size,
    input wire [15:0] enc_prod,
    input wire [15:0] enc_cons,
    input wire cpl_enable,
    input wire [57:0] cpl_base,
    input wire [3:0] cpl_size,
    // completion slots use the low 15 bits of the index
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] cpl_prod,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire dec_can_reserve,
    input wire enc_can_reserve,

    output wire dec_busy,
    output wire enc_busy,
    output wire cpl_busy,
    output wire dec_cons_advance,
    output wire enc_cons_advance,
    output wire cpl_prod_advance,
    output wire dec_fetch_error,
    output wire enc_fetch_error,
    output wire record_write_error,
    output wire dec_reserve,
    output wire enc_reserve,
    output wire dec_discard,
    output wire enc_discard,
    output wire dec_result_return,
    output wire enc_result_return,

    output wire dec_desc_valid,
    output wire [351:0] dec_desc_data,
    output wire enc_desc_valid,
    output wire [223:0] enc_desc_data,

    input wire dec_rec_valid,
    input wire [511:0] dec_rec_data,

    input wire pay_valid,
    input wire [58:0] pay_address,
    output wire pay_issue,
    output wire pay_beat,
    output wire pay_beat_error,
    output wire [127:0] pay_beat_data
);

  localparam [7:0] BURST_BEATS_MINUS_ONE = 8'd3;
  localparam [2:0] BEAT_SIZE = 3'd4;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [3:0] CACHE_NORMAL = 4'b0011;
  localparam ADDRESS_ENTRY_W = 64 + 8;

  // fixed burst attributes
  assign m_axi_arid = 4'd0;
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot = 3'd0;
  assign m_axi_awid = 4'd0;
  assign m_axi_awlen = BURST_BEATS_MINUS_ONE;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wstrb = 16'hffff;

  // read data register, so that the R channel drives flops only
  reg read_valid_reg;
  reg read_error_reg;
  reg [127:0] read_data_reg;

  assign m_axi_rready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= m_axi_rvalid;
    end
    read_error_reg <= (m_axi_rresp != 2'b00);
    read_data_reg  <= m_axi_rdata;
  end

  // read address buffer
  wire address_valid;
  wire address_ready;
  wire [63:0] address;
  wire [7:0] address_length;
  wire address_out_valid;
  wire address_empty = !address_out_valid;

  fsl_dma_slice #(
      .WIDTH(ADDRESS_ENTRY_W)
  ) u_address (
      .clk(clk),
      .rst(rst),
      .s_valid(address_valid),
      .s_ready(address_ready),
      .s_data({address_length, address}),
      .m_valid(address_out_valid),
      .m_ready(m_axi_arready),
      .m_data({m_axi_arlen, m_axi_araddr})
  );

  // valid outputs are forced low while rst is high
  assign m_axi_arvalid = address_out_valid && !rst;

  // descriptor fetch, ring 0 decode and ring 1 encode
  wire [  1:0] reserve;
  wire [  1:0] discard;
  wire [  1:0] cons_advance;
  wire [  1:0] fetch_error;
  wire [  1:0] busy;
  wire [  1:0] desc_valid;
  wire [351:0] desc_data;

  fsl_dma_fetch #(
      .ENCODER(ENCODER)
  ) u_fetch (
      .clk(clk),
      .rst(rst),
      .address_valid(address_valid),
      .address_ready(address_ready),
      .address_empty(address_empty),
      .address(address),
      .address_length(address_length),
      .read_valid(read_valid_reg),
      .read_error(read_error_reg),
      .read_data(read_data_reg),
      .ring_enable({enc_enable, dec_enable}),
      .ring_halted({enc_halted, dec_halted}),
      .ring_base({enc_base, dec_base}),
      .ring_size({enc_size, dec_size}),
      .ring_prod({enc_prod, dec_prod}),
      .ring_cons({enc_cons, dec_cons}),
      .can_reserve({enc_can_reserve, dec_can_reserve}),
      .reserve(reserve),
      .discard(discard),
      .cons_advance(cons_advance),
      .fetch_error(fetch_error),
      .busy(busy),
      .desc_valid(desc_valid),
      .desc_data(desc_data),
      .pay_valid(pay_valid),
      .pay_address(pay_address),
      .pay_issue(pay_issue),
      .pay_beat(pay_beat),
      .pay_beat_error(pay_beat_error)
  );

  assign pay_beat_data = read_data_reg;

  assign dec_reserve = reserve[0];
  assign enc_reserve = reserve[1];
  assign dec_discard = discard[0];
  assign enc_discard = discard[1];
  assign dec_cons_advance = cons_advance[0];
  assign enc_cons_advance = cons_advance[1];
  assign dec_fetch_error = fetch_error[0];
  assign enc_fetch_error = fetch_error[1];
  assign dec_busy = busy[0];
  assign enc_busy = busy[1];
  assign dec_desc_valid = desc_valid[0];
  assign dec_desc_data = desc_data[351:0];
  assign enc_desc_valid = desc_valid[1];
  assign enc_desc_data = desc_data[223:0];

  // records

  fsl_dma_record #(
      .QUEUE_DEPTH(RESULT_DEPTH)
  ) u_record (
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
      .rec_valid(dec_rec_valid),
      .rec_data(dec_rec_data),
      .cpl_prod_advance(cpl_prod_advance),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .record_write_error(record_write_error),
      .cpl_busy(cpl_busy)
  );

endmodule
