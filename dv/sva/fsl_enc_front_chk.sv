`include "fsl_defs.vh"

module fsl_enc_front_chk (
    input logic         clk,
    input logic         rst,
    input logic         job_valid,
    input logic         job_ready,
    input logic [  1:0] job_mode,
    input logic [  7:0] job_a,
    input logic [ 13:0] job_e,
    input logic [ 15:0] job_rnti,
    input logic [191:0] job_payload,
    input logic         cw_valid,
    input logic         cw_ready,
    input logic [ 63:0] cw_data,
    input logic         cw_last,
    input logic [  3:0] cw_n_log,
    input logic [  1:0] cw_kind,
    input logic [  1:0] queue_count,
    input logic [  7:0] hit_vector,
    input logic         construct_done,
    input logic         construct_legal,
    input logic         meta_valid,
    input logic         meta_buffer,
    input logic         emit,
    input logic         emit_last,
    input logic         emit_buffer,
    input logic         y_valid,
    input logic         y_last,
    input logic         y_buffer
);

  typedef struct packed {
    logic [3:0] n_log;
    logic [1:0] kind;
  } job_t;

  job_t jobs[$];
  int unsigned word_count;

  // mother code length of 38.212 5.3.1 and the rate-matching kind, written apart from the rtl
  function automatic job_t expected_job(int mode, int a, int e);
    int   crc_len;
    int   k;
    int   log_e;
    int   n1;
    int   n2;
    int   n;
    job_t job;
    crc_len = (mode == int'(`FSL_MODE_UCI)) ? ((a <= 19) ? 6 : 11) : 24;
    k = a + crc_len;
    log_e = $clog2(e);
    n1 = ((8 * e <= 9 * (1 << (log_e - 1))) && (16 * k < 9 * e)) ? log_e - 1 : log_e;
    n2 = $clog2(8 * k);
    n = (n1 < n2) ? n1 : n2;
    if (n > ((mode == int'(`FSL_MODE_UCI)) ? 10 : 9)) n = (mode == int'(`FSL_MODE_UCI)) ? 10 : 9;
    if (n < 5) n = 5;
    job.n_log = 4'(n);
    if (e >= (1 << n)) job.kind = 2'd0;
    else if (16 * k <= 7 * e) job.kind = 2'd1;
    else job.kind = 2'd2;
    return job;
  endfunction

  // reset
  a_no_job_in_reset :
  assert property (@(posedge clk) rst |-> !job_ready);

  a_no_word_in_reset :
  assert property (@(posedge clk) rst |-> !cw_valid);

  // handshakes
  a_job_held :
  assert property (@(posedge clk) disable iff (rst)
    job_valid && !job_ready |=> job_valid && $stable(
      job_mode
  ) && $stable(
      job_a
  ) && $stable(
      job_e
  ) && $stable(
      job_rnti
  ) && $stable(
      job_payload
  ));

  a_word_held :
  assert property (@(posedge clk) disable iff (rst) cw_valid && !cw_ready |=> cw_valid && $stable(
      cw_data
  ) && $stable(
      cw_last
  ) && $stable(
      cw_n_log
  ) && $stable(
      cw_kind
  ));

  a_payload_zero_beyond_a :
  assert property (@(posedge clk) disable iff (rst)
    job_valid && job_ready |-> (job_payload >> job_a) == '0);

  // internal invariants
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit_vector));

  a_construction_legal :
  assert property (@(posedge clk) disable iff (rst) construct_done |-> construct_legal);

  a_claim_after_emission :
  assert property (@(posedge clk) disable iff (rst)
    meta_valid && emit |-> meta_buffer != emit_buffer);

  a_complete_after_emission :
  assert property (@(posedge clk) disable iff (rst)
    y_valid && y_last && emit && emit_last |-> y_buffer != emit_buffer);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) queue_count <= 2);

  // words per job, job order, no word without a job
  always_ff @(posedge clk) begin
    if (rst) begin
      jobs.delete();
      word_count <= 0;
    end else begin
      if (cw_valid && cw_ready) begin
        a_word_has_job :
        assert (jobs.size() != 0)
        else $error("fsl_enc_front word with no job outstanding");
        if (jobs.size() != 0) begin
          a_word_n_log :
          assert (cw_n_log == jobs[0].n_log)
          else $error("fsl_enc_front cw_n_log %0d, job expects %0d", cw_n_log, jobs[0].n_log);
          a_word_kind :
          assert (cw_kind == jobs[0].kind)
          else $error("fsl_enc_front cw_kind %0d, job expects %0d", cw_kind, jobs[0].kind);
          a_word_last :
          assert (cw_last == (word_count + 1 == ((jobs[0].n_log <= 6) ? 1 : 1 << (jobs[0].n_log - 6))))
          else
            $error(
                "fsl_enc_front cw_last %0d on word %0d of N = %0d",
                cw_last,
                word_count,
                1 << jobs[0].n_log
            );
          a_word_n32_high_zero :
          assert (jobs[0].n_log != 5 || cw_data[63:32] == '0)
          else $error("fsl_enc_front N = 32 word with upper half %h", cw_data[63:32]);
          if (cw_last) begin
            void'(jobs.pop_front());
            word_count <= 0;
          end else begin
            word_count <= word_count + 1;
          end
        end
      end
      if (job_valid && job_ready)
        jobs.push_back(expected_job(int'(job_mode), int'(job_a), int'(job_e)));
    end
  end

endmodule

bind fsl_enc_front fsl_enc_front_chk u_fsl_enc_front_chk (
    .clk            (clk),
    .rst            (rst),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_mode       (job_mode),
    .job_a          (job_a),
    .job_e          (job_e),
    .job_rnti       (job_rnti),
    .job_payload    (job_payload),
    .cw_valid       (cw_valid),
    .cw_ready       (cw_ready),
    .cw_data        (cw_data),
    .cw_last        (cw_last),
    .cw_n_log       (cw_n_log),
    .cw_kind        (cw_kind),
    .queue_count    (queue_count),
    .hit_vector     (u_cache.u_store.hit_vector),
    .construct_done (u_cache.cons_done),
    .construct_legal(u_cache.cons_legal),
    .meta_valid     (meta_valid),
    .meta_buffer    (meta_buffer),
    .emit           (u_xform.emit),
    .emit_last      (u_xform.emit_last),
    .emit_buffer    (u_xform.emit_buffer_reg),
    .y_valid        (y_valid),
    .y_last         (y_last),
    .y_buffer       (y_buffer)
);
