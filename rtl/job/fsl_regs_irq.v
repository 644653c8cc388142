module fsl_regs_irq (
    input wire clk,
    input wire rst,

    input wire symbol_strobe,
    input wire [15:0] cpl_prod,
    input wire [15:0] cpl_cons,
    input wire cpl_cons_write,
    input wire [15:0] count_threshold,
    input wire [15:0] timeout,
    input wire error_any,
    input wire [1:0] enable,

    output wire [1:0] status,
    output reg irq
);

  localparam [15:0] TIMER_MAX = 16'hffff;

  reg [15:0] timer_reg;

  wire [15:0] pending = cpl_prod - cpl_cons;
  wire idle = (pending == 16'd0);

  // coalescing causes
  wire count_hit = (count_threshold != 16'd0) && (pending >= count_threshold);
  wire timeout_hit = (timeout != 16'd0) && (timer_reg >= timeout);

  assign status = {error_any, count_hit || timeout_hit};

  // a consumer write clears the timer and hides a strobe on the same cycle
  always @(posedge clk) begin
    if (rst) begin
      timer_reg <= 16'd0;
    end else if (idle || cpl_cons_write) begin
      timer_reg <= 16'd0;
    end else if (symbol_strobe && (timer_reg != TIMER_MAX)) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      irq <= 1'b0;
    end else begin
      irq <= |(status & enable);
    end
  end

endmodule
