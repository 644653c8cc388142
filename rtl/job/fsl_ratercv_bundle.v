module fsl_ratercv_bundle (
    input clk,
    input rst,
    input start,
    input [7:0] first_cce,
    input [2:0] al_log2,
    input [7:0] coreset_cces,
    input [1:0] bundle,
    input [1:0] il_size,
    input [8:0] shift,
    output reg ready,
    output [5:0] count,
    input [5:0] index,
    output [9:0] entry,
    output [9:0] last
);

  localparam SLOTS = 48;
  localparam [3:0] DIVIDE_STEPS = 4'd10;

  // bundle size L, interleaver size R
  wire [2:0] size = (bundle == 2'd0) ? 3'd2 : ((bundle == 2'd1) ? 3'd3 : 3'd6);
  wire [2:0] rows = (il_size == 2'd0) ? 3'd2 : ((il_size == 2'd1) ? 3'd3 : 3'd6);
  wire [4:0] level = 5'd1 << al_log2;

  // bundles in the coreset, columns of the interleaver and the candidate's first bundle
  wire [9:0] bundles_next = (size == 3'd2) ? {2'd0, coreset_cces} * 10'd3
                          : ((size == 3'd3) ? {1'b0, coreset_cces, 1'b0} : {2'd0, coreset_cces});
  wire [9:0] first_next = (size == 3'd2) ? {2'd0, first_cce} * 10'd3
                        : ((size == 3'd3) ? {1'b0, first_cce, 1'b0} : {2'd0, first_cce});
  wire [5:0] count_next = (size == 3'd2) ? {1'b0, level} * 6'd3
                        : ((size == 3'd3) ? {level, 1'b0} : {1'b0, level});

  // exact division by 3 as a product with the inverse of 3 modulo 1024
  wire [9:0] half_bundles = {1'b0, bundles_next[9:1]};
  wire [9:0] third = ((rows == 3'd3) ? bundles_next : half_bundles) * 10'd683;
  wire [9:0] columns_next = (rows == 3'd2) ? half_bundles : third;

  reg [9:0] bundles_reg;
  reg [9:0] columns_reg;
  reg [2:0] rows_reg;
  reg [5:0] count_reg;
  reg [9:0] first_reg;
  reg [8:0] shift_reg;

  // restoring division: first bundle into column and row, shift modulo the bundle count
  reg [3:0] step_reg;
  reg dividing_reg;
  reg [8:0] quotient_reg;
  reg [9:0] row_rem_reg;
  reg [9:0] shift_rem_reg;
  wire [3:0] bit_index = DIVIDE_STEPS - 4'd1 - step_reg;
  wire [10:0] row_trial = {row_rem_reg, first_reg[bit_index]};
  wire [10:0] shift_trial = {shift_rem_reg, (bit_index < 4'd9) ? shift_reg[bit_index] : 1'b0};
  wire row_fits = row_trial >= {8'd0, rows_reg};
  wire shift_fits = shift_trial >= {1'b0, bundles_reg};

  // walk of the candidate's bundles, one a cycle, inserted in increasing order
  reg walking_reg;
  reg [5:0] walked_reg;
  reg [9:0] column_reg;
  reg [2:0] row_reg;
  reg [9:0] list_reg[0:SLOTS-1];
  wire [12:0] row_offset = {10'd0, row_reg} * {3'd0, columns_reg};
  wire [12:0] plain = row_offset + {3'd0, column_reg};
  wire [12:0] shifted = plain + {3'd0, shift_rem_reg};
  wire [9:0] wrapped = shifted[9:0] - bundles_reg;
  wire [9:0] value = (shifted >= {3'd0, bundles_reg}) ? wrapped : shifted[9:0];
  reg [SLOTS-1:0] greater;
  reg [9:0] list_next[0:SLOTS-1];
  integer i;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      greater[i] = (i[5:0] < walked_reg) && (list_reg[i] > value);
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i == 0) begin
        list_next[i] = (greater[0] || (walked_reg == 6'd0)) ? value : list_reg[0];
      end else if (greater[i-1]) begin
        list_next[i] = list_reg[i-1];
      end else if (greater[i] || (i[5:0] == walked_reg)) begin
        list_next[i] = value;
      end else begin
        list_next[i] = list_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bundles_reg <= bundles_next;
      columns_reg <= columns_next;
      rows_reg <= rows;
      count_reg <= count_next;
      first_reg <= first_next;
      shift_reg <= shift;
    end
    if (walking_reg) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        list_reg[i] <= list_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ready <= 1'b0;
      dividing_reg <= 1'b0;
      walking_reg <= 1'b0;
      step_reg <= 4'd0;
      quotient_reg <= 9'd0;
      row_rem_reg <= 10'd0;
      shift_rem_reg <= 10'd0;
      walked_reg <= 6'd0;
      column_reg <= 10'd0;
      row_reg <= 3'd0;
    end else if (start) begin
      ready <= 1'b0;
      dividing_reg <= 1'b1;
      walking_reg <= 1'b0;
      step_reg <= 4'd0;
      quotient_reg <= 9'd0;
      row_rem_reg <= 10'd0;
      shift_rem_reg <= 10'd0;
      walked_reg <= 6'd0;
    end else if (dividing_reg) begin
      step_reg <= step_reg + 4'd1;
      quotient_reg <= {quotient_reg[7:0], row_fits};
      row_rem_reg <= row_fits ? row_trial[9:0] - {7'd0, rows_reg} : row_trial[9:0];
      shift_rem_reg <= shift_fits ? shift_trial[9:0] - bundles_reg : shift_trial[9:0];
      if (step_reg == DIVIDE_STEPS - 4'd1) begin
        dividing_reg <= 1'b0;
        walking_reg <= 1'b1;
        column_reg <= {quotient_reg[8:0], row_fits};
        row_reg <= row_fits ? row_trial[2:0] - rows_reg : row_trial[2:0];
      end
    end else if (walking_reg) begin
      walked_reg <= walked_reg + 6'd1;
      if (row_reg == rows_reg - 3'd1) begin
        row_reg <= 3'd0;
        column_reg <= column_reg + 10'd1;
      end else begin
        row_reg <= row_reg + 3'd1;
      end
      if (walked_reg == count_reg - 6'd1) begin
        walking_reg <= 1'b0;
        ready <= 1'b1;
      end
    end
  end

  assign count = count_reg;
  assign entry = list_reg[index];
  assign last  = list_reg[count_reg-6'd1];

endmodule
