module fsl_sched_stamp #(
    parameter CYCLE_W = 32
) (
    input clk,
    input rst,
    input [CYCLE_W-1:0] cycle,
    input set,
    input [CYCLE_W-1:0] set_value,
    input set_busy,
    input set_held,
    output reg busy,
    output reg held,
    output reg [CYCLE_W-1:0] stamp
);

  // each flag drops at the end of the cycle on which the counter reaches its own limit
  wire [CYCLE_W-1:0] held_limit = {stamp[CYCLE_W-1:CYCLE_W-2] + 2'd1, stamp[CYCLE_W-3:0]};

  always @(posedge clk) begin
    if (rst) begin
      busy  <= 1'b0;
      held  <= 1'b0;
      stamp <= {CYCLE_W{1'b0}};
    end else if (set) begin
      busy  <= set_busy;
      held  <= set_held;
      stamp <= set_value;
    end else begin
      if (busy && (cycle == stamp)) begin
        busy <= 1'b0;
      end
      if (held && (cycle == held_limit)) begin
        held <= 1'b0;
      end
    end
  end

endmodule
