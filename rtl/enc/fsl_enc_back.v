`include "fsl_defs.vh"

module fsl_enc_back (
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

    output wire [63:0] m_axis_enc_tdata,
    output wire [15:0] m_axis_enc_tuser,
    output wire m_axis_enc_tlast,
    output wire m_axis_enc_tvalid,
    input wire m_axis_enc_tready,

    output wire last_beat
);

  localparam N_MAX = 1024;
  localparam IDX_W = 10;
  localparam LANES = 16;

  // fill buffer and sub-block interleaving
  wire stream_ready;
  wire transfer;
  wire [`FSL_N_LOG_W-1:0] job_n_log;
  wire [1:0] job_kind;
  wire [`FSL_E_W-1:0] job_e;
  wire job_uci;
  wire [15:0] job_tag;
  wire [N_MAX-1:0] permuted;

  fsl_enc_back_fill u_fill (
      .clk(clk),
      .rst(rst),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cw_n_log(cw_n_log),
      .cw_kind(cw_kind),
      .side_pop(side_pop),
      .side_e(side_e),
      .side_uci(side_uci),
      .side_tag(side_tag),
      .stream_ready(stream_ready),
      .transfer(transfer),
      .job_n_log(job_n_log),
      .job_kind(job_kind),
      .job_e(job_e),
      .job_uci(job_uci),
      .job_tag(job_tag),
      .permuted(permuted)
  );

  // bit selection
  wire [N_MAX-1:0] y;
  wire [`FSL_E_W-1:0] e;
  wire [IDX_W-1:0] offset;
  wire [IDX_W-1:0] index_mask;
  wire word_beat;
  wire beat_last;
  wire [63:0] word_data;

  fsl_enc_back_select u_select (
      .clk(clk),
      .transfer(transfer),
      .job_n_log(job_n_log),
      .job_kind(job_kind),
      .job_e(job_e),
      .permuted(permuted),
      .y(y),
      .e(e),
      .offset(offset),
      .index_mask(index_mask),
      .word_beat(word_beat),
      .beat_last(beat_last),
      .word_data(word_data)
  );

  // coded-bit interleaver
  wire stream_uci;
  wire out_free;
  wire last_load;
  wire pack_emit;
  wire [63:0] pack_data;
  wire segment_step;
  wire [LANES*IDX_W-1:0] lane_base;
  wire [6:0] column;
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] segment_bits;

  fsl_enc_back_uci u_uci (
      .clk(clk),
      .rst(rst),
      .transfer(transfer),
      .job_e(job_e),
      .job_uci(job_uci),
      .e(e),
      .offset(offset),
      .index_mask(index_mask),
      .stream_uci(stream_uci),
      .out_free(out_free),
      .last_load(last_load),
      .pack_emit(pack_emit),
      .pack_data(pack_data),
      .segment_step(segment_step),
      .lane_base(lane_base),
      .column(column),
      .lane_valid(lane_valid),
      .segment_bits(segment_bits)
  );

  fsl_enc_back_uci_read u_uci_read (
      .clk(clk),
      .y(y),
      .index_mask(index_mask),
      .segment_step(segment_step),
      .lane_base(lane_base),
      .column(column),
      .lane_valid(lane_valid),
      .segment_bits(segment_bits)
  );

  // stream stage
  fsl_enc_back_stream u_stream (
      .clk(clk),
      .rst(rst),
      .transfer(transfer),
      .job_e(job_e),
      .job_uci(job_uci),
      .job_tag(job_tag),
      .stream_ready(stream_ready),
      .stream_uci(stream_uci),
      .out_free(out_free),
      .word_beat(word_beat),
      .beat_last(beat_last),
      .last_load(last_load),
      .word_data(word_data),
      .pack_emit(pack_emit),
      .pack_data(pack_data),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tuser(m_axis_enc_tuser),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .last_beat(last_beat)
  );

endmodule
