`include "fsl_defs.vh"

module fsl_enc_back_uci (
    input wire clk,
    input wire rst,

    input wire transfer,
    input wire [`FSL_E_W-1:0] job_e,
    input wire job_uci,

    input wire [`FSL_E_W-1:0] e,
    input wire [9:0] offset,
    input wire [9:0] index_mask,

    input wire stream_uci,
    input wire out_free,
    input wire last_load,
    output wire pack_emit,
    output wire [63:0] pack_data,

    output wire segment_step,
    output reg [16*10-1:0] lane_base,
    output wire [6:0] column,
    output reg [15:0] lane_valid,
    input wire [15:0] segment_bits
);

  localparam IDX_W = 10;
  localparam TRI_W = 8;
  localparam ROW_W = 7;
  localparam ROWS = 128;
  localparam LANES = 16;

  localparam UCI_IDLE = 2'd0;
  localparam UCI_SETUP = 2'd1;
  localparam UCI_WALK = 2'd2;
  localparam UCI_FLUSH = 2'd3;

  integer i;

  // coded-bit interleaver: the triangle holds e in rows and is read in columns
  reg [1:0] uci_state_reg;
  reg [TRI_W-1:0] tri_reg;
  reg [ROW_W-1:0] row_reg;
  reg [`FSL_E_W-1:0] row_start_reg;
  reg [ROW_W-1:0] end_row_reg;
  reg [ROW_W-1:0] end_column_reg;
  reg [ROW_W-1:0] column_reg;
  reg [2:0] group_reg;
  reg [IDX_W-1:0] row_base_reg[0:ROWS-1];

  // triangle side T, the smallest with T(T+1)/2 >= E, as rate recovery finds it
  wire [TRI_W-1:0] tri_size;
  wire [`FSL_E_W-1:0] tri_cells_unused;
  wire [9:0] tri_walk_unused;

  fsl_ratercv_rows u_rows (
      .e(job_e),
      .rows(tri_size),
      .size(tri_cells_unused),
      .walk(tri_walk_unused)
  );

  wire [`FSL_E_W-1:0] e_last = e - 1'b1;
  wire row_filled = (row_start_reg <= e_last);
  wire setup_done = ({1'b0, row_reg} == tri_reg - 1'b1);

  // column length, rows with a real cell
  wire [TRI_W-1:0] column_room = tri_reg - {1'b0, column_reg};
  wire [TRI_W-1:0] column_real = {1'b0, end_row_reg} + {7'd0, column_reg <= end_column_reg};
  wire [TRI_W-1:0] column_length = (column_room < column_real) ? column_room : column_real;
  wire [TRI_W-1:0] group_first = {1'b0, group_reg, 4'd0};
  wire [TRI_W-1:0] group_end = group_first + LANES;
  wire column_done = (group_end >= column_length);
  wire walk_done = column_done && ({1'b0, column_reg} == tri_reg - 1'b1);

  // one segment of up to 16 cells of a column per cycle
  reg segment_valid_reg;
  reg [4:0] segment_count_reg;
  wire segment_take;
  wire [4:0] segment_cells = column_done ? column_length[4:0] - group_first[4:0] : 5'd16;

  assign segment_step = (uci_state_reg == UCI_WALK) && (!segment_valid_reg || segment_take);

  // fsl_enc_back_uci_read reads the cells from y and registers the segment
  assign column = column_reg;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_base[i*IDX_W+:IDX_W] = row_base_reg[{group_reg, 4'd0}+i[ROW_W-1:0]];
      lane_valid[i] = (group_first + i[TRI_W-1:0] < column_length);
    end
  end

  always @(posedge clk) begin
    if (uci_state_reg == UCI_SETUP) begin
      row_base_reg[row_reg] <= (row_start_reg[IDX_W-1:0] + offset) & index_mask;
    end
    if (segment_step) begin
      segment_count_reg <= segment_cells;
    end
  end

  // repack segments into beats
  reg [79:0] pack_reg;
  reg [6:0] pack_count_reg;

  wire pack_full = (pack_count_reg >= 7'd64);
  wire [79:0] pack_kept = pack_emit ? {64'd0, pack_reg[79:64]} : pack_reg;
  wire [6:0] pack_kept_count = pack_emit ? (pack_full ? pack_count_reg - 7'd64 : 7'd0)
      : pack_count_reg;

  assign pack_emit = stream_uci && out_free && (pack_full
      || ((uci_state_reg == UCI_FLUSH) && !segment_valid_reg && (pack_count_reg != 7'd0)));
  assign pack_data = pack_reg[63:0];
  assign segment_take = segment_valid_reg && (pack_kept_count < 7'd64);

  wire [79:0] pack_next = pack_kept | ({64'd0, segment_bits} << pack_kept_count);

  always @(posedge clk) begin
    if (rst) begin
      uci_state_reg <= UCI_IDLE;
      segment_valid_reg <= 1'b0;
      pack_count_reg <= 7'd0;
    end else begin
      if (transfer) begin
        uci_state_reg <= job_uci ? UCI_SETUP : UCI_IDLE;
        segment_valid_reg <= 1'b0;
        pack_count_reg <= 7'd0;
      end else begin
        case (uci_state_reg)
          UCI_SETUP: if (setup_done) uci_state_reg <= UCI_WALK;
          UCI_WALK:  if (segment_step && walk_done) uci_state_reg <= UCI_FLUSH;
          UCI_FLUSH: if (last_load) uci_state_reg <= UCI_IDLE;
          default:   ;
        endcase
        if (segment_step) begin
          segment_valid_reg <= 1'b1;
        end else if (segment_take) begin
          segment_valid_reg <= 1'b0;
        end
        pack_count_reg <= pack_kept_count + (segment_take ? {2'd0, segment_count_reg} : 7'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (transfer) begin
      pack_reg <= 80'd0;
      tri_reg <= tri_size;
      row_reg <= {ROW_W{1'b0}};
      row_start_reg <= {`FSL_E_W{1'b0}};
      column_reg <= {ROW_W{1'b0}};
      group_reg <= 3'd0;
    end else begin
      pack_reg <= segment_take ? pack_next : pack_kept;
      if (uci_state_reg == UCI_SETUP) begin
        row_reg <= row_reg + 1'b1;
        row_start_reg <= row_start_reg + {6'd0, tri_reg} - {7'd0, row_reg};
        if (row_filled) begin
          end_row_reg <= row_reg;
          end_column_reg <= e_last[ROW_W-1:0] - row_start_reg[ROW_W-1:0];
        end
      end
      if (segment_step) begin
        if (column_done) begin
          group_reg  <= 3'd0;
          column_reg <= column_reg + 1'b1;
        end else begin
          group_reg <= group_reg + 1'b1;
        end
      end
    end
  end

endmodule
