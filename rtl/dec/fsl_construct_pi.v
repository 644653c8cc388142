`include "fsl_defs.vh"

module fsl_construct_pi (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     go,
    output wire [              4:0] rom_addr,
    input  wire [          8*8-1:0] rom_data,
    input  wire [     `FSL_K_W-1:0] k_value,
    input  wire [  `FSL_CIDX_W-1:0] read_base,
    output reg  [8*`FSL_CIDX_W-1:0] read_window
);

  localparam LANES = 8;
  localparam IL_MAX = 164;
  localparam WORDS = (IL_MAX + LANES - 1) / LANES;
  localparam ROWS = WORDS;
  localparam ROW_W = 5;
  localparam VALUE_W = `FSL_CIDX_W;
  localparam [4:0] LAST_WORD = 5'd20;
  localparam [2:0] TAIL_LANES = 3'd4;

  integer       i;
  integer       t;

  // word issue
  reg           issue_active;
  reg     [4:0] issue_word;

  always @(posedge clk) begin
    if (rst) begin
      issue_active <= 1'b0;
      issue_word   <= 5'd0;
    end else if (go) begin
      issue_active <= 1'b1;
      issue_word   <= 5'd0;
    end else if (issue_active) begin
      issue_word <= issue_word + 5'd1;
      if (issue_word == LAST_WORD) issue_active <= 1'b0;
    end
  end

  assign rom_addr = issue_word;

  // stage 1: rom word
  reg           valid1;
  reg [    4:0] word1;
  reg [8*8-1:0] data1;

  always @(posedge clk) begin
    if (rst) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= issue_active;
    end
    word1 <= issue_word;
    data1 <= rom_data;
  end

  // stage 2: keep entries at or above 164 - K and rebase them
  wire [VALUE_W-1:0] cut = IL_MAX[VALUE_W-1:0] - k_value;
  reg                valid2;
  reg  [  LANES-1:0] pass2;
  reg  [VALUE_W-1:0] value2                              [0:LANES-1];

  always @(posedge clk) begin
    if (rst) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      pass2[i]  <= valid1 & ((word1 != LAST_WORD) | (i[2:0] < TAIL_LANES)) & (data1[8*i+:8] >= cut);
      value2[i] <= data1[8*i+:8] - cut;
    end
  end

  // stage 3: compact the kept entries
  reg [        3:0] prefix [0:LANES-1];
  reg [        3:0] kept;
  reg [VALUE_W-1:0] compact[0:LANES-1];

  always @(*) begin
    kept = 4'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      prefix[i] = kept;
      kept = kept + {3'd0, pass2[i]};
    end
    for (t = 0; t < LANES; t = t + 1) begin
      compact[t] = {VALUE_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        if (pass2[i] & (prefix[i] == t[3:0])) compact[t] = value2[i];
      end
    end
  end

  reg               valid3;
  reg [        3:0] kept3;
  reg [VALUE_W-1:0] compact3[0:LANES-1];
  reg [VALUE_W-1:0] fill;
  reg [VALUE_W-1:0] base3;

  always @(posedge clk) begin
    if (rst) begin
      valid3 <= 1'b0;
      fill   <= {VALUE_W{1'b0}};
    end else begin
      valid3 <= valid2;
      if (go) fill <= {VALUE_W{1'b0}};
      else if (valid2) fill <= fill + {{(VALUE_W - 4) {1'b0}}, kept};
    end
    kept3 <= kept;
    base3 <= fill;
    for (t = 0; t < LANES; t = t + 1) compact3[t] <= compact[t];
  end

  // stage 4: eight banks by k mod 8, one write each
  wire [VALUE_W-1:0] bank_read[0:LANES-1];

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      reg  [VALUE_W-1:0] rows        [0:ROWS-1];
      wire [        2:0] write_slot;
      wire [        2:0] read_slot;
      wire [  ROW_W-1:0] write_row;
      wire [  ROW_W-1:0] read_row;

      // the low index bits equal the bank number
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VALUE_W-1:0] write_index;
      wire [VALUE_W-1:0] read_index;
      /* verilator lint_on UNUSEDSIGNAL */

      assign write_slot  = bank[2:0] - base3[2:0];
      assign write_row   = write_index[VALUE_W-1:3];
      assign write_index = base3 + {{(VALUE_W - 3) {1'b0}}, write_slot};

      always @(posedge clk) begin
        if (valid3 & ({1'b0, write_slot} < kept3) & (write_row <= LAST_WORD))
          rows[write_row] <= compact3[write_slot];
      end

      assign read_slot = bank[2:0] - read_base[2:0];
      assign read_index = read_base + {{(VALUE_W - 3) {1'b0}}, read_slot};
      assign read_row = read_index[VALUE_W-1:3];
      assign bank_read[bank] = (read_row <= LAST_WORD) ? rows[read_row] : {VALUE_W{1'b0}};
    end
  endgenerate

  // window read, entry t is pi(read_base + t)
  always @(posedge clk) begin
    for (t = 0; t < LANES; t = t + 1) begin
      read_window[VALUE_W*t+:VALUE_W] <= bank_read[(read_base[2:0]+t[2:0])];
    end
  end

endmodule
