module fsl_sched_later #(
    parameter CYCLE_W = 32
) (
    input [CYCLE_W-1:0] first,
    input [CYCLE_W-1:0] second,
    output later
);

  // serial order: first is later when first - second is positive and below half the range
  wire [CYCLE_W-1:0] difference = first - second;

  assign later = (difference != {CYCLE_W{1'b0}}) && !difference[CYCLE_W-1];

endmodule
