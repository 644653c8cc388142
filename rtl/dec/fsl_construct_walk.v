`include "fsl_defs.vh"

module fsl_construct_walk (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     go,
    output reg                      finish,
    output wire [              6:0] rom_addr,
    input  wire [         8*10-1:0] rom_data,
    input  wire [             10:0] code_length,
    input  wire [              2:0] block_shift,
    input  wire [              4:0] offset_mask,
    input  wire                     puncture,
    input  wire                     shorten,
    input  wire [             31:0] block_frozen,
    input  wire [              4:0] part_block,
    input  wire [              4:0] part_offset,
    input  wire [  `FSL_LEAF_W-1:0] low_limit,
    input  wire [              8:0] info_target,
    input  wire [              8:0] low_first,
    input  wire [              8:0] top_target,
    input  wire                     weight_pc,
    output reg  [  `FSL_LEAF_W-1:0] threshold,
    output reg                      threshold_valid,
    output wire [            3-1:0] pc_valid,
    output wire [3*`FSL_LEAF_W-1:0] pc_position
);

  localparam LANES = 8;
  localparam POS_W = `FSL_LEAF_W;
  localparam COUNT_W = 11;
  localparam WEIGHT_W = 4;
  localparam PC_SLOTS = 3;
  localparam [6:0] FIRST_WORD = 7'd127;

  integer       i;

  // word issue, most reliable word first
  reg           issue_active;
  reg     [6:0] issue_word;

  always @(posedge clk) begin
    if (rst) begin
      issue_active <= 1'b0;
      issue_word   <= 7'd0;
    end else if (go) begin
      issue_active <= 1'b1;
      issue_word   <= FIRST_WORD;
    end else if (issue_active) begin
      issue_word <= issue_word - 7'd1;
      if (issue_word == 7'd0) issue_active <= 1'b0;
    end
  end

  assign rom_addr = issue_word;

  // stage 1: rom word
  reg            valid1;
  reg            last1;
  reg [     6:0] word1;
  reg [8*10-1:0] data1;

  always @(posedge clk) begin
    if (rst) begin
      valid1 <= 1'b0;
      last1  <= 1'b0;
    end else begin
      valid1 <= issue_active;
      last1  <= issue_active & (issue_word == 7'd0);
    end
    word1 <= issue_word;
    data1 <= rom_data;
  end

  // stage 2: eligibility and row weight, lane 0 holds the highest rank
  wire [POS_W-1:0] lane_position  [0:LANES-1];
  wire [LANES-1:0] lane_prefrozen;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_position[lane] = data1[(LANES-1-lane)*POS_W+:POS_W];

      fsl_construct_prefrozen u_prefrozen (
          .index       (lane_position[lane]),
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
    end
  endgenerate

  reg                valid2;
  reg                last2;
  reg [         6:0] word2;
  reg [   LANES-1:0] eligible2;
  reg [   POS_W-1:0] position2 [0:LANES-1];
  reg [WEIGHT_W-1:0] weight2   [0:LANES-1];

  always @(posedge clk) begin
    if (rst) begin
      valid2 <= 1'b0;
      last2  <= 1'b0;
    end else begin
      valid2 <= valid1;
      last2  <= valid1 & last1;
    end
    word2 <= word1;
    for (i = 0; i < LANES; i = i + 1) begin
      eligible2[i] <= valid1 & ({1'b0, lane_position[i]} < code_length) & ~lane_prefrozen[i];
      position2[i] <= lane_position[i];
      weight2[i]   <= popcount(lane_position[i]);
    end
  end

  // stage 3: eligible ordinal of each lane
  reg [COUNT_W-1:0] eligible_count;
  reg [COUNT_W-1:0] ordinal        [0:LANES-1];
  reg [        3:0] word_total;

  always @(*) begin
    word_total = 4'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      ordinal[i] = eligible_count + {{(COUNT_W - 4) {1'b0}}, word_total};
      word_total = word_total + {3'd0, eligible2[i]};
    end
  end

  reg                valid3;
  reg                last3;
  reg [         6:0] word3;
  reg [   LANES-1:0] boundary3;
  reg [   LANES-1:0] low3;
  reg [         1:0] slot3     [0:LANES-1];
  reg [   LANES-1:0] top3;
  reg [   POS_W-1:0] position3 [0:LANES-1];
  reg [WEIGHT_W-1:0] weight3   [0:LANES-1];

  always @(posedge clk) begin
    if (rst) begin
      valid3         <= 1'b0;
      last3          <= 1'b0;
      eligible_count <= {COUNT_W{1'b0}};
    end else begin
      valid3 <= valid2;
      last3  <= valid2 & last2;
      if (go) eligible_count <= {COUNT_W{1'b0}};
      else if (valid2) eligible_count <= eligible_count + {{(COUNT_W - 4) {1'b0}}, word_total};
    end
    word3 <= word2;
    for (i = 0; i < LANES; i = i + 1) begin
      boundary3[i] <= eligible2[i] & (ordinal[i] == {2'b00, info_target} - 11'd1);
      low3[i]      <= eligible2[i] & (ordinal[i] >= {2'b00, low_first})
                                   & (ordinal[i] < {2'b00, info_target});
      slot3[i] <= ordinal[i][1:0] - low_first[1:0];
      top3[i] <= eligible2[i] & (ordinal[i] < {2'b00, top_target});
      position3[i] <= position2[i];
      weight3[i] <= weight2[i];
    end
  end

  // stage 4: threshold rank, low-reliability pc slots, minimum-weight candidate
  reg  [LANES-1:0]    candidate_valid [0:3];
  reg  [WEIGHT_W-1:0] candidate_weight[0:3][0:LANES-1];
  reg  [POS_W-1:0]    candidate_pos   [0:3][0:LANES-1];
  integer level;
  integer pair;

  // pairwise tree, the left (more reliable) lane wins a tie
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      candidate_valid[0][i]  = top3[i];
      candidate_weight[0][i] = weight3[i];
      candidate_pos[0][i]    = position3[i];
    end
    for (level = 1; level < 4; level = level + 1) begin
      for (pair = 0; pair < LANES; pair = pair + 1) begin
        candidate_valid[level][pair]  = 1'b0;
        candidate_weight[level][pair] = {WEIGHT_W{1'b0}};
        candidate_pos[level][pair]    = {POS_W{1'b0}};
      end
      for (pair = 0; pair < (LANES >> level); pair = pair + 1) begin
        if (candidate_valid[level-1][2*pair] &
            (~candidate_valid[level-1][2*pair+1] |
             (candidate_weight[level-1][2*pair] <= candidate_weight[level-1][2*pair+1]))) begin
          candidate_valid[level][pair]  = 1'b1;
          candidate_weight[level][pair] = candidate_weight[level-1][2*pair];
          candidate_pos[level][pair]    = candidate_pos[level-1][2*pair];
        end else begin
          candidate_valid[level][pair]  = candidate_valid[level-1][2*pair+1];
          candidate_weight[level][pair] = candidate_weight[level-1][2*pair+1];
          candidate_pos[level][pair]    = candidate_pos[level-1][2*pair+1];
        end
      end
    end
  end

  reg                    best_valid;
  reg     [WEIGHT_W-1:0] best_weight;
  reg     [   POS_W-1:0] best_position;
  reg     [PC_SLOTS-1:0] low_valid;
  reg     [   POS_W-1:0] low_position  [0:PC_SLOTS-1];
  integer                slot;

  always @(posedge clk) begin
    if (rst) begin
      finish          <= 1'b0;
      threshold_valid <= 1'b0;
      best_valid      <= 1'b0;
      low_valid       <= {PC_SLOTS{1'b0}};
    end else begin
      finish <= valid3 & last3;
      if (go) begin
        threshold_valid <= 1'b0;
        best_valid      <= 1'b0;
        low_valid       <= {PC_SLOTS{1'b0}};
      end else if (valid3) begin
        for (i = 0; i < LANES; i = i + 1) begin
          if (boundary3[i]) threshold_valid <= 1'b1;
          for (slot = 0; slot < PC_SLOTS; slot = slot + 1) begin
            if (low3[i] & (slot3[i] == slot[1:0])) low_valid[slot] <= 1'b1;
          end
        end
        if (candidate_valid[3][0] & (~best_valid | (candidate_weight[3][0] < best_weight))) begin
          best_valid <= 1'b1;
        end
      end
    end
    if (go) begin
      threshold     <= {POS_W{1'b0}};
      best_weight   <= {WEIGHT_W{1'b1}};
      best_position <= {POS_W{1'b0}};
      for (slot = 0; slot < PC_SLOTS; slot = slot + 1) low_position[slot] <= {POS_W{1'b0}};
    end else if (valid3) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (boundary3[i]) threshold <= {word3, 3'd7 - i[2:0]};
        for (slot = 0; slot < PC_SLOTS; slot = slot + 1) begin
          if (low3[i] & (slot3[i] == slot[1:0])) low_position[slot] <= position3[i];
        end
      end
      if (candidate_valid[3][0] & (~best_valid | (candidate_weight[3][0] < best_weight))) begin
        best_weight   <= candidate_weight[3][0];
        best_position <= candidate_pos[3][0];
      end
    end
  end

  // the minimum-weight bit takes the last slot
  assign pc_valid = {weight_pc ? best_valid : low_valid[2], low_valid[1:0]};
  assign pc_position = {
    weight_pc ? best_position : low_position[2], low_position[1], low_position[0]
  };

  function automatic [WEIGHT_W-1:0] popcount;
    input [POS_W-1:0] value;
    integer bit_index;
    begin
      popcount = {WEIGHT_W{1'b0}};
      for (bit_index = 0; bit_index < POS_W; bit_index = bit_index + 1) begin
        popcount = popcount + {{(WEIGHT_W - 1) {1'b0}}, value[bit_index]};
      end
    end
  endfunction

endmodule
