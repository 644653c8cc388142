`include "fsl_defs.vh"

module fsl_ratercv_triangle_chk (
    input logic clk,
    input logic rst,
    input logic setup,
    input logic [`FSL_E_W-1:0] e,
    input logic [15:0] bank_we,
    input logic [159:0] bank_word,
    input logic reading,
    input logic [6:0] read_row,
    input logic [2:0] read_block,
    input logic [4:0] read_cells,
    input logic out_valid
);

  localparam int BANKS = 16;
  localparam int WORDS = 1024;

  int unsigned rows;
  int unsigned cells;
  int unsigned written_cells;
  int unsigned read_total;
  int unsigned out_beats;
  bit written[BANKS][WORDS];

  // first row-major index of a row
  function automatic int unsigned row_start(int unsigned row, int unsigned triangle_rows);
    return row * triangle_rows - row * (row - 1) / 2;
  endfunction

  // cells of a row beat that hold e, counted independently of the walk
  function automatic int unsigned beat_cells(int unsigned row, int unsigned block,
                                             int unsigned triangle_rows, int unsigned length);
    int unsigned count;
    count = 0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      int unsigned column;
      column = 16 * block + lane;
      if (row + column < triangle_rows && row_start(row, triangle_rows) + column < length) count++;
    end
    return count;
  endfunction

  // the cells of one write beat, decoded from each bank's word
  bit write_error;
  bit write_twice;
  int unsigned write_column;
  int unsigned write_block;
  int unsigned write_count;

  always_comb begin
    int unsigned word;
    int unsigned row;
    int unsigned column;
    write_error  = 1'b0;
    write_twice  = 1'b0;
    write_column = 0;
    write_block  = 0;
    write_count  = 0;
    word         = 0;
    row          = 0;
    column       = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_we[bank]) begin
        word = 32'(bank_word[10*bank+:10]);
        row = word >> 3;
        column = 16 * (word & 7) + ((bank - row) & 15);
        // the bank rule, cell (r, c) in bank (r + c) mod 16 at word 8r + c/16
        if ((row + column) % 16 != bank || word != 8 * row + column / 16) write_error = 1'b1;
        if (row + column >= rows || row_start(row, rows) + column >= e) write_error = 1'b1;
        if (write_count != 0 && (column != write_column || row / 16 != write_block))
          write_error = 1'b1;
        if (written[bank][word]) write_twice = 1'b1;
        write_column = column;
        write_block  = row / 16;
        write_count++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rows <= 0;
      written_cells <= 0;
      read_total <= 0;
      out_beats <= 0;
    end else if (setup) begin
      int unsigned count;
      count = 0;
      while (count * (count + 1) / 2 < e) count++;
      rows <= count;
      written_cells <= 0;
      read_total <= 0;
      out_beats <= 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int word = 0; word < WORDS; word++) written[bank][word] <= 1'b0;
      end
    end else begin
      written_cells <= written_cells + write_count;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_we[bank]) written[bank][bank_word[10*bank+:10]] <= 1'b1;
      end
      if (reading) read_total <= read_total + 32'(read_cells);
      if (out_valid) out_beats <= out_beats + 1;
    end
  end

  // a write beat is cells of one column and one block of 16 rows, each written once
  a_write_bank_rule :
  assert property (@(posedge clk) disable iff (rst) !write_error);

  a_write_once :
  assert property (@(posedge clk) disable iff (rst) !write_twice);

  // the walks never share the single-port banks
  a_walks_apart :
  assert property (@(posedge clk) disable iff (rst) reading |-> bank_we == '0);

  // every cell of e is in the store before the read walk starts
  a_all_written :
  assert property (@(posedge clk) disable iff (rst) $rose(reading) |-> written_cells == 32'(e));

  // a read beat is one row and one block of 16 columns, inside the triangle
  a_read_in_row :
  assert property (@(posedge clk) disable iff (rst) reading |-> 16 * 32'(read_block) + 32'(read_row) < rows);

  a_read_cells :
  assert property (@(posedge clk) disable iff (rst) reading |-> 32'(read_cells) == beat_cells(
      32'(read_row), 32'(read_block), rows, 32'(e)
  ));

  // the read walk gives e exactly once, repacked into ceil(e/16) beats
  a_read_total :
  assert property (@(posedge clk) disable iff (rst) $fell(reading) |-> read_total == 32'(e));

  a_out_beats :
  assert property (@(posedge clk) disable iff (rst) $fell(
      reading
  ) |=> ##3 out_beats == (32'(e) + 15) / 16);

  // a cell read for e was written by this job
  bit read_unwritten;

  always_comb begin
    read_unwritten = 1'b0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      int unsigned column;
      int unsigned bank;
      column = 16 * read_block + lane;
      bank   = (32'(read_row) + column) % 16;
      if (reading && lane < read_cells && !written[bank][8*32'(read_row)+32'(read_block)])
        read_unwritten = 1'b1;
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (rst) !read_unwritten);

endmodule

bind fsl_ratercv_triangle fsl_ratercv_triangle_chk u_fsl_ratercv_triangle_chk (
    .clk(clk),
    .rst(rst),
    .setup(setup),
    .e(e),
    .bank_we(bank_we_reg),
    .bank_word(bank_word_reg),
    .reading(reading_reg),
    .read_row(row_reg),
    .read_block(read_block_reg),
    .read_cells(row_cells),
    .out_valid(out_valid)
);
