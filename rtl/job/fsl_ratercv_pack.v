`include "fsl_defs.vh"

module fsl_ratercv_pack #(
    parameter LANE_W = `FSL_LLR_IN_W
) (
    input clk,
    input rst,
    input clear,
    input in_valid,
    input [16*LANE_W-1:0] in_data,
    input [4:0] in_count,
    input in_last,
    output reg out_valid,
    output reg [16*LANE_W-1:0] out_data
);

  localparam W = LANE_W;
  localparam BEAT_W = 16 * W;

  reg [2*BEAT_W-1:0] acc_reg;
  reg [3:0] fill_reg;
  reg flush_reg;
  reg [BEAT_W-1:0] in_masked;
  wire [2*BEAT_W-1:0] placed;
  wire [2*BEAT_W-1:0] merged;
  wire [5:0] total;
  integer i;

  // lanes past the count are zero, so a short last beat adds nothing when combined
  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      in_masked[W*i+:W] = (i < in_count) ? in_data[W*i+:W] : {W{1'b0}};
    end
  end

  assign placed = {{BEAT_W{1'b0}}, in_masked} << (W * fill_reg);
  assign merged = acc_reg | placed;
  assign total  = {2'b00, fill_reg} + {1'b0, in_count};

  always @(posedge clk) begin
    if (rst || clear) begin
      acc_reg   <= {2 * BEAT_W{1'b0}};
      fill_reg  <= 4'd0;
      flush_reg <= 1'b0;
      out_valid <= 1'b0;
      out_data  <= {BEAT_W{1'b0}};
    end else begin
      flush_reg <= in_valid && in_last;
      out_valid <= 1'b0;
      if (in_valid) begin
        if (total >= 6'd16) begin
          out_valid <= 1'b1;
          out_data  <= merged[BEAT_W-1:0];
          acc_reg   <= {{BEAT_W{1'b0}}, merged[2*BEAT_W-1:BEAT_W]};
          fill_reg  <= total[3:0];
        end else begin
          acc_reg  <= merged;
          fill_reg <= total[3:0];
        end
      end else if (flush_reg && (fill_reg != 4'd0)) begin
        out_valid <= 1'b1;
        out_data  <= acc_reg[BEAT_W-1:0];
        acc_reg   <= {2 * BEAT_W{1'b0}};
        fill_reg  <= 4'd0;
      end
    end
  end

endmodule
