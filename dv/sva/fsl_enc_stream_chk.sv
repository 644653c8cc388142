module fsl_enc_stream_chk (
    input logic clk,
    input logic rst,
    input logic m_axis_enc_tlast,
    input logic m_axis_enc_tvalid,
    input logic m_axis_enc_tready,
    input logic last_beat
);

  wire unload = m_axis_enc_tvalid && m_axis_enc_tready;

  a_outputs_low_in_reset :
  assert property (@(posedge clk) rst |-> !m_axis_enc_tvalid && !last_beat);

  // the last-beat pulse follows the handshake of a beat with tlast by one cycle
  a_last_beat_registered :
  assert property (@(posedge clk) disable iff (rst) !rst |=> last_beat == $past(
      unload && m_axis_enc_tlast
  ));

endmodule

bind fsl_enc_back_stream fsl_enc_stream_chk u_fsl_enc_stream_chk (
    .clk(clk),
    .rst(rst),
    .m_axis_enc_tlast(m_axis_enc_tlast),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .last_beat(last_beat)
);

// beat as last flag, tag and data
bind fsl_enc_back_stream fsl_slice_chk #(
    .WIDTH(1 + 16 + 64)
) u_fsl_slice_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(load),
    .s_ready(out_free),
    .s_data({beat_last, tag_reg, word_beat ? word_data : pack_data}),
    .m_valid(m_axis_enc_tvalid),
    .m_ready(m_axis_enc_tready),
    .m_data({m_axis_enc_tlast, m_axis_enc_tuser, m_axis_enc_tdata}),
    .count(slice_count)
);
