`include "fsl_defs.vh"

module fsl_construct_class #(
    parameter DEC_N_MAX = 512,
    parameter LM_AW     = 6
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   wr_en,
    input  wire [      LM_AW-1:0] wr_addr,
    input  wire [        8*2-1:0] wr_types,
    input  wire [            3:0] rd_stage,
    input  wire [`FSL_LEAF_W-1:0] rd_leaf,
    output reg  [  `FSL_OP_W-1:0] rd_op
);

  localparam WORDS = DEC_N_MAX / 8;
  localparam DEPTH4 = (DEC_N_MAX >= 16) ? DEC_N_MAX / 16 : 1;
  localparam DEPTH5 = (DEC_N_MAX >= 32) ? DEC_N_MAX / 32 : 1;
  localparam DEPTH6 = (DEC_N_MAX >= 64) ? DEC_N_MAX / 64 : 1;
  localparam A4_W = (LM_AW > 1) ? LM_AW - 1 : 1;
  localparam A5_W = (LM_AW > 2) ? LM_AW - 2 : 1;
  localparam A6_W = (LM_AW > 3) ? LM_AW - 3 : 1;
  localparam CODE_W = 3;
  localparam [`FSL_OP_W-1:0] OP_F = `FSL_OP_F;
  localparam [`FSL_OP_W-1:0] OP_R0 = `FSL_OP_R0;
  localparam [`FSL_OP_W-1:0] OP_R1 = `FSL_OP_R1;
  localparam [`FSL_OP_W-1:0] OP_REP = `FSL_OP_REP;
  localparam [`FSL_OP_W-1:0] OP_SPC = `FSL_OP_SPC;
  localparam CLASS_FROZEN = 2'd0;
  localparam CLASS_PAYLOAD = 2'd1;
  localparam CLASS_PC = 2'd3;

  // node flags: all frozen, all payload, repetition and parity-check shapes
  localparam FLAG_W = 4;
  localparam FLAG_ZERO = 0;
  localparam FLAG_ONE = 1;
  localparam FLAG_REP = 2;
  localparam FLAG_SPC = 3;

  integer              i;

  // leaf classes and node codes of stages 3 to 6
  reg     [   8*2-1:0] leaf_mem     [ 0:WORDS-1];
  reg     [CODE_W-1:0] stage3_mem   [ 0:WORDS-1];
  reg     [CODE_W-1:0] stage4_mem   [0:DEPTH4-1];
  reg     [CODE_W-1:0] stage5_mem   [0:DEPTH5-1];
  reg     [CODE_W-1:0] stage6_mem   [0:DEPTH6-1];

  // bottom-up flags of the word being written
  reg                  all_frozen;
  reg                  all_payload;
  reg                  tail_payload;
  reg                  head_frozen;
  reg     [FLAG_W-1:0] flags3;
  reg     [FLAG_W-1:0] flags4;
  reg     [FLAG_W-1:0] flags5;
  reg     [FLAG_W-1:0] flags6;
  reg     [FLAG_W-1:0] hold3;
  reg     [FLAG_W-1:0] hold4;
  reg     [FLAG_W-1:0] hold5;

  always @(*) begin
    all_frozen  = 1'b1;
    all_payload = 1'b1;
    for (i = 0; i < 8; i = i + 1) begin
      all_frozen  = all_frozen & (wr_types[2*i+:2] == CLASS_FROZEN);
      all_payload = all_payload & (wr_types[2*i+:2] == CLASS_PAYLOAD);
    end
    tail_payload = 1'b1;
    for (i = 0; i < 7; i = i + 1) tail_payload = tail_payload & (wr_types[2*i+:2] == CLASS_FROZEN);
    tail_payload = tail_payload & (wr_types[14+:2] == CLASS_PAYLOAD);
    head_frozen  = wr_types[0+:2] == CLASS_FROZEN;
    for (i = 1; i < 8; i = i + 1) head_frozen = head_frozen & (wr_types[2*i+:2] == CLASS_PAYLOAD);

    flags3[FLAG_ZERO] = all_frozen;
    flags3[FLAG_ONE] = all_payload;
    flags3[FLAG_REP] = tail_payload;
    flags3[FLAG_SPC] = head_frozen;
    flags4 = merge(hold3, flags3);
    flags5 = merge(hold4, flags4);
    flags6 = merge(hold5, flags5);
  end

  // the widths of the upper stages depend on DEC_N_MAX
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LM_AW-1:0] wr_addr4 = wr_addr >> 1;
  wire [LM_AW-1:0] wr_addr5 = wr_addr >> 2;
  wire [LM_AW-1:0] wr_addr6 = wr_addr >> 3;
  wire [`FSL_LEAF_W-1:0] rd_leaf4 = rd_leaf >> 4;
  wire [`FSL_LEAF_W-1:0] rd_leaf5 = rd_leaf >> 5;
  wire [`FSL_LEAF_W-1:0] rd_leaf6 = rd_leaf >> 6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (wr_en) begin
      leaf_mem[wr_addr]   <= wr_types;
      stage3_mem[wr_addr] <= encode(flags3);
      if (wr_addr[0] == 1'b0) hold3 <= flags3;
      else stage4_mem[wr_addr4[A4_W-1:0]] <= encode(flags4);
      if (wr_addr[1:0] == 2'd1) hold4 <= flags4;
      if (wr_addr[1:0] == 2'd3) stage5_mem[wr_addr5[A5_W-1:0]] <= encode(flags5);
      if (wr_addr[2:0] == 3'd3) hold5 <= flags5;
      if (wr_addr[2:0] == 3'd7) stage6_mem[wr_addr6[A6_W-1:0]] <= encode(flags6);
    end
  end

  // lookup of one node, stages 0 to 2 from its leaves
  wire [    LM_AW-1:0] rd_word = rd_leaf[LM_AW+2:3];
  wire [      8*2-1:0] rd_leaves = leaf_mem[rd_word];
  wire [      4*2-1:0] rd_quad = rd_leaf[2] ? rd_leaves[15:8] : rd_leaves[7:0];
  reg  [          1:0] quad                                                    [0:3];
  reg  [`FSL_OP_W-1:0] lookup;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) quad[i] = rd_quad[2*i+:2];
    case (rd_stage)
      4'd0: begin
        case (quad[rd_leaf[1:0]])
          CLASS_FROZEN: lookup = `FSL_OP_R0;
          CLASS_PC:     lookup = `FSL_OP_PC;
          default:      lookup = `FSL_OP_LEAF;
        endcase
      end
      4'd1: begin
        if (rd_leaf[1]) lookup = pair_op(quad[2], quad[3]);
        else lookup = pair_op(quad[0], quad[1]);
      end
      4'd2: lookup = quad_op(quad[0], quad[1], quad[2], quad[3]);
      4'd3: lookup = {1'b0, stage3_mem[rd_word]};
      4'd4: lookup = {1'b0, stage4_mem[rd_leaf4[A4_W-1:0]]};
      4'd5: lookup = {1'b0, stage5_mem[rd_leaf5[A5_W-1:0]]};
      4'd6: lookup = {1'b0, stage6_mem[rd_leaf6[A6_W-1:0]]};
      default: lookup = `FSL_OP_F;
    endcase
  end

  always @(posedge clk) begin
    if (rst) rd_op <= `FSL_OP_F;
    else rd_op <= lookup;
  end

  function automatic [FLAG_W-1:0] merge;
    input [FLAG_W-1:0] left;
    input [FLAG_W-1:0] right;
    begin
      merge[FLAG_ZERO] = left[FLAG_ZERO] & right[FLAG_ZERO];
      merge[FLAG_ONE]  = left[FLAG_ONE] & right[FLAG_ONE];
      merge[FLAG_REP]  = left[FLAG_ZERO] & right[FLAG_REP];
      merge[FLAG_SPC]  = left[FLAG_SPC] & right[FLAG_ONE];
    end
  endfunction

  // node shapes are exclusive from four leaves up, so three bits of the op code hold them
  function automatic [CODE_W-1:0] encode;
    input [FLAG_W-1:0] flags;
    begin
      if (flags[FLAG_ZERO]) encode = OP_R0[CODE_W-1:0];
      else if (flags[FLAG_ONE]) encode = OP_R1[CODE_W-1:0];
      else if (flags[FLAG_REP]) encode = OP_REP[CODE_W-1:0];
      else if (flags[FLAG_SPC]) encode = OP_SPC[CODE_W-1:0];
      else encode = OP_F[CODE_W-1:0];
    end
  endfunction

  function automatic [`FSL_OP_W-1:0] pair_op;
    input [1:0] left;
    input [1:0] right;
    begin
      if ((left == CLASS_FROZEN) & (right == CLASS_FROZEN)) pair_op = `FSL_OP_R0;
      else if ((left == CLASS_PAYLOAD) & (right == CLASS_PAYLOAD)) pair_op = `FSL_OP_R1;
      else if ((left == CLASS_FROZEN) & (right == CLASS_PAYLOAD)) pair_op = `FSL_OP_REP;
      else pair_op = `FSL_OP_F;
    end
  endfunction

  function automatic [`FSL_OP_W-1:0] quad_op;
    input [1:0] leaf0;
    input [1:0] leaf1;
    input [1:0] leaf2;
    input [1:0] leaf3;
    reg frozen01;
    reg frozen2;
    reg payload12;
    reg payload3;
    begin
      frozen01  = (leaf0 == CLASS_FROZEN) & (leaf1 == CLASS_FROZEN);
      frozen2   = leaf2 == CLASS_FROZEN;
      payload12 = (leaf1 == CLASS_PAYLOAD) & (leaf2 == CLASS_PAYLOAD);
      payload3  = leaf3 == CLASS_PAYLOAD;
      if (frozen01 & frozen2 & (leaf3 == CLASS_FROZEN)) quad_op = `FSL_OP_R0;
      else if ((leaf0 == CLASS_PAYLOAD) & payload12 & payload3) quad_op = `FSL_OP_R1;
      else if (frozen01 & frozen2 & payload3) quad_op = `FSL_OP_REP;
      else if ((leaf0 == CLASS_FROZEN) & payload12 & payload3) quad_op = `FSL_OP_SPC;
      else quad_op = `FSL_OP_F;
    end
  endfunction

endmodule
