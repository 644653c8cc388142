module fsl_sched_stamp #(
    parameter CYCLE_W = 32
) (
    input clk,
    input rst,
    input [CYCLE_W-1:0] cycle,
    input set,
    input [CYCLE_W-1:0] set_value,
    output reg busy,
    output reg [CYCLE_W-1:0] stamp
);

  // the flag drops at the end of the cycle on which the counter reaches the stamp
  always @(posedge clk) begin
    if (rst) begin
      busy  <= 1'b0;
      stamp <= {CYCLE_W{1'b0}};
    end else if (set) begin
      busy  <= 1'b1;
      stamp <= set_value;
    end else if (busy && (cycle == stamp)) begin
      busy <= 1'b0;
    end
  end

endmodule
