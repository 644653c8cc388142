`include "fsl_defs.vh"

module fsl_construct_leaf #(
    parameter LM_AW = 6
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     go,
    output reg                      finish,
    input  wire [              6:0] last_word,
    output wire [              6:0] rom_addr,
    input  wire [         8*10-1:0] rom_data,
    input  wire [              2:0] block_shift,
    input  wire [              4:0] offset_mask,
    input  wire                     puncture,
    input  wire                     shorten,
    input  wire [             31:0] block_frozen,
    input  wire [              4:0] part_block,
    input  wire [              4:0] part_offset,
    input  wire [  `FSL_LEAF_W-1:0] low_limit,
    input  wire [  `FSL_LEAF_W-1:0] threshold,
    input  wire [              2:0] pc_valid,
    input  wire [3*`FSL_LEAF_W-1:0] pc_position,
    input  wire                     interleave,
    input  wire                     mask_rnti,
    input  wire [              8:0] a_value,
    input  wire [              8:0] masked_first,
    output wire [  `FSL_CIDX_W-1:0] pi_base,
    input  wire [8*`FSL_CIDX_W-1:0] pi_window,
    output reg                      lm_wr_en,
    output reg  [        LM_AW-1:0] lm_wr_addr,
    output reg  [8*`FSL_LMAP_W-1:0] lm_wr_data,
    output reg                      class_wr_en,
    output reg  [        LM_AW-1:0] class_wr_addr,
    output reg  [          8*2-1:0] class_wr_types
);

  localparam LANES = 8;
  localparam POS_W = `FSL_LEAF_W;
  localparam RANK_W = 10;
  localparam CIDX_W = `FSL_CIDX_W;
  localparam CLASS_FROZEN = 2'd0;
  localparam CLASS_PAYLOAD = 2'd1;
  localparam CLASS_CRC = 2'd2;
  localparam CLASS_PC = 2'd3;

  integer i;

  // word issue in leaf order
  localparam WORD_W = 7;

  reg              issue_active;
  reg [WORD_W-1:0] issue_word;

  always @(posedge clk) begin
    if (rst) begin
      issue_active <= 1'b0;
      issue_word   <= {WORD_W{1'b0}};
    end else if (go) begin
      issue_active <= 1'b1;
      issue_word   <= {WORD_W{1'b0}};
    end else if (issue_active) begin
      issue_word <= issue_word + 7'd1;
      if (issue_word == last_word) issue_active <= 1'b0;
    end
  end

  assign rom_addr = issue_word;

  // stage 1: ranks of eight leaves
  reg                valid1;
  reg                last1;
  reg [  WORD_W-1:0] word1;
  reg [8*RANK_W-1:0] rank1;

  always @(posedge clk) begin
    if (rst) begin
      valid1 <= 1'b0;
      last1  <= 1'b0;
    end else begin
      valid1 <= issue_active;
      last1  <= issue_active & (issue_word == last_word);
    end
    word1 <= issue_word;
    rank1 <= rom_data;
  end

  // stage 2: frozen, pc or data leaf
  // A leaf carries information when it is not pre-frozen and ranks at or above the
  // (K + n_PC)-th eligible position of the walk, so no per-leaf mask is kept.
  wire [POS_W-1:0] lane_index     [0:LANES-1];
  wire [LANES-1:0] lane_prefrozen;
  wire [LANES-1:0] lane_info;
  wire [LANES-1:0] lane_pc;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_index[lane] = {word1, lane[2:0]};

      fsl_construct_prefrozen u_prefrozen (
          .index       (lane_index[lane]),
          .block_shift (block_shift),
          .offset_mask (offset_mask),
          .puncture    (puncture),
          .shorten     (shorten),
          .block_frozen(block_frozen),
          .part_block  (part_block),
          .part_offset (part_offset),
          .low_limit   (low_limit),
          .frozen      (lane_prefrozen[lane])
      );

      assign lane_info[lane] = ~lane_prefrozen[lane] & (rank1[RANK_W*lane+:RANK_W] >= threshold);
      assign lane_pc[lane] = lane_info[lane] &
          ((pc_valid[0] & (lane_index[lane] == pc_position[0*POS_W+:POS_W])) |
           (pc_valid[1] & (lane_index[lane] == pc_position[1*POS_W+:POS_W])) |
           (pc_valid[2] & (lane_index[lane] == pc_position[2*POS_W+:POS_W])));
    end
  endgenerate

  reg              valid2;
  reg              last2;
  reg [WORD_W-1:0] word2;
  reg [ LANES-1:0] data2;
  reg [ LANES-1:0] pc2;

  always @(posedge clk) begin
    if (rst) begin
      valid2 <= 1'b0;
      last2  <= 1'b0;
    end else begin
      valid2 <= valid1;
      last2  <= valid1 & last1;
    end
    word2 <= word1;
    data2 <= lane_info & ~lane_pc;
    pc2   <= lane_pc;
  end

  // stage 3: ordinal of each data leaf, interleaver window read
  reg [CIDX_W-1:0] ordinal_base;
  reg [       3:0] prefix       [0:LANES-1];
  reg [       3:0] word_total;

  always @(*) begin
    word_total = 4'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      prefix[i]  = word_total;
      word_total = word_total + {3'd0, data2[i]};
    end
  end

  assign pi_base = ordinal_base;

  reg              valid3;
  reg              last3;
  reg [WORD_W-1:0] word3;
  reg [ LANES-1:0] data3;
  reg [ LANES-1:0] pc3;
  reg [       2:0] prefix3 [0:LANES-1];
  reg [CIDX_W-1:0] ordinal3[0:LANES-1];

  always @(posedge clk) begin
    if (rst) begin
      valid3       <= 1'b0;
      last3        <= 1'b0;
      ordinal_base <= {CIDX_W{1'b0}};
    end else begin
      valid3 <= valid2;
      last3  <= valid2 & last2;
      if (go) ordinal_base <= {CIDX_W{1'b0}};
      else if (valid2) ordinal_base <= ordinal_base + {{(CIDX_W - 4) {1'b0}}, word_total};
    end
    word3 <= word2;
    data3 <= data2;
    pc3   <= pc2;
    for (i = 0; i < LANES; i = i + 1) begin
      prefix3[i]  <= prefix[i][2:0];
      ordinal3[i] <= ordinal_base + {{(CIDX_W - 4) {1'b0}}, prefix[i]};
    end
  end

  // stage 4: c index
  wire [CIDX_W-1:0] window[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_window
      assign window[lane] = pi_window[CIDX_W*lane+:CIDX_W];
    end
  endgenerate

  reg              valid4;
  reg              last4;
  // the top word bit is unused below the largest DEC_N_MAX
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORD_W-1:0] word4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ LANES-1:0] data4;
  reg [ LANES-1:0] pc4;
  reg [CIDX_W-1:0] cidx4  [0:LANES-1];

  always @(posedge clk) begin
    if (rst) begin
      valid4 <= 1'b0;
      last4  <= 1'b0;
    end else begin
      valid4 <= valid3;
      last4  <= valid3 & last3;
    end
    word4 <= word3;
    data4 <= data3;
    pc4   <= pc3;
    for (i = 0; i < LANES; i = i + 1) begin
      cidx4[i] <= interleave ? window[prefix3[i]] : ordinal3[i];
    end
  end

  // stage 5: leaf map word and leaf classes
  reg [`FSL_LEAF_TYPE_W-1:0] leaf_type [0:LANES-1];
  reg [          CIDX_W-1:0] leaf_cidx [0:LANES-1];
  reg [                 1:0] leaf_class[0:LANES-1];

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      leaf_cidx[i] = {CIDX_W{1'b0}};
      if (pc4[i]) begin
        leaf_type[i]  = `FSL_LEAF_PC;
        leaf_class[i] = CLASS_PC;
      end else if (~data4[i]) begin
        leaf_type[i]  = `FSL_LEAF_FROZEN;
        leaf_class[i] = CLASS_FROZEN;
      end else begin
        leaf_cidx[i] = cidx4[i];
        if ({1'b0, cidx4[i]} < a_value) begin
          leaf_type[i]  = `FSL_LEAF_PAYLOAD;
          leaf_class[i] = CLASS_PAYLOAD;
        end else if (mask_rnti & ({1'b0, cidx4[i]} >= masked_first)) begin
          leaf_type[i]  = `FSL_LEAF_CRC_MASKED;
          leaf_class[i] = CLASS_CRC;
        end else begin
          leaf_type[i]  = `FSL_LEAF_CRC;
          leaf_class[i] = CLASS_CRC;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lm_wr_en    <= 1'b0;
      class_wr_en <= 1'b0;
      finish      <= 1'b0;
    end else begin
      lm_wr_en    <= valid4;
      class_wr_en <= valid4;
      finish      <= valid4 & last4;
    end
    lm_wr_addr    <= word4[LM_AW-1:0];
    class_wr_addr <= word4[LM_AW-1:0];
    for (i = 0; i < LANES; i = i + 1) begin
      lm_wr_data[`FSL_LMAP_W*i+:`FSL_LMAP_W] <= {leaf_type[i], leaf_cidx[i]};
      class_wr_types[2*i+:2] <= leaf_class[i];
    end
  end

endmodule
