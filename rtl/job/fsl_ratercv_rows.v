`include "fsl_defs.vh"

module fsl_ratercv_rows (
    input [`FSL_E_W-1:0] e,
    output reg [7:0] rows,
    output reg [`FSL_E_W-1:0] size,
    output reg [9:0] walk
);

  localparam ROWS_MAX = 128;

  // triangle size, count(count + 1)/2
  function integer triangle;
    input integer count;
    begin
      triangle = count * (count + 1) / 2;
    end
  endfunction

  // beats of one walk, the sum of ceil(j/16) for j = 1 to count
  function integer beats;
    input integer count;
    begin
      beats = (count / 16 + 1) * (8 * (count / 16) + count % 16);
    end
  endfunction

  // e against every triangle size, a thermometer code
  wire [ROWS_MAX:0] below;
  wire [8*ROWS_MAX-1:0] rows_terms;
  wire [`FSL_E_W*ROWS_MAX-1:0] size_terms;
  wire [10*ROWS_MAX-1:0] walk_terms;

  assign below[ROWS_MAX] = 1'b0;

  // rows is one past the last size below e
  genvar t;
  generate
    for (t = 0; t < ROWS_MAX; t = t + 1) begin : g_size
      localparam integer BELOW = triangle(t);
      localparam integer SIZE = triangle(t + 1);
      localparam integer WALK = beats(t + 1);
      localparam [`FSL_E_W-1:0] SIZE_BELOW = BELOW[`FSL_E_W-1:0];
      localparam [7:0] ROWS_VALUE = t + 1;
      localparam [`FSL_E_W-1:0] SIZE_VALUE = SIZE[`FSL_E_W-1:0];
      localparam [9:0] WALK_VALUE = WALK[9:0];
      wire last = below[t] && !below[t+1];

      assign below[t] = SIZE_BELOW < e;
      assign rows_terms[8*t+:8] = last ? ROWS_VALUE : 8'd0;
      assign size_terms[`FSL_E_W*t+:`FSL_E_W] = last ? SIZE_VALUE : {`FSL_E_W{1'b0}};
      assign walk_terms[10*t+:10] = last ? WALK_VALUE : 10'd0;
    end
  endgenerate

  integer i;

  always @(*) begin
    rows = 8'd0;
    size = {`FSL_E_W{1'b0}};
    walk = 10'd0;
    for (i = 0; i < ROWS_MAX; i = i + 1) begin
      rows = rows | rows_terms[8*i+:8];
      size = size | size_terms[`FSL_E_W*i+:`FSL_E_W];
      walk = walk | walk_terms[10*i+:10];
    end
  end

endmodule
