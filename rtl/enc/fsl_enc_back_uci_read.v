module fsl_enc_back_uci_read (
    input wire clk,

    input wire [1023:0] y,
    input wire [9:0] index_mask,

    input wire segment_step,
    input wire [16*10-1:0] lane_base,
    input wire [6:0] column,
    input wire [15:0] lane_valid,
    output wire [15:0] segment_bits
);

  localparam IDX_W = 10;
  localparam LANES = 16;

  integer i;

  // cell of each lane's row in the current column, modulo N
  reg [IDX_W-1:0] lane_index;
  reg [LANES-1:0] lane_bits;
  reg [LANES-1:0] segment_bits_reg;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_index   = (lane_base[i*IDX_W+:IDX_W] + {3'd0, column}) & index_mask;
      lane_bits[i] = lane_valid[i] && y[lane_index];
    end
  end

  always @(posedge clk) begin
    if (segment_step) begin
      segment_bits_reg <= lane_bits;
    end
  end

  assign segment_bits = segment_bits_reg;

endmodule
