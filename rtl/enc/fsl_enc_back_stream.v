`include "fsl_defs.vh"

module fsl_enc_back_stream (
    input wire clk,
    input wire rst,

    input wire transfer,
    input wire [`FSL_E_W-1:0] job_e,
    input wire job_uci,
    input wire [15:0] job_tag,
    output wire stream_ready,
    output wire stream_uci,

    output wire out_free,
    output wire word_beat,
    output wire beat_last,
    output wire last_load,
    input wire [63:0] word_data,
    input wire pack_emit,
    input wire [63:0] pack_data,

    output wire [63:0] m_axis_enc_tdata,
    output wire [15:0] m_axis_enc_tuser,
    output wire m_axis_enc_tlast,
    output wire m_axis_enc_tvalid,
    input wire m_axis_enc_tready,

    output wire last_beat
);

  localparam BEAT_W = 8;

  // beats of the job, ceil(E/64)
  wire [BEAT_W-1:0] beats_minus_one = job_e[`FSL_E_W-1:6] + {7'd0, job_e[5:0] != 6'd0} - 1'b1;

  reg [15:0] tag_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_last_reg;

  always @(posedge clk) begin
    if (transfer) begin
      tag_reg <= job_tag;
      beat_last_reg <= beats_minus_one;
    end
  end

  // output register
  reg out_valid_reg;
  reg out_last_reg;
  reg [63:0] out_data_reg;
  reg [15:0] out_tag_reg;

  assign out_free = !out_valid_reg || m_axis_enc_tready;

  assign m_axis_enc_tvalid = out_valid_reg && !rst;
  assign m_axis_enc_tdata = out_data_reg;
  assign m_axis_enc_tuser = out_tag_reg;
  assign m_axis_enc_tlast = out_last_reg;
  assign last_beat = m_axis_enc_tvalid && m_axis_enc_tready && out_last_reg;

  // stream stage, free once its last beat has been loaded into the output register
  reg stream_busy_reg;
  reg stream_uci_reg;

  assign stream_ready = !stream_busy_reg || last_load;
  assign stream_uci = stream_uci_reg;
  assign word_beat = stream_busy_reg && !stream_uci_reg && out_free;
  assign beat_last = (beat_reg == beat_last_reg);

  always @(posedge clk) begin
    if (rst) begin
      stream_busy_reg <= 1'b0;
      stream_uci_reg  <= 1'b0;
    end else begin
      if (transfer) begin
        stream_busy_reg <= 1'b1;
      end else if (last_load) begin
        stream_busy_reg <= 1'b0;
      end
      if (transfer) begin
        stream_uci_reg <= job_uci;
      end
    end
  end

  // beats into the output register
  assign last_load = (word_beat || pack_emit) && beat_last;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if (word_beat || pack_emit) begin
        out_valid_reg <= 1'b1;
      end else if (m_axis_enc_tready) begin
        out_valid_reg <= 1'b0;
      end
      if (transfer) begin
        beat_reg <= {BEAT_W{1'b0}};
      end else if (word_beat || pack_emit) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (word_beat || pack_emit) begin
      out_data_reg <= word_beat ? word_data : pack_data;
      out_last_reg <= beat_last;
      out_tag_reg  <= tag_reg;
    end
  end

endmodule
