// The flow maps flops to DFFHQx4, which the platform's UDP-free flop models leave out. It
// is modelled here by its function for the two-state simulator, which has no UDP tables.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
