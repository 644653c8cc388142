module fsl_enc_chk #(
    parameter int SLOTS = 4,
    parameter int JOBS  = 8
) (
    input logic clk,
    input logic rst,
    input logic [63:0] m_axis_enc_tdata,
    input logic [15:0] m_axis_enc_tuser,
    input logic m_axis_enc_tlast,
    input logic m_axis_enc_tvalid,
    input logic m_axis_enc_tready,
    input logic pay_valid,
    input logic pay_issue,
    input logic pay_beat,
    input logic refuse,
    input logic [2:0] rec_valid,
    input logic [$clog2(SLOTS+1)-1:0] slots_used_reg,
    input logic front_take,
    input logic send_error,
    input logic [15:0] send_tag,
    input logic side_pop,
    input logic side_valid,
    input logic side_ready,
    input logic [13:0] side_e,
    input logic job_finish,
    input logic done_valid,
    input logic done_ready,
    input logic queue_pop,
    input logic queue_ready,
    input logic entry_valid_reg
);

  wire beat = m_axis_enc_tvalid && m_axis_enc_tready;

  // nothing valid in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_axis_enc_tvalid && !pay_valid && !pay_issue);

  // the stream holds a beat until it is taken
  a_stream_held :
  assert property (@(posedge clk) disable iff (rst) m_axis_enc_tvalid && !m_axis_enc_tready
      |=> m_axis_enc_tvalid && $stable(
      m_axis_enc_tdata
  ) && $stable(
      m_axis_enc_tuser
  ) && $stable(
      m_axis_enc_tlast
  ));

  // a payload read only into a slot that is free, and its data only into a slot waiting
  a_payload_reserved :
  assert property (@(posedge clk) disable iff (rst) pay_valid |-> int'(slots_used_reg) < SLOTS);

  a_issue_requested :
  assert property (@(posedge clk) disable iff (rst) pay_issue |-> pay_valid);

  int reads_waiting;
  int beats_waiting;

  always @(posedge clk) begin
    if (rst) begin
      reads_waiting <= 0;
    end else begin
      reads_waiting <= reads_waiting + int'(pay_issue) - int'(pay_beat && beats_waiting == 1);
    end
  end

  always @(posedge clk) begin
    if (rst) beats_waiting <= 0;
    else if (pay_beat) beats_waiting <= (beats_waiting == 1) ? 0 : 1;
  end

  a_beat_expected :
  assert property (@(posedge clk) disable iff (rst) pay_beat |-> reads_waiting > 0);

  // a refused job neither reads nor streams, and a failed read never reaches the front
  a_refusal_without_read :
  assert property (@(posedge clk) disable iff (rst) refuse |-> !pay_issue);

  a_error_not_encoded :
  assert property (@(posedge clk) disable iff (rst) front_take |-> !send_error);

  // the job queues never overflow or run dry
  a_queue_credit :
  assert property (@(posedge clk) disable iff (rst) entry_valid_reg |-> queue_ready);

  a_side_entry :
  assert property (@(posedge clk) disable iff (rst) side_pop |-> side_valid);

  a_done_entry :
  assert property (@(posedge clk) disable iff (rst) job_finish |-> done_valid);

  a_side_room :
  assert property (@(posedge clk) disable iff (rst) front_take |-> side_ready && done_ready);

  // one record source each: a refusal, a read error and a last beat
  a_done_record :
  assert property (@(posedge clk) disable iff (rst) rec_valid[2] == job_finish);

  a_refusal_record :
  assert property (@(posedge clk) disable iff (rst) rec_valid[0] == refuse);

  // jobs stream in the order they entered the front, ceil(E/64) beats each, one TLAST each
  logic [15:0] tags[$];
  int lengths[$];
  int streamed;

  always @(posedge clk) begin
    if (rst) begin
      tags.delete();
      lengths.delete();
      streamed <= 0;
    end else begin
      if (front_take) tags.push_back(send_tag);
      if (side_pop) lengths.push_back((int'(side_e) + 63) / 64);
      if (beat) begin
        a_beat_has_job :
        assert (tags.size() != 0 && lengths.size() != 0)
        else $error("fsl_enc streams a beat with no job in the back end");
        if (tags.size() != 0 && lengths.size() != 0) begin
          a_job_order :
          assert (m_axis_enc_tuser == tags[0])
          else $error("fsl_enc beat tagged %h, expected job %h", m_axis_enc_tuser, tags[0]);
          a_tlast_at_length :
          assert (m_axis_enc_tlast == (streamed + 1 == lengths[0]))
          else $error("fsl_enc TLAST on beat %0d of a job of %0d beats", streamed, lengths[0]);
          if (m_axis_enc_tlast) begin
            void'(tags.pop_front());
            void'(lengths.pop_front());
            streamed <= 0;
          end else begin
            streamed <= streamed + 1;
          end
        end
      end
    end
  end

  a_jobs_bound :
  assert property (@(posedge clk) disable iff (rst) tags.size() <= JOBS);

endmodule

bind fsl_enc fsl_enc_chk #(
    .SLOTS(SLOTS),
    .JOBS (JOBS)
) u_fsl_enc_chk (
    .clk(clk),
    .rst(rst),
    .m_axis_enc_tdata(m_axis_enc_tdata),
    .m_axis_enc_tuser(m_axis_enc_tuser),
    .m_axis_enc_tlast(m_axis_enc_tlast),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .pay_valid(pay_valid),
    .pay_issue(pay_issue),
    .pay_beat(pay_beat),
    .refuse(refuse),
    .rec_valid(rec_valid),
    .slots_used_reg(slots_used_reg),
    .front_take(front_take),
    .send_error(send_error),
    .send_tag(send_tag),
    .side_pop(side_pop),
    .side_valid(side_valid),
    .side_ready(side_ready),
    .side_e(side_data[30:17]),
    .job_finish(job_finish),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .queue_pop(queue_pop),
    .queue_ready(queue_ready),
    .entry_valid_reg(entry_valid_reg)
);
