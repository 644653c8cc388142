`include "fsl_defs.vh"

module fsl_crc_table #(
    parameter ROWS = `FSL_A_MAX
) (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire                                     load_start,
    input  wire [                  `FSL_MODE_W-1:0] load_mode,
    input  wire [                     `FSL_A_W-1:0] load_a,
    input  wire [                              4:0] load_crc_len,
    output reg                                      crc_ready,
    input  wire                                     dec_init,
    output wire [                 `FSL_CRC_MAX-1:0] shadow_init,
    input  wire [                  `FSL_CIDX_W-1:0] split_cidx,
    output wire [                 `FSL_CRC_MAX-1:0] split_row,
    input  wire [ `FSL_FOLD_LEAVES*`FSL_CIDX_W-1:0] fold_cidx,
    output wire [`FSL_FOLD_LEAVES*`FSL_CRC_MAX-1:0] fold_row
);

  localparam CRC_W = `FSL_CRC_MAX;
  localparam CIDX_W = `FSL_CIDX_W;
  localparam A_W = `FSL_A_W;
  localparam FOLD = `FSL_FOLD_LEAVES;
  localparam TAIL_W = 5;
  localparam [TAIL_W-1:0] TAIL_STEPS = 5'd24;

  // parity bits above NARROW_W exist only for the 24-bit crcs, whose payload stays
  // below WIDE_ROWS (dci at most 140 bits, bch 32). rows past it drop those bits, so
  // each table stays under the flop-array limit.
  localparam NARROW_W = 11;
  localparam WIDE_W = CRC_W - NARROW_W;
  localparam WIDE_ROWS = 144;

  // generators below x^L, bit k holds the coefficient of x^(L-1-k)
  localparam [CRC_W-1:0] POLY_CRC24C = 24'he88d4d;
  localparam [CRC_W-1:0] POLY_CRC11 = 24'h000423;
  localparam [CRC_W-1:0] POLY_CRC6 = 24'h000021;

  integer              i;

  // build state
  reg                  building_reg;
  reg     [   A_W-1:0] rows_left_reg;
  reg     [   A_W-1:0] row_index_reg;
  reg     [TAIL_W-1:0] tail_left_reg;
  reg     [ CRC_W-1:0] poly_reg;
  reg     [ CRC_W-1:0] power_reg;
  reg     [ CRC_W-1:0] init_sum_reg;
  reg                  dci_reg;

  reg     [ CRC_W-1:0] load_poly;

  always @* begin
    case (load_crc_len)
      5'd24:   load_poly = POLY_CRC24C;
      5'd11:   load_poly = POLY_CRC11;
      5'd6:    load_poly = POLY_CRC6;
      default: load_poly = {CRC_W{1'b0}};
    endcase
  end

  // multiply by x modulo g
  wire [CRC_W-1:0] power_next = (power_reg >> 1) ^ (power_reg[0] ? poly_reg : {CRC_W{1'b0}});
  wire row_step = building_reg && (rows_left_reg != {A_W{1'b0}});
  wire tail_step = building_reg && !row_step && (tail_left_reg != {TAIL_W{1'b0}});
  wire build_end = building_reg && !row_step && !tail_step;

  always @(posedge clk) begin
    if (rst) begin
      building_reg <= 1'b0;
      crc_ready <= 1'b0;
      rows_left_reg <= {A_W{1'b0}};
      row_index_reg <= {A_W{1'b0}};
      tail_left_reg <= {TAIL_W{1'b0}};
      poly_reg <= {CRC_W{1'b0}};
      power_reg <= {CRC_W{1'b0}};
      init_sum_reg <= {CRC_W{1'b0}};
      dci_reg <= 1'b0;
    end else if (load_start) begin
      building_reg <= 1'b1;
      crc_ready <= 1'b0;
      rows_left_reg <= load_a;
      row_index_reg <= load_a - 1'b1;
      tail_left_reg <= TAIL_STEPS;
      poly_reg <= load_poly;
      power_reg <= load_poly;
      init_sum_reg <= {CRC_W{1'b0}};
      dci_reg <= (load_mode == `FSL_MODE_DCI);
    end else if (row_step) begin
      rows_left_reg <= rows_left_reg - 1'b1;
      row_index_reg <= row_index_reg - 1'b1;
      power_reg <= power_next;
    end else if (tail_step) begin
      tail_left_reg <= tail_left_reg - 1'b1;
      init_sum_reg <= init_sum_reg ^ power_reg;
      power_reg <= power_next;
    end else if (build_end) begin
      building_reg <= 1'b0;
      crc_ready <= 1'b1;
    end
  end

  // shadow and active tables
  reg [ROWS*NARROW_W-1:0] shadow_narrow_reg;
  reg [WIDE_ROWS*WIDE_W-1:0] shadow_wide_reg;
  reg [CRC_W-1:0] shadow_init_reg;
  reg [ROWS*NARROW_W-1:0] active_narrow_reg;
  reg [WIDE_ROWS*WIDE_W-1:0] active_wide_reg;

  genvar gr;
  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_narrow
      always @(posedge clk) begin
        if (row_step && row_index_reg == gr) begin
          shadow_narrow_reg[gr*NARROW_W+:NARROW_W] <= power_reg[NARROW_W-1:0];
        end
      end
    end
    for (gr = 0; gr < WIDE_ROWS; gr = gr + 1) begin : g_wide
      always @(posedge clk) begin
        if (row_step && row_index_reg == gr) begin
          shadow_wide_reg[gr*WIDE_W+:WIDE_W] <= power_reg[CRC_W-1:NARROW_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (build_end) begin
      shadow_init_reg <= dci_reg ? init_sum_reg : {CRC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (dec_init) begin
      active_narrow_reg <= shadow_narrow_reg;
      active_wide_reg   <= shadow_wide_reg;
    end
  end

  // slots start from the job that dec_init is about to activate
  assign shadow_init = shadow_init_reg;

  // row reads
  function [CRC_W-1:0] read_row;
    input [CIDX_W-1:0] index;
    begin
      read_row = {CRC_W{1'b0}};
      if (index < ROWS) begin
        read_row[NARROW_W-1:0] = active_narrow_reg[index*NARROW_W+:NARROW_W];
      end
      if (index < WIDE_ROWS) begin
        read_row[CRC_W-1:NARROW_W] = active_wide_reg[index*WIDE_W+:WIDE_W];
      end
    end
  endfunction

  reg [FOLD*CRC_W-1:0] fold_row_value;

  always @* begin
    for (i = 0; i < FOLD; i = i + 1) begin
      fold_row_value[i*CRC_W+:CRC_W] = read_row(fold_cidx[i*CIDX_W+:CIDX_W]);
    end
  end

  assign split_row = read_row(split_cidx);
  assign fold_row  = fold_row_value;

endmodule
