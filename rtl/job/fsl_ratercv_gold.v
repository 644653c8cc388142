module fsl_ratercv_gold (
    input clk,
    input rst,
    input load,
    input [30:0] c_init,
    input advance,
    output [15:0] bits
);

  localparam STATE_W = 31;
  localparam LANES = 16;

  wire [STATE_W-1:0] x1_start;
  wire [STATE_W*STATE_W-1:0] x2_columns;
  reg [STATE_W-1:0] x1_reg;
  reg [STATE_W-1:0] x2_reg;
  reg [STATE_W-1:0] x2_start;
  reg [STATE_W-1:0] x1_next;
  reg [STATE_W-1:0] x2_next;
  integer i;

  fsl_ratercv_gold_table u_table (
      .x1_start  (x1_start),
      .x2_columns(x2_columns)
  );

  // x2 advanced past nc
  always @(*) begin
    x2_start = {STATE_W{1'b0}};
    for (i = 0; i < STATE_W; i = i + 1) begin
      if (c_init[i]) begin
        x2_start = x2_start ^ x2_columns[STATE_W*i+:STATE_W];
      end
    end
  end

  // sixteen steps at once
  always @(*) begin
    x1_next = {STATE_W{1'b0}};
    x2_next = {STATE_W{1'b0}};
    for (i = 0; i < STATE_W - LANES; i = i + 1) begin
      x1_next[i] = x1_reg[i+LANES];
      x2_next[i] = x2_reg[i+LANES];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      x1_next[STATE_W-LANES+i] = x1_reg[i+3] ^ x1_reg[i];
      x2_next[STATE_W-LANES+i] = x2_reg[i+3] ^ x2_reg[i+2] ^ x2_reg[i+1] ^ x2_reg[i];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      x1_reg <= {STATE_W{1'b0}};
      x2_reg <= {STATE_W{1'b0}};
    end else if (load) begin
      x1_reg <= x1_start;
      x2_reg <= x2_start;
    end else if (advance) begin
      x1_reg <= x1_next;
      x2_reg <= x2_next;
    end
  end

  assign bits = x1_reg[LANES-1:0] ^ x2_reg[LANES-1:0];

endmodule
