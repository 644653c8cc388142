`include "fsl_defs.vh"

module fsl_enc_back_select (
    input wire clk,

    input wire transfer,
    input wire [`FSL_N_LOG_W-1:0] job_n_log,
    input wire [1:0] job_kind,
    input wire [`FSL_E_W-1:0] job_e,
    input wire [1023:0] permuted,

    output wire [1023:0] y,
    output wire [`FSL_E_W-1:0] e,
    output wire [9:0] offset,
    output wire [9:0] index_mask,

    input wire word_beat,
    input wire beat_last,
    output wire [63:0] word_data
);

  localparam N_MAX = 1024;
  localparam IDX_W = 10;
  localparam [1:0] KIND_PUNCTURE = 2'd1;

  // bit selection: e_k = y_((k + offset) mod N), offset N - E when puncturing
  wire [IDX_W-1:0] length = {{(IDX_W - 1) {1'b0}}, 1'b1} << job_n_log;
  wire [IDX_W-1:0] job_offset = (job_kind == KIND_PUNCTURE) ? length - job_e[IDX_W-1:0]
      : {IDX_W{1'b0}};
  wire [IDX_W-1:0] job_index_mask = length - 1'b1;
  wire [3:0] word_mask = job_index_mask[IDX_W-1:6];

  reg [N_MAX-1:0] y_reg;
  reg [`FSL_E_W-1:0] e_reg;
  reg [IDX_W-1:0] offset_reg;
  reg [IDX_W-1:0] index_mask_reg;
  reg [3:0] word_mask_reg;
  reg [5:0] rotate_reg;
  reg [3:0] word_reg;
  reg [3:0] word_next_reg;

  always @(posedge clk) begin
    if (transfer) begin
      y_reg <= permuted;
      e_reg <= job_e;
      offset_reg <= job_offset;
      index_mask_reg <= job_index_mask;
      word_mask_reg <= word_mask;
      rotate_reg <= job_offset[5:0];
    end
  end

  assign y = y_reg;
  assign e = e_reg;
  assign offset = offset_reg;
  assign index_mask = index_mask_reg;

  // word-aligned beats of the other modes
  wire [127:0] word_pair = {y_reg[64*word_next_reg+:64], y_reg[64*word_reg+:64]};
  wire [ 63:0] word_window = word_pair[{1'b0, rotate_reg}+:64];
  wire [ 63:0] tail_mask = (e_reg[5:0] == 6'd0) ? {64{1'b1}} : ~({64{1'b1}} << e_reg[5:0]);

  assign word_data = word_window & (beat_last ? tail_mask : {64{1'b1}});

  always @(posedge clk) begin
    if (transfer) begin
      word_reg <= job_offset[9:6] & word_mask;
      word_next_reg <= (job_offset[9:6] + 4'd1) & word_mask;
    end else if (word_beat) begin
      word_reg <= word_next_reg;
      word_next_reg <= (word_next_reg + 4'd1) & word_mask_reg;
    end
  end

endmodule
