`include "fsl_defs.vh"

module fsl_dec_chbuf #(
    parameter DEC_N_MAX = 512,
    parameter CH_AW = 5,
    parameter WORD_AW = 2
) (
    input clk,

    input wr_en,
    input wr_buffer,
    input [`FSL_N_LOG_W-1:0] wr_n_log,
    input [CH_AW-1:0] wr_addr,
    input [`FSL_CH_BEAT_LLRS*`FSL_LLR_W-1:0] wr_data,

    input rd_en,
    input rd_buffer,
    input [WORD_AW-1:0] rd_word,
    output [`FSL_PE_COUNT*`FSL_LLR_W-1:0] rd_upper,
    output [`FSL_PE_COUNT*`FSL_LLR_W-1:0] rd_lower
);

  localparam BEAT_W = `FSL_CH_BEAT_LLRS * `FSL_LLR_W;
  localparam LANES = `FSL_PE_COUNT / `FSL_CH_BEAT_LLRS;
  localparam HALF_WORDS = (DEC_N_MAX / 128 < 2) ? 2 : DEC_N_MAX / 128;

  // beat placement: half, word and lane of the write
  reg wr_half;
  reg [WORD_AW-1:0] wr_word;
  reg [1:0] wr_lane;
  reg wr_both;
  reg [BEAT_W-1:0] wr_lower_data;
  reg [15:0] beat_index;

  always @* begin
    beat_index = {{(16 - CH_AW) {1'b0}}, wr_addr};
    wr_both = 1'b0;
    wr_half = 1'b0;
    wr_word = {WORD_AW{1'b0}};
    wr_lane = 2'd0;
    wr_lower_data = wr_data;
    if (wr_n_log >= 4'd5) begin
      wr_half = beat_index[wr_n_log-4'd5];
      beat_index = beat_index & ((16'd1 << (wr_n_log - 4'd5)) - 16'd1);
      wr_lane = beat_index[1:0];
      beat_index = beat_index >> 2;
      wr_word = beat_index[WORD_AW-1:0];
    end else begin
      // N of 16 or less fits one beat, so both halves are written from it
      wr_both = 1'b1;
      wr_lower_data = wr_data >> (`FSL_LLR_W << (wr_n_log - 4'd1));
    end
  end

  reg rd_buffer_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_buffer_reg <= rd_buffer;
    end
  end

  wire [2*2*LANES*BEAT_W-1:0] lane_rdata;

  genvar buffer;
  genvar half;
  genvar lane;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      for (half = 0; half < 2; half = half + 1) begin : g_half
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          wire write_hit = wr_en && (wr_buffer == buffer) && (wr_lane == lane) &&
              (wr_both ? (lane == 0) : (wr_half == half));
          wire read_hit = rd_en && (rd_buffer == buffer);
          wire [WORD_AW-1:0] ram_addr = write_hit ? wr_word : rd_word;
          wire [BEAT_W-1:0] ram_wdata = (half == 1) ? wr_lower_data : wr_data;

          fsl_ram_sp #(
              .WIDTH(BEAT_W),
              .DEPTH(HALF_WORDS)
          ) u_ram (
              .clk(clk),
              .ce(write_hit || read_hit),
              .we(write_hit),
              .addr(ram_addr),
              .wdata(ram_wdata),
              .rdata(lane_rdata[((buffer*2+half)*LANES+lane)*BEAT_W+:BEAT_W])
          );
        end
      end
    end
  endgenerate

  wire [LANES*BEAT_W-1:0] upper_word = rd_buffer_reg ? lane_rdata[2*LANES*BEAT_W+:LANES*BEAT_W] :
      lane_rdata[0+:LANES*BEAT_W];
  wire [LANES*BEAT_W-1:0] lower_word = rd_buffer_reg ? lane_rdata[3*LANES*BEAT_W+:LANES*BEAT_W] :
      lane_rdata[LANES*BEAT_W+:LANES*BEAT_W];

  // A buffer that no load has written since power-up can hold -128, which a load never
  // writes, so the read data is clamped to the load range of -127 to +127.
  genvar llr;
  generate
    for (llr = 0; llr < `FSL_PE_COUNT; llr = llr + 1) begin : g_clamp
      wire [`FSL_LLR_W-1:0] upper_llr = upper_word[llr*`FSL_LLR_W+:`FSL_LLR_W];
      wire [`FSL_LLR_W-1:0] lower_llr = lower_word[llr*`FSL_LLR_W+:`FSL_LLR_W];
      wire upper_min = upper_llr[`FSL_LLR_W-1] && (upper_llr[`FSL_LLR_W-2:0] == 0);
      wire lower_min = lower_llr[`FSL_LLR_W-1] && (lower_llr[`FSL_LLR_W-2:0] == 0);

      assign rd_upper[llr*`FSL_LLR_W+:`FSL_LLR_W] = {
        upper_llr[`FSL_LLR_W-1:1], upper_llr[0] | upper_min
      };
      assign rd_lower[llr*`FSL_LLR_W+:`FSL_LLR_W] = {
        lower_llr[`FSL_LLR_W-1:1], lower_llr[0] | lower_min
      };
    end
  endgenerate

endmodule
