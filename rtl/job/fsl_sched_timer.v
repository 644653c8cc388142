module fsl_sched_timer #(
    parameter CYCLE_W = 32
) (
    input clk,
    input rst,
    input [31:0] slot_time,
    input symbol_strobe,
    output reg [CYCLE_W-1:0] cycle,
    output reg [CYCLE_W-1:0] cycle_plus_adm,
    output reg strobe_seen,
    output reg [CYCLE_W-1:0] strobe_cycle,
    output reg [31:0] strobe_slot,
    output latest_seen,
    output [CYCLE_W-1:0] latest_cycle,
    output [31:0] latest_slot
);

  localparam [CYCLE_W-1:0] D_ADM = 4;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= {CYCLE_W{1'b0}};
      cycle_plus_adm <= D_ADM;
      strobe_seen <= 1'b0;
      strobe_cycle <= {CYCLE_W{1'b0}};
      strobe_slot <= 32'd0;
    end else begin
      cycle <= cycle + 1'b1;
      cycle_plus_adm <= cycle_plus_adm + 1'b1;
      if (symbol_strobe) begin
        strobe_seen  <= 1'b1;
        strobe_cycle <= cycle;
        strobe_slot  <= slot_time;
      end
    end
  end

  // a strobe counts from its own cycle
  assign latest_seen  = strobe_seen || symbol_strobe;
  assign latest_cycle = symbol_strobe ? cycle : strobe_cycle;
  assign latest_slot  = symbol_strobe ? slot_time : strobe_slot;

endmodule
