module fsl_enc_slice_chk (
    input logic clk,
    input logic rst,
    input logic load,
    input logic out_free,
    input logic [63:0] load_data,
    input logic [15:0] load_tag,
    input logic load_last,
    input logic [63:0] m_axis_enc_tdata,
    input logic [15:0] m_axis_enc_tuser,
    input logic m_axis_enc_tlast,
    input logic m_axis_enc_tvalid,
    input logic m_axis_enc_tready,
    input logic last_beat
);

  wire unload = m_axis_enc_tvalid && m_axis_enc_tready;

  // beats held, from the loads and handshakes alone
  logic [80:0] beats[$];

  a_outputs_low_in_reset :
  assert property (@(posedge clk) rst |-> !m_axis_enc_tvalid && !last_beat);

  a_slice_empty_after_reset :
  assert property (@(posedge clk) $past(rst) && !rst |-> !m_axis_enc_tvalid && out_free);

  a_slice_no_overflow :
  assert property (@(posedge clk) disable iff (rst) load |-> out_free);

  a_slice_bound :
  assert property (@(posedge clk) disable iff (rst) beats.size() <= 2);

  // room while fewer than two beats wait, so an unstalled stream runs a beat per cycle
  a_slice_room :
  assert property (@(posedge clk) disable iff (rst) out_free == (beats.size() < 2));

  a_slice_valid :
  assert property (@(posedge clk) disable iff (rst) m_axis_enc_tvalid == (beats.size() != 0));

  // the last-beat pulse follows the handshake of a beat with tlast by one cycle
  a_last_beat_registered :
  assert property (@(posedge clk) disable iff (rst) !rst |=> last_beat == $past(
      unload && m_axis_enc_tlast
  ));

  // every beat leaves once and in order
  always @(posedge clk) begin
    if (rst) begin
      beats.delete();
    end else begin
      if (unload) begin
        a_slice_not_empty :
        assert (beats.size() != 0)
        else $error("fsl_enc slice shows a beat it was not given");
        if (beats.size() != 0) begin
          a_slice_order :
          assert ({m_axis_enc_tlast, m_axis_enc_tuser, m_axis_enc_tdata} == beats[0])
          else $error("fsl_enc slice beat differs from the beat loaded");
          void'(beats.pop_front());
        end
      end
      if (load) beats.push_back({load_last, load_tag, load_data});
    end
  end

endmodule

bind fsl_enc_back_stream fsl_enc_slice_chk u_fsl_enc_slice_chk (
    .clk(clk),
    .rst(rst),
    .load(load),
    .out_free(out_free),
    .load_data(word_beat ? word_data : pack_data),
    .load_tag(tag_reg),
    .load_last(beat_last),
    .m_axis_enc_tdata(m_axis_enc_tdata),
    .m_axis_enc_tuser(m_axis_enc_tuser),
    .m_axis_enc_tlast(m_axis_enc_tlast),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .last_beat(last_beat)
);
