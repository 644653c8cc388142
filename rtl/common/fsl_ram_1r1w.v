module fsl_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input clk,
    input re,
    input [ADDR_W-1:0] raddr,
    output [WIDTH-1:0] rdata,
    input we,
    input [ADDR_W-1:0] waddr,
    input [WIDTH-1:0] wdata
);

`ifdef FSL_ASAP7_MACROS
  localparam MAPPED = (WIDTH * DEPTH > 4096);

  `include "fsl_ram_macros.vh"

  localparam MACRO = pick_macro(REGFILE_FIRST, REGFILE_LAST, DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLUMNS * MACRO_WIDTH;
`else
  localparam MAPPED = 0;
`endif

  generate
    if (!MAPPED) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // a read and a write of one address in one cycle return the old word
      always @(posedge clk) begin
        if (we) begin
          memory[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= memory[raddr];
        end
      end

      assign rdata = rdata_reg;
    end

`ifdef FSL_ASAP7_MACROS
    if (MAPPED) begin : g_macros
      // The register file is taken to return the old word when one address is read and
      // written in one cycle, and rdata is defined only in the cycle after a read.
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [ROW_W-1:0] read_row;
      wire [ROW_W-1:0] write_row;
      reg [ROW_W-1:0] read_row_reg;
      wire [WIDE_W-1:0] wide_wdata;
      wire [ROWS*WIDE_W-1:0] wide_rdata;
      wire [WIDE_W-1:0] row_rdata;
      genvar row_index;
      genvar column;

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
        assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign read_row = {ROW_W{1'b0}};
        assign write_row = {ROW_W{1'b0}};
      end

      if (WIDE_W > WIDTH) begin : g_pad
        assign wide_wdata = {{(WIDE_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wide_wdata = wdata;
      end

      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      assign row_rdata = wide_rdata[read_row_reg*WIDE_W+:WIDE_W];
      assign rdata = row_rdata[WIDTH-1:0];

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire tile_re = re && (read_row == row_index);
        wire tile_we = we && (write_row == row_index);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] tile_wdata = wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          assign wide_rdata[row_index*WIDE_W+column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

          case (MACRO)
            15: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(macro_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
            16: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(macro_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
            default:
            begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(macro_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_WIDTH{1'b1}})
              );
            end
          endcase
        end
      end
    end
`endif
  endgenerate

endmodule
