`include "fsl_defs.vh"

// Cover points of the test plans, one module per unit, each written at the unit's ports or
// registers. make coverage fails on a point that no test reaches, unless the known-failure
// list names it with its reason.

// deadline boundary, refusal then admission, idle gap, reset in mid-search and late jobs
module fsl_sched_admit_cover #(
    parameter int ENGINES = 2,
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [CYCLE_W-1:0] cycle,
    input logic decide,
    input logic late,
    input logic scheduled,
    input logic refuse,
    input logic prev_busy,
    input logic [ENGINES-1:0] engine_busy,
    input logic reserve,
    input logic strobes_lost,
    input logic s3_valid,
    input logic [1:0] s3_class,
    input logic [CYCLE_W-1:0] s3_deadline,
    input logic [CYCLE_W-1:0] best_done,
    input logic out_valid,
    input logic out_admit,
    input logic [`FSL_STATUS_W-1:0] out_status,
    input logic [CYCLE_W-1:0] out_tick
);

  localparam logic [1:0] CLASS_RUN = 2'd2;

  logic ran = 1'b0;
  logic refused_reg = 1'b0;
  logic [CYCLE_W-1:0] refused_tick_reg = '0;
  logic decided_reg = 1'b0;
  logic [CYCLE_W-1:0] decided_cycle_reg = '0;

  always_ff @(posedge clk) begin
    if (!rst) ran <= 1'b1;
    if (rst) begin
      refused_reg <= 1'b0;
      decided_reg <= 1'b0;
    end else begin
      if (out_valid) begin
        refused_reg <= !out_admit && (out_status == `FSL_STATUS_DEADLINE);
        refused_tick_reg <= out_tick;
      end
      if (decide) begin
        decided_reg <= 1'b1;
        decided_cycle_reg <= cycle;
      end
    end
  end

  wire running = !rst && s3_valid && (s3_class == CLASS_RUN);
  wire [CYCLE_W-1:0] gap = cycle - decided_cycle_reg;

  c_deadline_exact :
  cover property (@(posedge clk) running && (best_done == s3_deadline));

  c_deadline_one_over :
  cover property (@(posedge clk) running && (best_done == s3_deadline + 1'b1));

  c_deadline_one_under :
  cover property (@(posedge clk) running && (best_done + 1'b1 == s3_deadline));

  c_refuse_then_admit :
  cover property (@(posedge clk) !rst && out_valid && out_admit && refused_reg
                  && (out_tick == refused_tick_reg));

  c_idle_gap_past_half_range :
  cover property (@(posedge clk) !rst && decide && !prev_busy && decided_reg && gap[CYCLE_W-1]);

  c_reset_mid_search :
  cover property (@(posedge clk) rst && ran && (engine_busy != '0));

  // a job on schedule decided right behind a late one, whose delay has drained
  logic late_before_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      late_before_reg <= 1'b0;
    end else if (decide) begin
      late_before_reg <= late;
    end
  end

  c_drained_backlog :
  cover property (@(posedge clk) !rst && decide && !refuse && scheduled && late_before_reg);

  // a late job that reserved its free-times, and one whose strobes were no longer kept
  c_late_reservation :
  cover property (@(posedge clk) !rst && reserve);

  c_late_strobes_lost :
  cover property (@(posedge clk) !rst && decide && late && strobes_lost);

endmodule

bind fsl_sched_admit fsl_sched_admit_cover #(
    .ENGINES(ENGINES),
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_admit_cover (
    .clk(clk),
    .rst(rst),
    .cycle(cycle),
    .decide(decide),
    .late(late),
    .scheduled(u_late.scheduled),
    .refuse(refuse_reg),
    .prev_busy(prev_busy),
    .engine_busy(engine_busy),
    .reserve(reserve),
    .strobes_lost(u_late.strobes_lost),
    .s3_valid(s3_valid),
    .s3_class(s3_class),
    .s3_deadline(s3_deadline),
    .best_done(engine_next),
    .out_valid(out_valid),
    .out_admit(out_admit),
    .out_status(out_status),
    .out_tick(out_tick)
);

// full job queue, and candidates of different aggregation levels on shared CCEs
module fsl_sched_queue_cover (
    input logic clk,
    input logic rst,
    input logic push,
    input logic push_bad,
    input logic push_pdcch,
    input logic [15:0] push_occasion,
    input logic [7:0] push_first_cce,
    input logic [2:0] push_al_log2,
    input logic pop
);

  int depth = 0;
  logic [15:0] occasion_reg = '0;
  logic [255:0] used_reg[0:4];
  logic [255:0] span;
  logic shared;

  initial for (int level = 0; level < 5; level++) used_reg[level] = '0;

  always_comb begin
    span = '0;
    for (int cce = 0; cce < 16; cce++) begin
      if (cce < (1 << push_al_log2)) span[(int'(push_first_cce) + cce) % 256] = 1'b1;
    end
    shared = 1'b0;
    for (int level = 0; level < 5; level++) begin
      if (level != int'(push_al_log2) && push_occasion == occasion_reg && (used_reg[level] & span) != '0)
        shared = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      depth <= 0;
    end else begin
      depth <= depth + int'(push) - int'(pop);
      if (push && push_pdcch && !push_bad && push_al_log2 < 3'd5) begin
        if (push_occasion != occasion_reg) begin
          for (int level = 0; level < 5; level++) used_reg[level] <= '0;
          used_reg[push_al_log2] <= span;
        end else begin
          used_reg[push_al_log2] <= used_reg[push_al_log2] | span;
        end
        occasion_reg <= push_occasion;
      end
    end
  end

  c_job_queue_full :
  cover property (@(posedge clk) !rst && depth == 64);

  c_shared_cce_levels :
  cover property (@(posedge clk) !rst && push && push_pdcch && !push_bad && shared);

endmodule

bind fsl_sched_queue fsl_sched_queue_cover u_fsl_sched_queue_cover (
    .clk(clk),
    .rst(rst),
    .push(push),
    .push_bad(push_bad),
    .push_pdcch(push_pdcch),
    .push_occasion(push_occasion),
    .push_first_cce(push_first_cce),
    .push_al_log2(push_al_log2),
    .pop(pop)
);

// E against N at rate recovery, CORESET shapes and the largest coded-bit triangle
module fsl_ratercv_cover (
    input logic clk,
    input logic rst,
    input logic start,
    input logic [`FSL_N_LOG_W-1:0] start_n_log,
    input logic [`FSL_K_W-1:0] start_k,
    input logic [`FSL_E_W-1:0] start_e,
    input logic start_uci,
    input logic start_pdcch,
    input logic [1:0] start_duration,
    input logic start_interleaved
);

  wire [15:0] n = 16'd1 << start_n_log;
  wire [15:0] e = 16'(start_e);
  wire [15:0] k = 16'(start_k);
  wire begin_job = !rst && start;

  c_e_repetition :
  cover property (@(posedge clk) begin_job && e > n);

  c_e_equal_n :
  cover property (@(posedge clk) begin_job && e == n);

  c_e_puncturing :
  cover property (@(posedge clk) begin_job && e < n && 16 * k <= 7 * e);

  c_e_shortening :
  cover property (@(posedge clk) begin_job && e < n && 16 * k > 7 * e);

  c_uci_e_max :
  cover property (@(posedge clk) begin_job && start_uci && e == 16'd8192);

  c_coreset_three_symbols :
  cover property (@(posedge clk) begin_job && start_pdcch && start_duration == 2'd3);

  c_coreset_interleaved :
  cover property (@(posedge clk) begin_job && start_pdcch && start_interleaved && start_duration != 2'd1);

endmodule

bind fsl_ratercv fsl_ratercv_cover u_fsl_ratercv_cover (
    .clk(clk),
    .rst(rst),
    .start(start),
    .start_n_log(start_n_log),
    .start_k(start_k),
    .start_e(start_e),
    .start_uci(start_uci),
    .start_pdcch(start_pdcch),
    .start_duration(start_duration),
    .start_interleaved(start_interleaved)
);

// every path failing its CRC, and a payload masked with a later RNTI
module fsl_crc_cover (
    input logic clk,
    input logic rst,
    input logic res_valid,
    input logic [`FSL_STATUS_W-1:0] res_status,
    input logic [`FSL_RNTI_IDX_W-1:0] res_rnti_index
);

  c_all_paths_fail :
  cover property (@(posedge clk) !rst && res_valid && res_status == `FSL_STATUS_NOT_FOUND);

  c_found_later_rnti :
  cover property (@(posedge clk) !rst && res_valid && res_status == `FSL_STATUS_FOUND && res_rnti_index != '0);

endmodule

bind fsl_crc fsl_crc_cover u_fsl_crc_cover (
    .clk(clk),
    .rst(rst),
    .res_valid(res_valid),
    .res_status(res_status),
    .res_rnti_index(res_rnti_index)
);

// completion ring full, and a resize written while slots are reserved
module fsl_regs_cover (
    input logic clk,
    input logic rst,
    input logic cpl_enable,
    input logic [3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons,
    input logic cpl_busy_any,
    input logic ring_write_cpl,
    input logic [2:0] write_field
);

  c_cpl_ring_full :
  cover property (@(posedge clk) !rst && cpl_enable && (cpl_prod - cpl_cons) == (16'd1 << cpl_size));

  c_cpl_resize_while_busy :
  cover property (@(posedge clk) !rst && ring_write_cpl && write_field == 3'd2 && cpl_busy_any);

endmodule

bind fsl_regs fsl_regs_cover u_fsl_regs_cover (
    .clk(clk),
    .rst(rst),
    .cpl_enable(cpl_enable),
    .cpl_size(cpl_size),
    .cpl_prod(cpl_prod_value),
    .cpl_cons(cpl_cons_value),
    .cpl_busy_any(cpl_busy_any),
    .ring_write_cpl(ring_write_cpl),
    .write_field(write_word[2:0])
);

// interrupt coalescing, raised by the record count alone or by the strobe timer alone
module fsl_regs_irq_cover (
    input logic clk,
    input logic rst,
    input logic irq,
    input logic [1:0] enable,
    input logic count_hit,
    input logic timeout_hit
);

  c_irq_by_count :
  cover property (@(posedge clk) !rst && !irq && enable[0] && count_hit && !timeout_hit);

  c_irq_by_timer :
  cover property (@(posedge clk) !rst && !irq && enable[0] && timeout_hit && !count_hit);

endmodule

bind fsl_regs_irq fsl_regs_irq_cover u_fsl_regs_irq_cover (
    .clk(clk),
    .rst(rst),
    .irq(irq),
    .enable(enable),
    .count_hit(count_hit),
    .timeout_hit(timeout_hit)
);

// eight reads outstanding, and a payload read issued while the decode queue is full
module fsl_dma_fetch_cover #(
    parameter int COUNT_W = 4,
    parameter int OUTSTANDING = 8
) (
    input logic clk,
    input logic rst,
    input logic [COUNT_W-1:0] total_reg,
    input logic [1:0] can_reserve,
    input logic pay_issue
);

  c_eight_reads_outstanding :
  cover property (@(posedge clk) !rst && int'(total_reg) == OUTSTANDING);

  c_payload_read_decode_queue_full :
  cover property (@(posedge clk) !rst && pay_issue && !can_reserve[0]);

endmodule

bind fsl_dma_fetch fsl_dma_fetch_cover #(
    .COUNT_W(COUNT_W),
    .OUTSTANDING(OUTSTANDING)
) u_fsl_dma_fetch_cover (
    .clk(clk),
    .rst(rst),
    .total_reg(total_reg),
    .can_reserve(can_reserve),
    .pay_issue(pay_issue)
);

// occasion overflow and an occasion dropped below the watermark
module fsl_llr_buf_cover (
    input logic clk,
    input logic rst,
    input logic llr_overflow,
    input logic [31:0] occ_drops
);

  logic [31:0] drops_reg = '0;

  always_ff @(posedge clk) drops_reg <= occ_drops;

  c_occasion_overflow :
  cover property (@(posedge clk) !rst && llr_overflow);

  c_occasion_dropped :
  cover property (@(posedge clk) !rst && occ_drops != drops_reg && occ_drops != '0);

endmodule

bind fsl_llr_buf fsl_llr_buf_cover u_fsl_llr_buf_cover (
    .clk(clk),
    .rst(rst),
    .llr_overflow(llr_overflow),
    .occ_drops(occ_drops)
);

// stream held with an encode waiting, and a LATE encode
module fsl_enc_cover (
    input logic clk,
    input logic rst,
    input logic m_axis_enc_tvalid,
    input logic m_axis_enc_tready,
    input logic queue_valid,
    input logic [2:0] rec_valid,
    input logic [3*`FSL_STATUS_W-1:0] rec_status
);

  logic late;

  always_comb begin
    late = 1'b0;
    for (int source = 0; source < 3; source++) begin
      if (rec_valid[source] && rec_status[`FSL_STATUS_W*source+:`FSL_STATUS_W] == `FSL_STATUS_LATE)
        late = 1'b1;
    end
  end

  c_enc_held_job_waiting :
  cover property (@(posedge clk) !rst && m_axis_enc_tvalid && !m_axis_enc_tready && queue_valid);

  c_enc_late :
  cover property (@(posedge clk) !rst && late);

endmodule

bind fsl_enc fsl_enc_cover u_fsl_enc_cover (
    .clk(clk),
    .rst(rst),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .queue_valid(queue_valid),
    .rec_valid(rec_valid),
    .rec_status(rec_status)
);
