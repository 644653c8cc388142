module fsl_fakeram_model #(
    parameter WIDTH = 8,
    parameter DEPTH = 512
) (
    input clk,
    input ce_in,
    input we_in,
    input [$clog2(DEPTH)-1:0] addr_in,
    input [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // A write returns the old word. rd_out goes unknown after a cycle without ce_in, as the
  // platform's own models have it, so a design that relies on a held read fails here.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module fsl_fakeregfile_model #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input rclk,
    input ren_in,
    input [$clog2(DEPTH)-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out,
    input wclk,
    input wen_in,
    input [$clog2(DEPTH)-1:0] waddr_in,
    input [WIDTH-1:0] wdata_in,
    input [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // a read and a write of one address in one cycle return the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module fakeram7_64x21 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [20:0] wd_in,
    output [20:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(21),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x25 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [24:0] wd_in,
    output [24:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(25),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [27:0] wd_in,
    output [27:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(28),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output [31:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x34 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [33:0] wd_in,
    output [33:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output [38:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_32x46 (
    input clk,
    input ce_in,
    input we_in,
    input [4:0] addr_in,
    input [45:0] wd_in,
    output [45:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_64x20 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [19:0] wd_in,
    output [19:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(20),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_64x22 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [21:0] wd_in,
    output [21:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(22),
      .DEPTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_256x64 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_256x128 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [127:0] wd_in,
    output [127:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_512x8 (
    input clk,
    input ce_in,
    input we_in,
    input [8:0] addr_in,
    input [7:0] wd_in,
    output [7:0] rd_out
);

  fsl_fakeram_model #(
      .WIDTH(8),
      .DEPTH(512)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  fsl_fakeregfile_model #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_model (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  fsl_fakeregfile_model #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_model (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

module fakeregfile_128x64 (
    input rclk,
    input ren_in,
    input [6:0] raddr_in,
    output [63:0] rdata_out,
    input wclk,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);

  fsl_fakeregfile_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule
