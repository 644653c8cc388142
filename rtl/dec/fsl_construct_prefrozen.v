`include "fsl_defs.vh"

module fsl_construct_prefrozen (
    input  wire [`FSL_LEAF_W-1:0] index,
    input  wire [            2:0] block_shift,
    input  wire [            4:0] offset_mask,
    input  wire                   puncture,
    input  wire                   shorten,
    input  wire [           31:0] block_frozen,
    input  wire [            4:0] part_block,
    input  wire [            4:0] part_offset,
    input  wire [`FSL_LEAF_W-1:0] low_limit,
    output wire                   frozen
);

  reg  [4:0] block;
  wire [4:0] offset;
  wire       part_hit;
  wire       pattern_hit;

  // sub-block of the interleaver, 32 per code
  always @(*) begin
    case (block_shift)
      3'd0:    block = index[4:0];
      3'd1:    block = index[5:1];
      3'd2:    block = index[6:2];
      3'd3:    block = index[7:3];
      3'd4:    block = index[8:4];
      default: block = index[9:5];
    endcase
  end

  assign offset = index[4:0] & offset_mask;

  // the partial sub-block keeps its head when punctured and its tail when shortened
  assign part_hit = puncture ? (offset < part_offset) : (offset >= part_offset);
  assign pattern_hit = block_frozen[block] | ((block == part_block) & part_hit);
  assign frozen = ((puncture | shorten) & pattern_hit) | (index < low_limit);

endmodule
