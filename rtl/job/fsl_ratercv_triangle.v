`include "fsl_defs.vh"

module fsl_ratercv_triangle (
    input clk,
    input rst,

    // job
    input setup,
    input [`FSL_E_W-1:0] e,
    input [13:0] base,
    input descramble,
    output span_valid,
    output [10:0] span,

    // gold sequence
    input [15:0] gold_bits,
    output gold_advance,

    // occasion buffer reads, one column beat a step
    output rd_en,
    output [13:0] rd_addr,
    input [16*`FSL_LLR_IN_W-1:0] rd_data,

    // e in order, sixteen cells a beat
    output out_valid,
    output [16*(`FSL_LLR_IN_W+1)-1:0] out_data
);

  localparam IN_W = `FSL_LLR_IN_W;
  localparam CELL_W = IN_W + 1;
  localparam BANKS = 16;
  localparam WORD_W = 10;
  localparam [10:0] SPAN_GAP = 11'd5;

  integer i;

  // triangle rows, size and walk length
  wire [7:0] rows_value;
  wire [`FSL_E_W-1:0] size_value;
  wire [`FSL_E_W-8:0] size_high_unused = size_value[`FSL_E_W-1:7];
  wire [9:0] walk_value;

  fsl_ratercv_rows u_rows (
      .e(e),
      .rows(rows_value),
      .size(size_value),
      .walk(walk_value)
  );

  reg prime_reg;
  reg place_reg;
  reg [7:0] rows_reg;
  reg [6:0] size_reg;
  reg [9:0] walk_reg;
  reg [6:0] deficit_reg;

  assign span_valid = prime_reg;
  assign span = {walk_reg, 1'b0} + SPAN_GAP;

  // empty cells fill whole rows at the bottom and cut the row above them short
  localparam [16*7-1:0] SMALL_SIZES = {
    7'd120,
    7'd105,
    7'd91,
    7'd78,
    7'd66,
    7'd55,
    7'd45,
    7'd36,
    7'd28,
    7'd21,
    7'd15,
    7'd10,
    7'd6,
    7'd3,
    7'd1,
    7'd0
  };

  reg  [3:0] empty_rows;
  reg  [6:0] empty_size;
  wire [7:0] full_rows = rows_reg - {4'd0, empty_rows};
  wire [7:0] cut_column = {4'd0, empty_rows} + 8'd1 - {1'b0, deficit_reg - empty_size};

  always @(*) begin
    empty_rows = 4'd0;
    empty_size = 7'd0;
    for (i = 1; i < 16; i = i + 1) begin
      if (SMALL_SIZES[7*i+:7] <= deficit_reg) begin
        empty_rows = i[3:0];
        empty_size = SMALL_SIZES[7*i+:7];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prime_reg <= 1'b0;
      place_reg <= 1'b0;
      rows_reg <= 8'd0;
      size_reg <= 7'd0;
      walk_reg <= 10'd0;
      deficit_reg <= 7'd0;
    end else begin
      prime_reg <= setup;
      place_reg <= prime_reg;
      if (setup) begin
        rows_reg <= rows_value;
        size_reg <= size_value[6:0];
        walk_reg <= walk_value;
      end
      if (prime_reg) begin
        deficit_reg <= size_reg - e[6:0];
      end
    end
  end

  // write walk, column by column in beats of 16 rows
  reg walking_reg;
  reg [6:0] column_reg;
  reg [2:0] block_reg;
  reg [7:0] length_reg;
  reg [7:0] limit_reg;
  reg [7:0] full_rows_reg;
  reg [7:0] cut_reg;
  reg [13:0] addr_reg;

  wire [7:0] block_first = {1'b0, block_reg, 4'd0};
  wire [7:0] block_end = block_first + 8'd16;
  wire [7:0] valid_rows = (limit_reg > block_first) ? limit_reg - block_first : 8'd0;
  wire [4:0] cells = (valid_rows > 8'd16) ? 5'd16 : valid_rows[4:0];
  wire column_end = (length_reg <= block_end);
  wire write_end = column_end && (length_reg == 8'd1);
  wire [7:0] next_length = length_reg - 8'd1;
  wire [7:0] next_column = {1'b0, column_reg} + 8'd1;
  wire [7:0] next_rows = (next_column >= cut_reg) ? full_rows_reg - 8'd1 : full_rows_reg;
  wire [7:0] next_limit = (next_length < next_rows) ? next_length : next_rows;

  assign rd_en   = walking_reg && (cells != 5'd0);
  assign rd_addr = addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      walking_reg <= 1'b0;
      column_reg <= 7'd0;
      block_reg <= 3'd0;
      length_reg <= 8'd0;
      limit_reg <= 8'd0;
      full_rows_reg <= 8'd0;
      cut_reg <= 8'd0;
      addr_reg <= 14'd0;
    end else if (place_reg) begin
      walking_reg <= 1'b1;
      column_reg <= 7'd0;
      block_reg <= 3'd0;
      length_reg <= rows_reg;
      limit_reg <= full_rows;
      full_rows_reg <= full_rows;
      cut_reg <= cut_column;
      addr_reg <= base;
    end else if (walking_reg) begin
      addr_reg <= addr_reg + {9'd0, cells};
      if (column_end) begin
        column_reg  <= next_column[6:0];
        block_reg   <= 3'd0;
        length_reg  <= next_length;
        limit_reg   <= next_limit;
        walking_reg <= !write_end;
      end else begin
        block_reg <= block_reg + 3'd1;
      end
    end
  end

  // beat details wait for the read data
  reg fetch_valid_reg;
  reg fetch_last_reg;
  reg [6:0] fetch_column_reg;
  reg [2:0] fetch_block_reg;
  reg [4:0] fetch_cells_reg;
  reg data_valid_reg;
  reg data_last_reg;
  reg [6:0] data_column_reg;
  reg [2:0] data_block_reg;
  reg [4:0] data_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
      fetch_last_reg <= 1'b0;
      fetch_column_reg <= 7'd0;
      fetch_block_reg <= 3'd0;
      fetch_cells_reg <= 5'd0;
      data_valid_reg <= 1'b0;
      data_last_reg <= 1'b0;
      data_column_reg <= 7'd0;
      data_block_reg <= 3'd0;
      data_cells_reg <= 5'd0;
    end else begin
      fetch_valid_reg <= walking_reg;
      fetch_last_reg <= walking_reg && write_end;
      fetch_column_reg <= column_reg;
      fetch_block_reg <= block_reg;
      fetch_cells_reg <= cells;
      data_valid_reg <= fetch_valid_reg;
      data_last_reg <= fetch_last_reg;
      data_column_reg <= fetch_column_reg;
      data_block_reg <= fetch_block_reg;
      data_cells_reg <= fetch_cells_reg;
    end
  end

  // gold bits of the beat from a window of 32
  reg  [15:0] gold_low_reg;
  reg  [ 3:0] gold_pointer_reg;
  wire [31:0] gold_window = {gold_bits, gold_low_reg};
  wire [31:0] gold_beat = gold_window >> gold_pointer_reg;
  wire [ 4:0] gold_sum = {1'b0, gold_pointer_reg} + data_cells_reg;

  assign gold_advance = prime_reg || (data_valid_reg && gold_sum[4]);

  always @(posedge clk) begin
    if (rst) begin
      gold_low_reg <= 16'd0;
      gold_pointer_reg <= 4'd0;
    end else if (prime_reg) begin
      gold_low_reg <= gold_bits;
      gold_pointer_reg <= 4'd0;
    end else if (data_valid_reg) begin
      gold_pointer_reg <= gold_sum[3:0];
      if (gold_sum[4]) begin
        gold_low_reg <= gold_bits;
      end
    end
  end

  // descramble, then rotate lane (b - c) mod 16 into bank b
  reg [16*CELL_W-1:0] flipped;
  reg [CELL_W-1:0] cell_value;
  reg [3:0] bank_lane;
  reg [BANKS-1:0] bank_we_next;
  reg [BANKS*WORD_W-1:0] bank_word_next;
  reg [BANKS*CELL_W-1:0] bank_data_next;

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      cell_value = {rd_data[IN_W*i+IN_W-1], rd_data[IN_W*i+:IN_W]};
      flipped[CELL_W*i+:CELL_W] = (descramble && gold_beat[i]) ? -cell_value : cell_value;
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      bank_lane = i[3:0] - data_column_reg[3:0];
      bank_we_next[i] = data_valid_reg && ({1'b0, bank_lane} < data_cells_reg);
      bank_word_next[WORD_W*i+:WORD_W] = {data_block_reg, bank_lane, data_column_reg[6:4]};
      bank_data_next[CELL_W*i+:CELL_W] = flipped[CELL_W*bank_lane+:CELL_W];
    end
  end

  reg [BANKS-1:0] bank_we_reg;
  reg [BANKS*WORD_W-1:0] bank_word_reg;
  reg [BANKS*CELL_W-1:0] bank_data_reg;
  reg write_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      bank_we_reg <= {BANKS{1'b0}};
      bank_word_reg <= {BANKS * WORD_W{1'b0}};
      bank_data_reg <= {BANKS * CELL_W{1'b0}};
      write_last_reg <= 1'b0;
    end else begin
      bank_we_reg <= bank_we_next;
      bank_word_reg <= bank_word_next;
      bank_data_reg <= bank_data_next;
      write_last_reg <= data_last_reg;
    end
  end

  // read walk, row by row in beats of 16 columns, after the last store write
  reg reading_reg;
  reg [6:0] row_reg;
  reg [2:0] read_block_reg;
  reg [7:0] row_length_reg;
  reg [7:0] left_reg;
  reg [`FSL_E_W-1:0] remaining_reg;

  wire [4:0] row_beat = (left_reg > 8'd16) ? 5'd16 : left_reg[4:0];
  wire [4:0] row_cells = (remaining_reg > {9'd0, row_beat}) ? row_beat : remaining_reg[4:0];
  wire row_end = (left_reg <= 8'd16);
  wire read_end = row_end && (row_length_reg == 8'd1);
  wire [7:0] next_row_length = row_length_reg - 8'd1;

  always @(posedge clk) begin
    if (rst) begin
      reading_reg <= 1'b0;
      row_reg <= 7'd0;
      read_block_reg <= 3'd0;
      row_length_reg <= 8'd0;
      left_reg <= 8'd0;
      remaining_reg <= {`FSL_E_W{1'b0}};
    end else if (write_last_reg) begin
      reading_reg <= 1'b1;
      row_reg <= 7'd0;
      read_block_reg <= 3'd0;
      row_length_reg <= rows_reg;
      left_reg <= rows_reg;
      remaining_reg <= e;
    end else if (reading_reg) begin
      remaining_reg <= remaining_reg - {9'd0, row_cells};
      if (row_end) begin
        row_reg <= row_reg + 7'd1;
        read_block_reg <= 3'd0;
        row_length_reg <= next_row_length;
        left_reg <= next_row_length;
        reading_reg <= !read_end;
      end else begin
        read_block_reg <= read_block_reg + 3'd1;
        left_reg <= left_reg - 8'd16;
      end
    end
  end

  // store banks
  wire [WORD_W-1:0] read_word = {row_reg, read_block_reg};
  wire [BANKS*CELL_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      fsl_ram_sp_packed #(
          .WIDTH(CELL_W),
          .DEPTH(1 << WORD_W)
      ) u_bank (
          .clk(clk),
          .ce(bank_we_reg[bank] || reading_reg),
          .we(bank_we_reg[bank]),
          .addr(reading_reg ? read_word : bank_word_reg[WORD_W*bank+:WORD_W]),
          .wdata(bank_data_reg[CELL_W*bank+:CELL_W]),
          .rdata(bank_rdata[CELL_W*bank+:CELL_W])
      );
    end
  endgenerate

  // rotate bank (r + i) mod 16 back into lane i
  reg piece_valid;
  reg [16*CELL_W-1:0] piece_data;
  reg [4:0] piece_count;
  reg piece_last;
  reg bank_valid_reg;
  reg bank_last_reg;
  reg [3:0] bank_row_reg;
  reg [4:0] bank_cells_reg;
  reg [16*CELL_W-1:0] lanes;
  reg [3:0] lane_bank;

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      lane_bank = i[3:0] + bank_row_reg;
      lanes[CELL_W*i+:CELL_W] = bank_rdata[CELL_W*lane_bank+:CELL_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bank_valid_reg <= 1'b0;
      bank_last_reg <= 1'b0;
      bank_row_reg <= 4'd0;
      bank_cells_reg <= 5'd0;
      piece_valid <= 1'b0;
      piece_data <= {16 * CELL_W{1'b0}};
      piece_count <= 5'd0;
      piece_last <= 1'b0;
    end else begin
      bank_valid_reg <= reading_reg;
      bank_last_reg <= reading_reg && read_end;
      bank_row_reg <= row_reg[3:0];
      bank_cells_reg <= row_cells;
      piece_valid <= bank_valid_reg;
      piece_data <= lanes;
      piece_count <= bank_cells_reg;
      piece_last <= bank_last_reg;
    end
  end

  // repack row beats into full beats of e
  fsl_ratercv_pack #(
      .LANE_W(CELL_W)
  ) u_pack (
      .clk(clk),
      .rst(rst),
      .clear(setup),
      .in_valid(piece_valid),
      .in_data(piece_data),
      .in_count(piece_count),
      .in_last(piece_last),
      .out_valid(out_valid),
      .out_data(out_data)
  );

endmodule
