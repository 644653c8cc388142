`include "fsl_defs.vh"

module fsl_enc_back_fill (
    input wire clk,
    input wire rst,

    input wire cw_valid,
    output wire cw_ready,
    input wire [63:0] cw_data,
    input wire cw_last,
    input wire [`FSL_N_LOG_W-1:0] cw_n_log,
    input wire [1:0] cw_kind,

    output wire side_pop,
    input wire [`FSL_E_W-1:0] side_e,
    input wire side_uci,
    input wire [15:0] side_tag,

    input wire stream_ready,
    output wire transfer,
    output wire [`FSL_N_LOG_W-1:0] job_n_log,
    output wire [1:0] job_kind,
    output wire [`FSL_E_W-1:0] job_e,
    output wire job_uci,
    output wire [15:0] job_tag,
    output reg [1023:0] permuted
);

  localparam N_MAX = 1024;

  integer n;

  // sub-block interleaver pattern of 38.212 5.4.1.1
  function integer subblock_p;
    input integer block;
    begin
      case (block)
        3: subblock_p = 4;
        4: subblock_p = 3;
        9: subblock_p = 16;
        10: subblock_p = 9;
        11: subblock_p = 17;
        12: subblock_p = 10;
        13: subblock_p = 18;
        14: subblock_p = 11;
        15: subblock_p = 19;
        16: subblock_p = 12;
        17: subblock_p = 20;
        18: subblock_p = 13;
        19: subblock_p = 21;
        20: subblock_p = 14;
        21: subblock_p = 22;
        22: subblock_p = 15;
        23: subblock_p = 23;
        27: subblock_p = 28;
        28: subblock_p = 27;
        default: subblock_p = block;
      endcase
    end
  endfunction

  // source of y_n in x for a mother code of 2^log_n bits
  function integer subblock_source;
    input integer log_n;
    input integer position;
    integer size;
    begin
      size = 1 << (log_n - 5);
      subblock_source = subblock_p(position / size) * size + position % size;
    end
  endfunction

  // Fill buffer. A job's last word goes straight on to the stream stage when it is free,
  // so the next job can fill behind it at once.
  reg [N_MAX-1:0] x_reg;
  reg [3:0] fill_word_reg;
  reg fill_full_reg;
  reg [`FSL_N_LOG_W-1:0] fill_n_log_reg;
  reg [1:0] fill_kind_reg;
  reg [`FSL_E_W-1:0] fill_e_reg;
  reg fill_uci_reg;
  reg [15:0] fill_tag_reg;

  wire cw_fire = cw_valid && cw_ready;
  wire direct = cw_fire && cw_last && stream_ready;

  assign transfer = (fill_full_reg && stream_ready) || direct;
  assign cw_ready = !rst && !fill_full_reg;
  assign side_pop = cw_fire && cw_last;

  always @(posedge clk) begin
    if (cw_fire) begin
      x_reg[64*fill_word_reg+:64] <= cw_data;
    end
    if (side_pop) begin
      fill_n_log_reg <= cw_n_log;
      fill_kind_reg <= cw_kind;
      fill_e_reg <= side_e;
      fill_uci_reg <= side_uci;
      fill_tag_reg <= side_tag;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_word_reg <= 4'd0;
      fill_full_reg <= 1'b0;
    end else begin
      if (cw_fire) begin
        fill_word_reg <= cw_last ? 4'd0 : fill_word_reg + 4'd1;
      end
      if (side_pop && !direct) begin
        fill_full_reg <= 1'b1;
      end else if (transfer) begin
        fill_full_reg <= 1'b0;
      end
    end
  end

  // the job being transferred
  assign job_n_log = fill_full_reg ? fill_n_log_reg : cw_n_log;
  assign job_kind = fill_full_reg ? fill_kind_reg : cw_kind;
  assign job_e = fill_full_reg ? fill_e_reg : side_e;
  assign job_uci = fill_full_reg ? fill_uci_reg : side_uci;
  assign job_tag = fill_full_reg ? fill_tag_reg : side_tag;
  reg [N_MAX-1:0] job_x;

  always @* begin
    job_x = x_reg;
    if (!fill_full_reg) begin
      job_x[64*fill_word_reg+:64] = cw_data;
    end
  end

  // Sub-block interleaving on transfer. A 32-bit code fills both halves of the word, so
  // bit selection needs no special case for N = 32.
  always @* begin
    permuted = {N_MAX{1'b0}};
    case (job_n_log)
      4'd5: begin
        for (n = 0; n < 32; n = n + 1) begin
          permuted[n] = job_x[subblock_source(5, n)];
          permuted[n+32] = job_x[subblock_source(5, n)];
        end
      end
      4'd6: begin
        for (n = 0; n < 64; n = n + 1) permuted[n] = job_x[subblock_source(6, n)];
      end
      4'd7: begin
        for (n = 0; n < 128; n = n + 1) permuted[n] = job_x[subblock_source(7, n)];
      end
      4'd8: begin
        for (n = 0; n < 256; n = n + 1) permuted[n] = job_x[subblock_source(8, n)];
      end
      4'd9: begin
        for (n = 0; n < 512; n = n + 1) permuted[n] = job_x[subblock_source(9, n)];
      end
      default: begin
        for (n = 0; n < 1024; n = n + 1) permuted[n] = job_x[subblock_source(10, n)];
      end
    endcase
  end

endmodule
