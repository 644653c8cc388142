`include "fsl_defs.vh"

module fsl_enc_xform (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    y_valid,
    input  wire                    y_buffer,
    input  wire [             3:0] y_word,
    input  wire                    y_last,
    input  wire [            63:0] y_data,
    input  wire                    meta_valid,
    input  wire                    meta_buffer,
    input  wire [             3:0] meta_last_word,
    input  wire [`FSL_N_LOG_W-1:0] meta_n_log,
    input  wire [             1:0] meta_kind,
    output wire [             9:0] free_words,
    output wire                    cw_valid,
    input  wire                    cw_ready,
    output wire [            63:0] cw_data,
    output wire                    cw_last,
    output wire [`FSL_N_LOG_W-1:0] cw_n_log,
    output wire [             1:0] cw_kind
);

  localparam WORD_W = 64;
  localparam WORDS = 16;
  localparam BUFFERS = 2;
  localparam N_LOG_W = `FSL_N_LOG_W;
  localparam [4:0] ALL_FREE = 5'd16;

  // transform buffers, word w of buffer b at (16 b + w)
  reg [BUFFERS*WORDS*WORD_W-1:0] words_reg;
  reg [             BUFFERS-1:0] complete_reg;
  reg [                     4:0] free_reg     [0:BUFFERS-1];
  reg [                     3:0] last_word_reg[0:BUFFERS-1];
  reg [             N_LOG_W-1:0] n_log_reg    [0:BUFFERS-1];
  reg [                     1:0] kind_reg     [0:BUFFERS-1];

  // row w' loads word w' and folds into every word whose index is a subset of w'
  genvar b;
  genvar w;
  generate
    for (b = 0; b < BUFFERS; b = b + 1) begin : g_buffer
      for (w = 0; w < WORDS; w = w + 1) begin : g_word
        localparam [3:0] INDEX = w;
        localparam BASE = (b * WORDS + w) * WORD_W;
        wire target = y_valid && (y_buffer == b[0]) && ((INDEX & ~y_word) == 4'd0);

        always @(posedge clk) begin
          if (target) begin
            words_reg[BASE+:WORD_W] <= (y_word == INDEX) ? y_data
                                     : words_reg[BASE+:WORD_W] ^ y_data;
          end
        end
      end
    end
  endgenerate

  // emission
  reg                out_valid_reg;
  reg  [ WORD_W-1:0] out_data_reg;
  reg                out_last_reg;
  reg  [N_LOG_W-1:0] out_n_log_reg;
  reg  [        1:0] out_kind_reg;
  reg                emit_buffer_reg;
  reg  [        3:0] emit_word_reg;

  wire               emit_ready = !out_valid_reg || cw_ready;
  wire               emit = complete_reg[emit_buffer_reg] && emit_ready;
  wire               emit_last = emit_word_reg == last_word_reg[emit_buffer_reg];
  wire [        4:0] emit_index = {emit_buffer_reg, emit_word_reg};

  always @(posedge clk) begin
    if (rst) begin
      complete_reg    <= {BUFFERS{1'b0}};
      free_reg[0]     <= ALL_FREE;
      free_reg[1]     <= ALL_FREE;
      emit_buffer_reg <= 1'b0;
      emit_word_reg   <= 4'd0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (emit) begin
        emit_word_reg <= emit_last ? 4'd0 : emit_word_reg + 4'd1;
        free_reg[emit_buffer_reg] <= emit_last ? ALL_FREE : {1'b0, emit_word_reg} + 5'd1;
        if (emit_last) begin
          complete_reg[emit_buffer_reg] <= 1'b0;
          emit_buffer_reg <= !emit_buffer_reg;
        end
      end
      if (meta_valid) free_reg[meta_buffer] <= 5'd0;
      if (y_valid && y_last) complete_reg[y_buffer] <= 1'b1;
      if (emit_ready) out_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (meta_valid) begin
      last_word_reg[meta_buffer] <= meta_last_word;
      n_log_reg[meta_buffer]     <= meta_n_log;
      kind_reg[meta_buffer]      <= meta_kind;
    end
    if (emit) begin
      out_data_reg  <= words_reg[emit_index*WORD_W+:WORD_W];
      out_last_reg  <= emit_last;
      out_n_log_reg <= n_log_reg[emit_buffer_reg];
      out_kind_reg  <= kind_reg[emit_buffer_reg];
    end
  end

  assign free_words = {free_reg[1], free_reg[0]};
  assign cw_valid   = out_valid_reg && !rst;
  assign cw_data    = out_data_reg;
  assign cw_last    = out_last_reg;
  assign cw_n_log   = out_n_log_reg;
  assign cw_kind    = out_kind_reg;

endmodule
