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
  localparam MACRO_COUNT = 15;
  localparam MAPPED = (WIDTH * DEPTH > 4096);

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0, 1, 2, 3, 10, 11: macro_depth = 64;
        4: macro_depth = 128;
        5, 6, 7, 12, 13: macro_depth = 256;
        8: macro_depth = 2048;
        9: macro_depth = 32;
        default: macro_depth = 512;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3, 7: macro_width = 256;
        4, 12: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        8: macro_width = 39;
        9: macro_width = 46;
        10: macro_width = 20;
        11: macro_width = 22;
        13: macro_width = 128;
        default: macro_width = 8;
      endcase
    end
  endfunction

  // fewest macro bits, then fewest macros
  function integer pick_macro;
    input integer depth;
    input integer width;
    integer index;
    integer tiles;
    integer bits;
    integer best_tiles;
    integer best_bits;
    begin
      pick_macro = 0;
      best_tiles = 0;
      best_bits  = 0;
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
            ((width + macro_width(index) - 1) / macro_width(index));
        bits = tiles * macro_depth(index) * macro_width(index);
        if (index == 0 || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
          pick_macro = index;
          best_tiles = tiles;
          best_bits  = bits;
        end
      end
    end
  endfunction

  localparam MACRO = pick_macro(DEPTH, WIDTH);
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
      // This branch has no simulation model and is only built by synthesis. rdata is
      // defined only in the cycle after a read, because the macros do not hold rd_out.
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
