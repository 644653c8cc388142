module fsl_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

`ifdef FSL_ASAP7_MACROS
  localparam MAPPED = (WIDTH * DEPTH > 4096);

  `include "fsl_ram_macros.vh"

  localparam MACRO = pick_macro(SRAM_FIRST, SRAM_LAST, DEPTH, WIDTH);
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

      // a write also returns the old word, as the macros do
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            memory[addr] <= wdata;
          end
          rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;
    end

`ifdef FSL_ASAP7_MACROS
    if (MAPPED) begin : g_macros
      // rdata is defined only in the cycle after a read, because the macros do not hold
      // rd_out.
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] row_reg;
      wire [WIDE_W-1:0] wide_wdata;
      wire [ROWS*WIDE_W-1:0] wide_rdata;
      wire [WIDE_W-1:0] row_rdata;
      genvar row_index;
      genvar column;

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = {ROW_W{1'b0}};
      end

      if (WIDE_W > WIDTH) begin : g_pad
        assign wide_wdata = {{(WIDE_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wide_wdata = wdata;
      end

      always @(posedge clk) begin
        if (ce) begin
          row_reg <= row;
        end
      end

      assign row_rdata = wide_rdata[row_reg*WIDE_W+:WIDE_W];
      assign rdata = row_rdata[WIDTH-1:0];

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire tile_ce = ce && (row == row_index);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] tile_wdata = wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          assign wide_rdata[row_index*WIDE_W+column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

          case (MACRO)
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            6: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            8: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            9: begin : g_32x46
              fakeram_32x46 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            10: begin : g_64x20
              fakeram_64x20 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            11: begin : g_64x22
              fakeram_64x22 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            12: begin : g_256x64
              fakeram_256x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            13: begin : g_256x128
              fakeram_256x128 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            default:
            begin : g_512x8
              fakeram_512x8 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
          endcase
        end
      end
    end
`endif
  endgenerate

endmodule
