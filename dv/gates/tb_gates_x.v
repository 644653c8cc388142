`timescale 1ns / 10ps

module tb_gates_x;

  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 600;
  localparam READ_CYCLE = 40;
  localparam INJECT_CYCLE = 20;
  localparam STROBE_PERIOD = 100;
  localparam [31:0] ID_VALUE = 32'h4653_0100;
  localparam CONTROLS = 13;

  reg clk;
  reg rst;
  reg [31:0] slot_time;
  reg symbol_strobe;
  wire irq;

  reg [11:0] s_axil_awaddr;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready;
  reg [11:0] s_axil_araddr;
  reg s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready;

  reg [95:0] s_axis_llr_tdata;
  reg [15:0] s_axis_llr_tuser;
  reg s_axis_llr_tlast;
  reg s_axis_llr_tvalid;
  wire s_axis_llr_tready;

  wire [63:0] m_axi_araddr;
  wire [3:0] m_axi_arid;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  reg m_axi_arready;
  reg [127:0] m_axi_rdata;
  reg [3:0] m_axi_rid;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  wire m_axi_rready;
  wire [63:0] m_axi_awaddr;
  wire [3:0] m_axi_awid;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  wire m_axi_bready;

  wire [63:0] m_axis_enc_tdata;
  wire [15:0] m_axis_enc_tuser;
  wire m_axis_enc_tlast;
  wire m_axis_enc_tvalid;
  reg m_axis_enc_tready;

  fsl_top u_dut (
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

  wire [CONTROLS-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axis_enc_tvalid,
    s_axis_llr_tready,
    irq
  };

  function [8*20-1:0] control_name;
    input integer index;
    begin
      case (index)
        12: control_name = "s_axil_awready";
        11: control_name = "s_axil_wready";
        10: control_name = "s_axil_bvalid";
        9: control_name = "s_axil_arready";
        8: control_name = "s_axil_rvalid";
        7: control_name = "m_axi_arvalid";
        6: control_name = "m_axi_rready";
        5: control_name = "m_axi_awvalid";
        4: control_name = "m_axi_wvalid";
        3: control_name = "m_axi_bready";
        2: control_name = "m_axis_enc_tvalid";
        1: control_name = "s_axis_llr_tready";
        default: control_name = "irq";
      endcase
    end
  endfunction

  integer cycle;
  integer unknown;
  integer index;
  integer inject;
  reg read_seen;

  always #1 clk = ~clk;

  // timer
  always @(posedge clk) begin
    symbol_strobe <= (cycle % STROBE_PERIOD) == STROBE_PERIOD - 1;
    if ((cycle % STROBE_PERIOD) == STROBE_PERIOD - 1) begin
      slot_time <= slot_time + 1;
    end
  end

  // one register read after reset, and an unknown read request with +inject_x
  always @(posedge clk) begin
    if (cycle == INJECT_CYCLE && inject) begin
      s_axil_arvalid <= 1'bx;
    end else if (cycle == READ_CYCLE) begin
      s_axil_araddr  <= 12'h000;
      s_axil_arvalid <= 1'b1;
    end else if (s_axil_arvalid === 1'bx || (s_axil_arvalid && s_axil_arready)) begin
      s_axil_arvalid <= 1'b0;
    end
    if (s_axil_rvalid === 1'b1 && cycle > READ_CYCLE) begin
      read_seen <= 1'b1;
      if (s_axil_rdata !== ID_VALUE) begin
        $display("tb_gates_x ERROR: ID read %h, expected %h", s_axil_rdata, ID_VALUE);
        unknown = unknown + 1;
      end
    end
  end

  // every control output known in every cycle after reset
  always @(negedge clk) begin
    if (!rst && cycle >= 0) begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (unknown < 20) begin
            $display("tb_gates_x ERROR: %0s is %b in cycle %0d after reset", control_name(index),
                     control[index], cycle);
          end
          unknown = unknown + 1;
        end
      end
    end
  end

  initial begin
    inject = $test$plusargs("inject_x");
    clk = 1'b0;
    rst = 1'b1;
    cycle = -RESET_CYCLES;
    unknown = 0;
    read_seen = 1'b0;
    slot_time = 32'd0;
    symbol_strobe = 1'b0;
    s_axil_awaddr = 12'd0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = 32'd0;
    s_axil_wstrb = 4'd0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = 12'd0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_axis_llr_tdata = 96'd0;
    s_axis_llr_tuser = 16'd0;
    s_axis_llr_tlast = 1'b0;
    s_axis_llr_tvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rdata = 128'd0;
    m_axi_rid = 4'd0;
    m_axi_rresp = 2'd0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = 4'd0;
    m_axi_bresp = 2'd0;
    m_axi_bvalid = 1'b0;
    m_axis_enc_tready = 1'b1;
    while (cycle < CHECK_CYCLES) begin
      @(posedge clk);
      #0.5;
      cycle = cycle + 1;
      if (cycle == 0) begin
        rst = 1'b0;
      end
    end
    if (!read_seen) begin
      $display("tb_gates_x ERROR: no answer to the ID read");
      unknown = unknown + 1;
    end
    if (unknown == 0) begin
      $display("tb_gates_x PASS: %0d control outputs known in each of %0d cycles after %0d cycles of reset",
               CONTROLS, CHECK_CYCLES, RESET_CYCLES);
    end else begin
      $display("tb_gates_x FAIL: %0d errors", unknown);
    end
    $finish;
  end

endmodule
