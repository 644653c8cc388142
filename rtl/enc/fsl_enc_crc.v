`include "fsl_defs.vh"

module fsl_enc_crc (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [`FSL_MODE_W-1:0] s_mode,
    input  wire [   `FSL_A_W-1:0] s_a,
    input  wire [   `FSL_E_W-1:0] s_e,
    input  wire [`FSL_RNTI_W-1:0] s_rnti,
    input  wire [ `FSL_A_MAX-1:0] s_payload,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [`FSL_MODE_W-1:0] m_mode,
    output wire [   `FSL_A_W-1:0] m_a,
    output wire [   `FSL_E_W-1:0] m_e,
    output wire [ `FSL_K_MAX-1:0] m_c
);

  localparam A_MAX = `FSL_A_MAX;
  localparam CRC_W = `FSL_CRC_MAX;
  localparam K_MAX = `FSL_K_MAX;
  localparam RNTI_W = `FSL_RNTI_W;
  localparam MSG_W = A_MAX + CRC_W;
  localparam RNTI_FIRST = 8;
  localparam [7:0] ALIGN_TOP = A_MAX;

  // generator polynomials, bit i holds the coefficient of D^i
  localparam [CRC_W:0] POLY_CRC6 = 25'h0000061;
  localparam [CRC_W:0] POLY_CRC11 = 25'h0000e21;
  localparam [CRC_W:0] POLY_CRC24C = 25'h1b2b117;

  // message positions a legal code can reach: A + leading ones
  localparam SPAN_CRC6 = 19;
  localparam SPAN_CRC11 = 189;
  localparam SPAN_CRC24C = 164;

  integer i;

  // parity bit k over message position i, where position i stands for D^(i + length)
  function [MSG_W-1:0] crc_column;
    input integer length;
    input [CRC_W:0] poly;
    input integer parity;
    input integer span;
    integer position;
    reg [CRC_W:0] power;
    begin
      crc_column = {MSG_W{1'b0}};
      power = {{CRC_W{1'b0}}, 1'b1};
      for (position = 0; position < length; position = position + 1) begin
        power = power << 1;
        if (power[length]) power = power ^ poly;
      end
      for (position = 0; position < span; position = position + 1) begin
        crc_column[position] = power[length-1-parity];
        power = power << 1;
        if (power[length]) power = power ^ poly;
      end
    end
  endfunction

  // job register
  reg                    job_valid_reg;
  reg  [`FSL_MODE_W-1:0] job_mode_reg;
  reg  [   `FSL_A_W-1:0] job_a_reg;
  reg  [   `FSL_E_W-1:0] job_e_reg;
  reg  [     RNTI_W-1:0] job_rnti_reg;
  reg  [      A_MAX-1:0] job_payload_reg;

  // parity register
  reg                    parity_valid_reg;
  reg  [`FSL_MODE_W-1:0] parity_mode_reg;
  reg  [   `FSL_A_W-1:0] parity_a_reg;
  reg  [   `FSL_E_W-1:0] parity_e_reg;
  reg  [      A_MAX-1:0] parity_payload_reg;
  reg  [      CRC_W-1:0] parity_reg;

  // admit register
  reg                    admit_valid_reg;
  reg  [`FSL_MODE_W-1:0] admit_mode_reg;
  reg  [   `FSL_A_W-1:0] admit_a_reg;
  reg  [   `FSL_E_W-1:0] admit_e_reg;
  reg  [      K_MAX-1:0] admit_c_reg;

  wire                   admit_ready = !admit_valid_reg || m_ready;
  wire                   parity_ready = !parity_valid_reg || admit_ready;
  wire                   job_ready = !job_valid_reg || parity_ready;

  assign s_ready = !rst && job_ready;

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg    <= 1'b0;
      parity_valid_reg <= 1'b0;
      admit_valid_reg  <= 1'b0;
    end else begin
      if (job_ready) job_valid_reg <= s_valid;
      if (parity_ready) parity_valid_reg <= job_valid_reg;
      if (admit_ready) admit_valid_reg <= parity_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (job_ready && s_valid) begin
      job_mode_reg    <= s_mode;
      job_a_reg       <= s_a;
      job_e_reg       <= s_e;
      job_rnti_reg    <= s_rnti;
      job_payload_reg <= s_payload;
    end
  end

  // message alignment: a_(A-1-i) at position i, the dci leading ones above it
  wire             is_dci = job_mode_reg == `FSL_MODE_DCI;
  wire             is_crc6 = (job_mode_reg == `FSL_MODE_UCI) && (job_a_reg <= 8'd19);
  wire             is_crc11 = (job_mode_reg == `FSL_MODE_UCI) && !is_crc6;
  wire [      7:0] align_shift = ALIGN_TOP - job_a_reg;
  reg  [A_MAX-1:0] reversed;
  wire [MSG_W-1:0] extended = {{CRC_W{is_dci}}, reversed};
  wire [MSG_W-1:0] message = extended >> align_shift;

  always @(*) begin
    for (i = 0; i < A_MAX; i = i + 1) reversed[i] = job_payload_reg[A_MAX-1-i];
  end

  // parity trees
  wire [      5:0] parity6;
  wire [     10:0] parity11;
  wire [CRC_W-1:0] parity24;

  genvar k;
  generate
    for (k = 0; k < 6; k = k + 1) begin : g_crc6
      localparam [MSG_W-1:0] COLUMN = crc_column(6, POLY_CRC6, k, SPAN_CRC6);
      assign parity6[k] = ^(message & COLUMN);
    end
    for (k = 0; k < 11; k = k + 1) begin : g_crc11
      localparam [MSG_W-1:0] COLUMN = crc_column(11, POLY_CRC11, k, SPAN_CRC11);
      assign parity11[k] = ^(message & COLUMN);
    end
    for (k = 0; k < CRC_W; k = k + 1) begin : g_crc24
      localparam [MSG_W-1:0] COLUMN = crc_column(CRC_W, POLY_CRC24C, k, SPAN_CRC24C);
      assign parity24[k] = ^(message & COLUMN);
    end
  endgenerate

  // rnti mask, most significant bit on p_8
  reg [CRC_W-1:0] mask;
  reg [CRC_W-1:0] parity_next;

  always @(*) begin
    mask = {CRC_W{1'b0}};
    for (i = 0; i < RNTI_W; i = i + 1) mask[RNTI_FIRST+i] = job_rnti_reg[RNTI_W-1-i];
    if (is_crc6) parity_next = {{(CRC_W - 6) {1'b0}}, parity6};
    else if (is_crc11) parity_next = {{(CRC_W - 11) {1'b0}}, parity11};
    else if (is_dci) parity_next = parity24 ^ mask;
    else parity_next = parity24;
  end

  always @(posedge clk) begin
    if (parity_ready && job_valid_reg) begin
      parity_mode_reg    <= job_mode_reg;
      parity_a_reg       <= job_a_reg;
      parity_e_reg       <= job_e_reg;
      parity_payload_reg <= job_payload_reg;
      parity_reg         <= parity_next;
    end
  end

  // c vector: the parity bits follow the payload from bit A on
  wire [K_MAX-1:0] parity_placed = {{(K_MAX - CRC_W) {1'b0}}, parity_reg} << parity_a_reg;

  always @(posedge clk) begin
    if (admit_ready && parity_valid_reg) begin
      admit_mode_reg <= parity_mode_reg;
      admit_a_reg    <= parity_a_reg;
      admit_e_reg    <= parity_e_reg;
      admit_c_reg    <= {{(K_MAX - A_MAX) {1'b0}}, parity_payload_reg} | parity_placed;
    end
  end

  assign m_valid = admit_valid_reg;
  assign m_mode  = admit_mode_reg;
  assign m_a     = admit_a_reg;
  assign m_e     = admit_e_reg;
  assign m_c     = admit_c_reg;

endmodule
