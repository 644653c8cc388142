`include "fsl_defs.vh"

module fsl_ratercv_deil #(
    parameter ENGINES = 2,
    parameter ENGINE_W = 1,
    parameter Y_AW = 5,
    parameter CH_AW = 5
) (
    input clk,
    input rst,
    input active,
    input [5:0] index,
    input [`FSL_N_LOG_W-1:0] n_log,
    input [10:0] punctured_to,
    input [10:0] shortened_from,
    input [ENGINE_W-1:0] engine,
    output y_re,
    output [Y_AW-1:0] y_raddr,
    input [16*`FSL_LLR_W-1:0] y_rdata,
    output reg [ENGINES-1:0] ch_wr_en,
    output reg [CH_AW-1:0] ch_wr_addr,
    output reg [16*`FSL_LLR_W-1:0] ch_wr_data
);

  localparam W = `FSL_LLR_W;
  localparam BEAT_W = 16 * W;

  // inverse of the sub-block interleaver pattern of 38.212 table 5.4.1.1-1, entry at [5s +: 5]
  localparam [159:0] SUBBLOCK_INVERSE = 160'hffbbbe6b38bd6717b569b525073148398a320820;

  wire [4:0] block;
  wire half;
  wire [4:0] source_block;
  wire [3:0] shift;
  localparam POS_W = CH_AW + 4;

  wire [POS_W-1:0] source_pos;
  wire [POS_W-1:0] target_pos;
  wire [4:0] piece;

  // n = 1024 walks each sub-block in two beats
  assign block = (n_log == 4'd10) ? index[5:1] : index[4:0];
  assign half = (n_log == 4'd10) && index[0];
  assign source_block = SUBBLOCK_INVERSE[5*block+:5];
  assign shift = n_log - 4'd5;
  assign source_pos = ({{(POS_W - 5) {1'b0}}, source_block} << shift) + {{(POS_W - 5) {1'b0}}, half, 4'd0};
  assign target_pos = ({{(POS_W - 5) {1'b0}}, block} << shift) + {{(POS_W - 5) {1'b0}}, half, 4'd0};
  assign piece = (n_log >= 4'd9) ? 5'd16 : (5'd1 << shift);

  assign y_re = active;
  assign y_raddr = source_pos[4+:Y_AW];

  // stage 1, read issued
  reg valid_reg;
  reg [10:0] source_base_reg;
  reg [3:0] source_lane_reg;
  reg [3:0] target_lane_reg;
  reg [CH_AW-1:0] target_beat_reg;
  reg write_reg;
  reg [4:0] piece_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      source_base_reg <= 11'd0;
      source_lane_reg <= 4'd0;
      target_lane_reg <= 4'd0;
      target_beat_reg <= {CH_AW{1'b0}};
      write_reg <= 1'b0;
      piece_reg <= 5'd0;
    end else begin
      valid_reg <= active;
      source_base_reg <= {{(11 - POS_W) {1'b0}}, source_pos[POS_W-1:4], 4'd0};
      source_lane_reg <= source_pos[3:0];
      target_lane_reg <= target_pos[3:0];
      target_beat_reg <= target_pos[4+:CH_AW];
      write_reg <= ({1'b0, target_pos[3:0]} + piece) == 5'd16;
      piece_reg <= piece;
    end
  end

  // stage 2, fill rules, rotate into place, assemble
  reg [BEAT_W-1:0] filled;
  reg [BEAT_W-1:0] rotated;
  reg [BEAT_W-1:0] assembled;
  reg [BEAT_W-1:0] assembly_reg;
  wire [3:0] rotation;
  wire [10:0] lane_pos[0:15];
  integer i;

  assign rotation = target_lane_reg - source_lane_reg;

  wire [ENGINES-1:0] engine_select;
  wire [3:0] lane_source[0:15];
  wire [15:0] lane_taken;

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_engine
      localparam [ENGINE_W-1:0] UNIT_INDEX = unit;
      assign engine_select[unit] = (engine == UNIT_INDEX);
    end
    for (unit = 0; unit < 16; unit = unit + 1) begin : g_lane
      localparam [4:0] LANE_INDEX = unit;
      assign lane_source[unit] = LANE_INDEX[3:0] - rotation;
      assign lane_taken[unit]  = (LANE_INDEX - {1'b0, target_lane_reg}) < piece_reg;
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_pos
      localparam [10:0] LANE_OFFSET = lane;
      assign lane_pos[lane] = source_base_reg + LANE_OFFSET;
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      if (lane_pos[i] < punctured_to) begin
        filled[W*i+:W] = {W{1'b0}};
      end else if (lane_pos[i] >= shortened_from) begin
        filled[W*i+:W] = `FSL_LLR_MAX;
      end else begin
        filled[W*i+:W] = y_rdata[W*i+:W];
      end
    end
    for (i = 0; i < 16; i = i + 1) begin
      rotated[W*i+:W] = filled[W*lane_source[i]+:W];
    end
    for (i = 0; i < 16; i = i + 1) begin
      if (lane_taken[i]) begin
        assembled[W*i+:W] = rotated[W*i+:W];
      end else begin
        assembled[W*i+:W] = (target_lane_reg == 4'd0) ? {W{1'b0}} : assembly_reg[W*i+:W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      assembly_reg <= {BEAT_W{1'b0}};
      ch_wr_en <= {ENGINES{1'b0}};
      ch_wr_addr <= {CH_AW{1'b0}};
      ch_wr_data <= {BEAT_W{1'b0}};
    end else begin
      ch_wr_en <= (valid_reg && write_reg) ? engine_select : {ENGINES{1'b0}};
      if (valid_reg) begin
        assembly_reg <= assembled;
        if (write_reg) begin
          ch_wr_addr <= target_beat_reg;
          ch_wr_data <= assembled;
        end
      end
    end
  end

endmodule
