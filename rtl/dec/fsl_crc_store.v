`include "fsl_defs.vh"

module fsl_crc_store #(
    parameter LIST_SIZE = 8,
    parameter K_MAX = `FSL_K_MAX
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   dec_init,
    input  wire                                   sel_valid,
    input  wire [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input  wire [                  LIST_SIZE-1:0] sel_branch,
    input  wire [                  LIST_SIZE-1:0] sel_live,
    input  wire                                   split_info,
    input  wire [                   `FSL_K_W-1:0] split_ordinal,
    input  wire                                   fold_valid,
    input  wire [                   `FSL_K_W-1:0] fold_ordinal,
    input  wire [           `FSL_FOLD_LEAVES-1:0] fold_enable,
    input  wire [ LIST_SIZE*`FSL_FOLD_LEAVES-1:0] fold_bits,
    input  wire [                  LIST_SIZE-1:0] winner,
    output wire [                      K_MAX-1:0] winner_row
);

  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam K_W = `FSL_K_W;
  localparam BANKS = `FSL_FOLD_LEAVES;
  localparam WORD_W = 16;
  localparam WORD_AW = 4;
  localparam WORDS = (K_MAX + WORD_W - 1) / WORD_W;
  localparam ROW_W = K_MAX;
  localparam PTR_W = WORDS * SLOT_W;

  // physical rows and word pointers.
  // rows have no reset: every ordinal below K is written on every path before read-out.
  reg [LIST_SIZE*ROW_W-1:0] data_reg;
  reg [LIST_SIZE*PTR_W-1:0] ptr_reg;

  // current word of every row, the last row padded to whole words
  wire [WORD_AW-1:0] split_word = split_ordinal[K_W-1:WORD_AW];
  wire [LIST_SIZE*ROW_W+WORD_W-1:0] data_padded = {{WORD_W{1'b0}}, data_reg};
  reg [LIST_SIZE*WORD_W-1:0] current_word;

  always @* begin : current_read
    integer r;
    integer w;
    integer j;
    for (r = 0; r < LIST_SIZE; r = r + 1) begin
      current_word[r*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      for (w = 0; w < WORDS; w = w + 1) begin
        for (j = 0; j < WORD_W; j = j + 1) begin
          if (split_word == w[WORD_AW-1:0] && w * WORD_W + j < ROW_W) begin
            current_word[r*WORD_W+j] = data_padded[r*ROW_W+w*WORD_W+j];
          end
        end
      end
    end
  end

  // fold targets, shared by all slots
  reg [ROW_W-1:0] fold_hit;

  always @* begin : fold_target
    integer k;
    reg [K_W-4:0] address;
    for (k = 0; k < ROW_W; k = k + 1) begin
      address = fold_ordinal[K_W-1:3] + {{(K_W - 4) {1'b0}}, (k[2:0] < fold_ordinal[2:0])};
      fold_hit[k] = fold_enable[k[2:0]] && (k[K_W-1:3] == address);
    end
  end

  genvar gl;
  genvar gw;
  generate
    for (gl = 0; gl < LIST_SIZE; gl = gl + 1) begin : g_slot
      wire [SLOT_W-1:0] parent = sel_parent[gl*SLOT_W+:SLOT_W];
      wire branch = sel_branch[gl];
      wire take = sel_valid && sel_live[gl];
      reg [WORD_W-1:0] copy_word;

      // parent's current word with the split's own bit
      always @* begin : copy
        integer j;
        copy_word = current_word[parent*WORD_W+:WORD_W];
        for (j = 0; j < WORD_W; j = j + 1) begin
          if (split_info && split_ordinal[WORD_AW-1:0] == j[WORD_AW-1:0]) begin
            copy_word[j] = branch;
          end
        end
      end

      for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
        localparam WIDTH = (ROW_W - gw * WORD_W < WORD_W) ? ROW_W - gw * WORD_W : WORD_W;
        wire [SLOT_W-1:0] own = gl;

        always @(posedge clk) begin
          if (rst || dec_init) begin
            ptr_reg[(gl*WORDS+gw)*SLOT_W+:SLOT_W] <= own;
          end else if (take) begin
            if (gw < split_word) begin
              ptr_reg[(gl*WORDS+gw)*SLOT_W+:SLOT_W] <= ptr_reg[(parent*WORDS+gw)*SLOT_W+:SLOT_W];
            end else begin
              ptr_reg[(gl*WORDS+gw)*SLOT_W+:SLOT_W] <= own;
            end
          end
        end

        always @(posedge clk) begin : word_write
          integer j;
          if (take && split_word == gw) begin
            data_reg[gl*ROW_W+gw*WORD_W+:WIDTH] <= copy_word[WIDTH-1:0];
          end else if (fold_valid) begin
            for (j = 0; j < WIDTH; j = j + 1) begin
              if (fold_hit[gw*WORD_W+j]) begin
                data_reg[gl*ROW_W+gw*WORD_W+j] <= fold_bits[gl*BANKS+(j%BANKS)];
              end
            end
          end
        end
      end
    end
  endgenerate

  // winner's row through its pointers
  reg [PTR_W-1:0] winner_ptr;
  reg [K_MAX-1:0] row_value;

  always @* begin : flatten
    integer l;
    integer k;
    reg [SLOT_W-1:0] source;
    winner_ptr = {PTR_W{1'b0}};
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      if (winner[l]) begin
        winner_ptr = winner_ptr | ptr_reg[l*PTR_W+:PTR_W];
      end
    end
    for (k = 0; k < K_MAX; k = k + 1) begin
      source = winner_ptr[(k/WORD_W)*SLOT_W+:SLOT_W];
      row_value[k] = data_reg[source*ROW_W+k];
    end
  end

  assign winner_row = row_value;

endmodule
