`include "fsl_defs.vh"

module fsl_sched #(
    parameter ENGINES = 2,
    parameter DEC_N_MAX = 512,
    parameter DEC_UPLINK = 0,
    parameter ENGINE_W = 1,
    parameter CYCLE_W = 32,
    parameter ENC_SOURCES = 3,
    parameter N_STROBE = 4,
    parameter C_SCH = 32,
    parameter QUEUE_DEPTH = 64
) (
    input clk,
    input rst,

    // radio timer
    input [31:0] slot_time,
    input symbol_strobe,

    // time and errors for the registers
    output [31:0] cycle,
    output strobe_seen,
    output [31:0] strobe_cycle,
    output [31:0] strobe_slot,
    output reg err_timing,
    output reg dec_queue_pop,

    // descriptors and records
    input dec_desc_valid,
    input [351:0] dec_desc_data,
    output dec_rec_valid,
    output [511:0] dec_rec_data,
    output dec_rec_hold,
    output late_leave,

    // encoder records: refusal, bus error, done
    input [ENC_SOURCES-1:0] enc_rec_valid,
    input [ENC_SOURCES*`FSL_STATUS_W-1:0] enc_rec_status,
    input [ENC_SOURCES*16-1:0] enc_rec_tag,
    input [ENC_SOURCES*32-1:0] enc_rec_tick_slot,
    input [ENC_SOURCES*32-1:0] enc_rec_observed,
    input [ENC_SOURCES*32-1:0] enc_rec_start_offset,

    // occasion buffers
    output [15:0] occ_query_seq,
    input occ_query_held,
    input occ_query_buffer,
    input occ_query_complete,
    input occ_query_bad,
    input [14:0] occ_query_length,
    input [15:0] occ_need_seq0,
    input [15:0] occ_need_seq1,
    input [15:0] occ_need_seq2,
    output [2:0] occ_need,
    output occ_release_valid,
    output [15:0] occ_release_seq,

    // engines
    output [ENGINES-1:0] eng_load_start,
    output [`FSL_MODE_W-1:0] load_mode,
    output [`FSL_N_LOG_W-1:0] load_n_log,
    output [`FSL_A_W-1:0] load_a,
    output [`FSL_K_W-1:0] load_k,
    output [`FSL_E_W-1:0] load_e,
    output [4:0] load_crc_len,
    output [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti,
    output [2:0] load_rnti_count,
    output [ENGINES-1:0] eng_dec_start,
    input [ENGINES-1:0] eng_done,
    input [ENGINES*`FSL_STATUS_W-1:0] eng_done_status,
    input [ENGINES*`FSL_A_MAX-1:0] eng_done_payload,
    input [ENGINES*`FSL_PM_W-1:0] eng_done_metric,
    input [ENGINES*`FSL_RNTI_IDX_W-1:0] eng_done_rnti_index,

    // rate recovery
    output rr_start,
    output [ENGINE_W-1:0] rr_engine,
    output rr_buffer,
    output rr_descramble,
    output [30:0] rr_c_init,
    output rr_pdcch,
    output [13:0] rr_llr_offset,
    output [7:0] rr_first_cce,
    output [2:0] rr_al_log2,
    output [1:0] rr_duration,
    output rr_interleaved,
    output [7:0] rr_coreset_cces,
    output [1:0] rr_bundle,
    output [1:0] rr_il_size,
    output [8:0] rr_shift
);

  // time, narrowed by CYCLE_W only in tests of long idle gaps
  wire [CYCLE_W-1:0] now;
  wire [CYCLE_W-1:0] cycle_plus_adm;
  wire [CYCLE_W-1:0] cycle_plus_sch;
  wire [CYCLE_W-1:0] strobe_now;
  wire latest_seen;
  wire [CYCLE_W-1:0] latest_cycle;
  wire [31:0] latest_slot;
  wire [CYCLE_W-1:0] refused_predicted;
  wire [31:0] refused_padded;
  wire [N_STROBE-1:0] kept_valid;
  wire [N_STROBE-1:0] kept_held;
  wire [CYCLE_W*N_STROBE-1:0] kept_cycle;
  wire [CYCLE_W*N_STROBE-1:0] kept_cycle_adm;
  wire [32*N_STROBE-1:0] kept_slot;

  generate
    if (CYCLE_W < 32) begin : g_narrow
      assign cycle = {{(32 - CYCLE_W) {1'b0}}, now};
      assign strobe_cycle = {{(32 - CYCLE_W) {1'b0}}, strobe_now};
      assign refused_padded = {{(32 - CYCLE_W) {1'b0}}, refused_predicted};
    end else begin : g_full
      assign cycle = now;
      assign strobe_cycle = strobe_now;
      assign refused_padded = refused_predicted;
    end
  endgenerate

  fsl_sched_timer #(
      .CYCLE_W (CYCLE_W),
      .N_STROBE(N_STROBE),
      .C_SCH   (C_SCH)
  ) u_timer (
      .clk(clk),
      .rst(rst),
      .slot_time(slot_time),
      .symbol_strobe(symbol_strobe),
      .cycle(now),
      .cycle_plus_adm(cycle_plus_adm),
      .cycle_plus_sch(cycle_plus_sch),
      .strobe_seen(strobe_seen),
      .strobe_cycle(strobe_now),
      .strobe_slot(strobe_slot),
      .latest_seen(latest_seen),
      .latest_cycle(latest_cycle),
      .latest_slot(latest_slot),
      .kept_valid(kept_valid),
      .kept_held(kept_held),
      .kept_cycle(kept_cycle),
      .kept_cycle_adm(kept_cycle_adm),
      .kept_slot(kept_slot)
  );

  // descriptor intake
  reg desc_valid_reg;
  reg [351:0] desc_reg;

  always @(posedge clk) begin
    if (rst) begin
      desc_valid_reg <= 1'b0;
    end else begin
      desc_valid_reg <= dec_desc_valid;
    end
    if (dec_desc_valid) begin
      desc_reg <= dec_desc_data;
    end
  end

  wire [15:0] parsed_tag;
  wire [`FSL_MODE_W-1:0] parsed_mode;
  wire parsed_last_of_occasion;
  wire parsed_descramble;
  wire parsed_pdcch;
  wire [`FSL_A_W-1:0] parsed_a;
  wire [`FSL_E_W-1:0] parsed_e;
  wire [31:0] parsed_start;
  wire [29:0] parsed_budget;
  wire [15:0] parsed_occasion;
  wire [2:0] parsed_rnti_count;
  wire [13:0] parsed_llr_offset;
  wire [7:0] parsed_first_cce;
  wire [2:0] parsed_al_log2;
  wire [1:0] parsed_duration;
  wire parsed_interleaved;
  wire [7:0] parsed_coreset_cces;
  wire [1:0] parsed_bundle;
  wire [1:0] parsed_il_size;
  wire [8:0] parsed_shift;
  wire [30:0] parsed_c_init;
  wire [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] parsed_rnti;
  wire parsed_bad;

  fsl_sched_parse u_parse (
      .desc(desc_reg),
      .tag(parsed_tag),
      .mode(parsed_mode),
      .last_of_occasion(parsed_last_of_occasion),
      .descramble(parsed_descramble),
      .pdcch(parsed_pdcch),
      .a(parsed_a),
      .e(parsed_e),
      .start(parsed_start),
      .budget(parsed_budget),
      .occasion(parsed_occasion),
      .rnti_count(parsed_rnti_count),
      .llr_offset(parsed_llr_offset),
      .first_cce(parsed_first_cce),
      .al_log2(parsed_al_log2),
      .duration(parsed_duration),
      .interleaved(parsed_interleaved),
      .coreset_cces(parsed_coreset_cces),
      .bundle(parsed_bundle),
      .il_size(parsed_il_size),
      .shift(parsed_shift),
      .c_init(parsed_c_init),
      .rnti(parsed_rnti),
      .bad(parsed_bad)
  );

  // job queue and latency figures
  wire pending;
  wire key_re;
  wire key_bad;
  wire [`FSL_MODE_W-1:0] key_mode;
  wire [`FSL_A_W-1:0] key_a;
  wire [`FSL_E_W-1:0] key_e;
  wire key_pdcch;
  wire [1:0] key_duration;
  wire [2:0] key_al_log2;
  wire key_interleaved;
  wire [7:0] key_coreset_cces;
  wire [1:0] key_bundle;
  wire [1:0] key_il_size;
  wire [8:0] key_shift;
  wire [7:0] key_first_cce;
  wire [13:0] key_llr_offset;
  wire lat_we;
  wire lat_refuse;
  wire [`FSL_STATUS_W-1:0] lat_status;
  wire [`FSL_N_LOG_W-1:0] lat_n_log;
  wire [`FSL_K_W-1:0] lat_k;
  wire [4:0] lat_crc_len;
  wire [15:0] lat_t_rr;
  wire [15:0] lat_t_load;
  wire [15:0] lat_t_exec;
  wire [15:0] lat_t_sum;
  wire [14:0] lat_extent;
  wire head_available;
  wire head_re;
  wire pop;
  wire [15:0] head_tag;
  wire [`FSL_MODE_W-1:0] head_mode;
  wire head_last_of_occasion;
  wire head_descramble;
  wire head_pdcch;
  wire [`FSL_A_W-1:0] head_a;
  wire [`FSL_E_W-1:0] head_e;
  wire [31:0] head_start;
  wire [29:0] head_budget;
  wire [15:0] head_occasion;
  wire [2:0] head_rnti_count;
  wire [13:0] head_llr_offset;
  wire [7:0] head_first_cce;
  wire [2:0] head_al_log2;
  wire [1:0] head_duration;
  wire head_interleaved;
  wire [7:0] head_coreset_cces;
  wire [1:0] head_bundle;
  wire [1:0] head_il_size;
  wire [8:0] head_shift;
  wire [30:0] head_c_init;
  wire [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] head_rnti;
  wire head_refuse;
  wire [`FSL_STATUS_W-1:0] head_status;
  wire [`FSL_N_LOG_W-1:0] head_n_log;
  wire [`FSL_K_W-1:0] head_k;
  wire [4:0] head_crc_len;
  wire [15:0] head_t_rr;
  wire [15:0] head_t_load;
  wire [15:0] head_t_exec;
  wire [15:0] head_t_sum;
  wire [14:0] head_extent;

  fsl_sched_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .push(desc_valid_reg),
      .push_bad(parsed_bad),
      .push_tag(parsed_tag),
      .push_mode(parsed_mode),
      .push_last_of_occasion(parsed_last_of_occasion),
      .push_descramble(parsed_descramble),
      .push_pdcch(parsed_pdcch),
      .push_a(parsed_a),
      .push_e(parsed_e),
      .push_start(parsed_start),
      .push_budget(parsed_budget),
      .push_occasion(parsed_occasion),
      .push_rnti_count(parsed_rnti_count),
      .push_llr_offset(parsed_llr_offset),
      .push_first_cce(parsed_first_cce),
      .push_al_log2(parsed_al_log2),
      .push_duration(parsed_duration),
      .push_interleaved(parsed_interleaved),
      .push_coreset_cces(parsed_coreset_cces),
      .push_bundle(parsed_bundle),
      .push_il_size(parsed_il_size),
      .push_shift(parsed_shift),
      .push_c_init(parsed_c_init),
      .push_rnti(parsed_rnti),
      .pending(pending),
      .key_re(key_re),
      .key_bad(key_bad),
      .key_mode(key_mode),
      .key_a(key_a),
      .key_e(key_e),
      .key_pdcch(key_pdcch),
      .key_duration(key_duration),
      .key_al_log2(key_al_log2),
      .key_interleaved(key_interleaved),
      .key_first_cce(key_first_cce),
      .key_llr_offset(key_llr_offset),
      .key_coreset_cces(key_coreset_cces),
      .key_bundle(key_bundle),
      .key_il_size(key_il_size),
      .key_shift(key_shift),
      .lat_we(lat_we),
      .lat_refuse(lat_refuse),
      .lat_status(lat_status),
      .lat_n_log(lat_n_log),
      .lat_k(lat_k),
      .lat_crc_len(lat_crc_len),
      .lat_t_rr(lat_t_rr),
      .lat_t_load(lat_t_load),
      .lat_t_exec(lat_t_exec),
      .lat_t_sum(lat_t_sum),
      .lat_extent(lat_extent),
      .head_available(head_available),
      .head_re(head_re),
      .pop(pop),
      .head_tag(head_tag),
      .head_mode(head_mode),
      .head_last_of_occasion(head_last_of_occasion),
      .head_descramble(head_descramble),
      .head_pdcch(head_pdcch),
      .head_a(head_a),
      .head_e(head_e),
      .head_start(head_start),
      .head_budget(head_budget),
      .head_occasion(head_occasion),
      .head_rnti_count(head_rnti_count),
      .head_llr_offset(head_llr_offset),
      .head_first_cce(head_first_cce),
      .head_al_log2(head_al_log2),
      .head_duration(head_duration),
      .head_interleaved(head_interleaved),
      .head_coreset_cces(head_coreset_cces),
      .head_bundle(head_bundle),
      .head_il_size(head_il_size),
      .head_shift(head_shift),
      .head_c_init(head_c_init),
      .head_rnti(head_rnti),
      .head_refuse(head_refuse),
      .head_status(head_status),
      .head_n_log(head_n_log),
      .head_k(head_k),
      .head_crc_len(head_crc_len),
      .head_t_rr(head_t_rr),
      .head_t_load(head_t_load),
      .head_t_exec(head_t_exec),
      .head_t_sum(head_t_sum),
      .head_extent(head_extent)
  );

  fsl_sched_latency #(
      .DEC_N_MAX(DEC_N_MAX),
      .UPLINK(DEC_UPLINK)
  ) u_latency (
      .clk(clk),
      .rst(rst),
      .pending(pending),
      .key_re(key_re),
      .key_bad(key_bad),
      .key_mode(key_mode),
      .key_a(key_a),
      .key_e(key_e),
      .key_pdcch(key_pdcch),
      .key_duration(key_duration),
      .key_al_log2(key_al_log2),
      .key_interleaved(key_interleaved),
      .key_first_cce(key_first_cce),
      .key_llr_offset(key_llr_offset),
      .key_coreset_cces(key_coreset_cces),
      .key_bundle(key_bundle),
      .key_il_size(key_il_size),
      .key_shift(key_shift),
      .lat_we(lat_we),
      .lat_refuse(lat_refuse),
      .lat_status(lat_status),
      .lat_n_log(lat_n_log),
      .lat_k(lat_k),
      .lat_crc_len(lat_crc_len),
      .lat_t_rr(lat_t_rr),
      .lat_t_load(lat_t_load),
      .lat_t_exec(lat_t_exec),
      .lat_t_sum(lat_t_sum),
      .lat_extent(lat_extent)
  );

  // head fields beyond the admission arithmetic, held from the decision to the load start push
  reg head_loading_reg;
  reg [15:0] hold_tag_reg;
  reg [`FSL_MODE_W-1:0] hold_mode_reg;
  reg hold_last_of_occasion_reg;
  reg hold_descramble_reg;
  reg hold_pdcch_reg;
  reg [`FSL_A_W-1:0] hold_a_reg;
  reg [`FSL_E_W-1:0] hold_e_reg;
  reg [31:0] hold_start_reg;
  reg [15:0] hold_occasion_reg;
  reg [2:0] hold_rnti_count_reg;
  reg [13:0] hold_llr_offset_reg;
  reg [7:0] hold_first_cce_reg;
  reg [2:0] hold_al_log2_reg;
  reg [1:0] hold_duration_reg;
  reg hold_interleaved_reg;
  reg [7:0] hold_coreset_cces_reg;
  reg [1:0] hold_bundle_reg;
  reg [1:0] hold_il_size_reg;
  reg [8:0] hold_shift_reg;
  reg [30:0] hold_c_init_reg;
  reg [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] hold_rnti_reg;
  reg [`FSL_N_LOG_W-1:0] hold_n_log_reg;
  reg [`FSL_K_W-1:0] hold_k_reg;
  reg [4:0] hold_crc_len_reg;
  reg [14:0] hold_extent_reg;

  reg [15:0] job_tag_reg;
  reg [`FSL_MODE_W-1:0] job_mode_reg;
  reg job_last_of_occasion_reg;
  reg job_descramble_reg;
  reg job_pdcch_reg;
  reg [`FSL_A_W-1:0] job_a_reg;
  reg [`FSL_E_W-1:0] job_e_reg;
  reg [31:0] job_start_reg;
  reg [15:0] job_occasion_reg;
  reg [2:0] job_rnti_count_reg;
  reg [13:0] job_llr_offset_reg;
  reg [7:0] job_first_cce_reg;
  reg [2:0] job_al_log2_reg;
  reg [1:0] job_duration_reg;
  reg job_interleaved_reg;
  reg [7:0] job_coreset_cces_reg;
  reg [1:0] job_bundle_reg;
  reg [1:0] job_il_size_reg;
  reg [8:0] job_shift_reg;
  reg [30:0] job_c_init_reg;
  reg [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] job_rnti_reg;
  reg [`FSL_N_LOG_W-1:0] job_n_log_reg;
  reg [`FSL_K_W-1:0] job_k_reg;
  reg [4:0] job_crc_len_reg;
  reg [14:0] job_extent_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_loading_reg <= 1'b0;
    end else begin
      head_loading_reg <= head_re;
    end
    if (head_loading_reg) begin
      hold_tag_reg <= head_tag;
      hold_mode_reg <= head_mode;
      hold_last_of_occasion_reg <= head_last_of_occasion;
      hold_descramble_reg <= head_descramble;
      hold_pdcch_reg <= head_pdcch;
      hold_a_reg <= head_a;
      hold_e_reg <= head_e;
      hold_start_reg <= head_start;
      hold_occasion_reg <= head_occasion;
      hold_rnti_count_reg <= head_rnti_count;
      hold_llr_offset_reg <= head_llr_offset;
      hold_first_cce_reg <= head_first_cce;
      hold_al_log2_reg <= head_al_log2;
      hold_duration_reg <= head_duration;
      hold_interleaved_reg <= head_interleaved;
      hold_coreset_cces_reg <= head_coreset_cces;
      hold_bundle_reg <= head_bundle;
      hold_il_size_reg <= head_il_size;
      hold_shift_reg <= head_shift;
      hold_c_init_reg <= head_c_init;
      hold_rnti_reg <= head_rnti;
      hold_n_log_reg <= head_n_log;
      hold_k_reg <= head_k;
      hold_crc_len_reg <= head_crc_len;
      hold_extent_reg <= head_extent;
    end
    if (pop) begin
      job_tag_reg <= hold_tag_reg;
      job_mode_reg <= hold_mode_reg;
      job_last_of_occasion_reg <= hold_last_of_occasion_reg;
      job_descramble_reg <= hold_descramble_reg;
      job_pdcch_reg <= hold_pdcch_reg;
      job_a_reg <= hold_a_reg;
      job_e_reg <= hold_e_reg;
      job_start_reg <= hold_start_reg;
      job_occasion_reg <= hold_occasion_reg;
      job_rnti_count_reg <= hold_rnti_count_reg;
      job_llr_offset_reg <= hold_llr_offset_reg;
      job_first_cce_reg <= hold_first_cce_reg;
      job_al_log2_reg <= hold_al_log2_reg;
      job_duration_reg <= hold_duration_reg;
      job_interleaved_reg <= hold_interleaved_reg;
      job_coreset_cces_reg <= hold_coreset_cces_reg;
      job_bundle_reg <= hold_bundle_reg;
      job_il_size_reg <= hold_il_size_reg;
      job_shift_reg <= hold_shift_reg;
      job_c_init_reg <= hold_c_init_reg;
      job_rnti_reg <= hold_rnti_reg;
      job_n_log_reg <= hold_n_log_reg;
      job_k_reg <= hold_k_reg;
      job_crc_len_reg <= hold_crc_len_reg;
      job_extent_reg <= hold_extent_reg;
    end
  end

  // decisions
  wire out_valid;
  wire out_admit;
  wire [`FSL_STATUS_W-1:0] out_status;
  wire [ENGINE_W-1:0] out_engine;
  wire [CYCLE_W-1:0] out_tick;
  wire [CYCLE_W-1:0] out_done;
  wire commit;
  wire commit_reserve;
  wire [ENGINE_W-1:0] commit_engine;
  wire [CYCLE_W-1:0] commit_load_start;
  wire [CYCLE_W-1:0] commit_rr_free;
  wire [CYCLE_W-1:0] commit_dec_start;
  wire [CYCLE_W-1:0] commit_done;
  wire [CYCLE_W-1:0] commit_tick;

  fsl_sched_admit #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W (CYCLE_W),
      .N_STROBE(N_STROBE),
      .C_SCH   (C_SCH)
  ) u_admit (
      .clk(clk),
      .rst(rst),
      .cycle(now),
      .cycle_plus_adm(cycle_plus_adm),
      .cycle_plus_sch(cycle_plus_sch),
      .latest_seen(latest_seen),
      .latest_cycle(latest_cycle),
      .latest_slot(latest_slot),
      .strobe_enter(symbol_strobe),
      .strobe_enter_slot(slot_time),
      .kept_valid(kept_valid),
      .kept_held(kept_held),
      .kept_cycle(kept_cycle),
      .kept_cycle_adm(kept_cycle_adm),
      .kept_slot(kept_slot),
      .head_available(head_available),
      .head_re(head_re),
      .pop(pop),
      .head_start(head_start),
      .head_budget(head_budget),
      .head_refuse(head_refuse),
      .head_status(head_status),
      .head_t_rr(head_t_rr),
      .head_t_load(head_t_load),
      .head_t_exec(head_t_exec),
      .head_t_sum(head_t_sum),
      .out_valid(out_valid),
      .out_admit(out_admit),
      .out_status(out_status),
      .out_engine(out_engine),
      .out_tick(out_tick),
      .out_done(out_done),
      .commit(commit),
      .commit_reserve(commit_reserve),
      .commit_engine(commit_engine),
      .commit_load_start(commit_load_start),
      .commit_rr_free(commit_rr_free),
      .commit_dec_start(commit_dec_start),
      .commit_done(commit_done),
      .commit_tick(commit_tick)
  );

  always @(posedge clk) begin
    if (rst) begin
      dec_queue_pop <= 1'b0;
    end else begin
      dec_queue_pop <= pop;
    end
  end

  // watermark move by a decided last job of its occasion
  assign occ_release_valid = out_valid && job_last_of_occasion_reg
      && (out_status != `FSL_STATUS_BAD_DESCRIPTOR);
  assign occ_release_seq = job_occasion_reg;

  // load starts
  wire [ENGINES-1:0] track_push;
  wire [CYCLE_W-1:0] track_dec_start;
  wire [CYCLE_W-1:0] track_done;
  wire [CYCLE_W-1:0] track_tick;
  wire [15:0] track_tag;
  wire [31:0] track_start;
  wire [`FSL_STATUS_W-1:0] track_cancel;

  fsl_sched_launch #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W (CYCLE_W),
      .DEPTH   (QUEUE_DEPTH)
  ) u_launch (
      .clk(clk),
      .rst(rst),
      .cycle(now),
      .admit(commit),
      .reserve(commit_reserve),
      .admit_engine(commit_engine),
      .admit_load_start(commit_load_start),
      .admit_rr_free(commit_rr_free),
      .admit_dec_start(commit_dec_start),
      .admit_done(commit_done),
      .admit_tick(commit_tick),
      .admit_tag(job_tag_reg),
      .admit_start(job_start_reg),
      .admit_occasion(job_occasion_reg),
      .admit_extent(job_extent_reg),
      .admit_mode(job_mode_reg),
      .admit_n_log(job_n_log_reg),
      .admit_a(job_a_reg),
      .admit_k(job_k_reg),
      .admit_e(job_e_reg),
      .admit_crc_len(job_crc_len_reg),
      .admit_rnti(job_rnti_reg),
      .admit_rnti_count(job_rnti_count_reg),
      .admit_descramble(job_descramble_reg),
      .admit_c_init(job_c_init_reg),
      .admit_pdcch(job_pdcch_reg),
      .admit_llr_offset(job_llr_offset_reg),
      .admit_first_cce(job_first_cce_reg),
      .admit_al_log2(job_al_log2_reg),
      .admit_duration(job_duration_reg),
      .admit_interleaved(job_interleaved_reg),
      .admit_coreset_cces(job_coreset_cces_reg),
      .admit_bundle(job_bundle_reg),
      .admit_il_size(job_il_size_reg),
      .admit_shift(job_shift_reg),
      .occ_query_seq(occ_query_seq),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(occ_query_buffer),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(occ_need_seq0),
      .occ_need_seq1(occ_need_seq1),
      .occ_need_seq2(occ_need_seq2),
      .occ_need(occ_need),
      .load_start(eng_load_start),
      .load_mode(load_mode),
      .load_n_log(load_n_log),
      .load_a(load_a),
      .load_k(load_k),
      .load_e(load_e),
      .load_crc_len(load_crc_len),
      .load_rnti(load_rnti),
      .load_rnti_count(load_rnti_count),
      .rr_start(rr_start),
      .rr_engine(rr_engine),
      .rr_buffer(rr_buffer),
      .rr_descramble(rr_descramble),
      .rr_c_init(rr_c_init),
      .rr_pdcch(rr_pdcch),
      .rr_llr_offset(rr_llr_offset),
      .rr_first_cce(rr_first_cce),
      .rr_al_log2(rr_al_log2),
      .rr_duration(rr_duration),
      .rr_interleaved(rr_interleaved),
      .rr_coreset_cces(rr_coreset_cces),
      .rr_bundle(rr_bundle),
      .rr_il_size(rr_il_size),
      .rr_shift(rr_shift),
      .late_leave(late_leave),
      .track_push(track_push),
      .track_dec_start(track_dec_start),
      .track_done(track_done),
      .track_tick(track_tick),
      .track_tag(track_tag),
      .track_start(track_start),
      .track_cancel(track_cancel)
  );

  // engine trackers, the refusal record and the encoder's records
  localparam DEC_SOURCES = ENGINES + 1;
  localparam SOURCES = DEC_SOURCES + ENC_SOURCES;

  wire [SOURCES-1:0] src_valid;
  wire [SOURCES*`FSL_STATUS_W-1:0] src_status;
  wire [SOURCES-1:0] src_crc_ok;
  wire [SOURCES*`FSL_RNTI_IDX_W-1:0] src_rnti_index;
  wire [SOURCES*2-1:0] src_engine;
  wire [SOURCES*16-1:0] src_tag;
  wire [SOURCES*`FSL_PM_W-1:0] src_metric;
  wire [SOURCES*32-1:0] src_tick_slot;
  wire [SOURCES*32-1:0] src_predicted;
  wire [SOURCES*32-1:0] src_observed;
  wire [SOURCES*32-1:0] src_done_slot;
  wire [SOURCES*32-1:0] src_start_offset;
  wire [SOURCES*`FSL_A_MAX-1:0] src_payload;
  wire [SOURCES-1:0] src_hold;
  wire [ENGINES-1:0] timing_error;
  wire deadline = (out_status == `FSL_STATUS_DEADLINE);

  // LATE records of jobs that reserved time
  reg out_reserve_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_reserve_reg <= 1'b0;
    end else begin
      out_reserve_reg <= commit_reserve;
    end
  end

  assign src_hold[0] = out_reserve_reg;
  assign src_hold[SOURCES-1:1] = {(SOURCES - 1) {1'b0}};

  assign src_valid[0] = out_valid && !out_admit;
  assign src_status[0+:`FSL_STATUS_W] = out_status;
  assign src_crc_ok[0] = 1'b0;
  assign src_rnti_index[0+:`FSL_RNTI_IDX_W] = {`FSL_RNTI_IDX_W{1'b0}};
  assign src_engine[0+:2] = deadline ? {{(2 - ENGINE_W) {1'b0}}, out_engine} : 2'd0;
  assign src_tag[0+:16] = job_tag_reg;
  assign src_metric[0+:`FSL_PM_W] = {`FSL_PM_W{1'b0}};
  assign src_tick_slot[0+:32] = job_start_reg;
  assign refused_predicted = out_done - out_tick;
  assign src_predicted[0+:32] = deadline ? refused_padded : 32'd0;
  assign src_observed[0+:32] = 32'd0;
  assign src_done_slot[0+:32] = latest_slot;
  assign src_payload[0+:`FSL_A_MAX] = {`FSL_A_MAX{1'b0}};
  assign src_start_offset[0+:32*DEC_SOURCES] = {(32 * DEC_SOURCES) {1'b0}};

  assign src_valid[DEC_SOURCES+:ENC_SOURCES] = enc_rec_valid;
  assign src_status[`FSL_STATUS_W*DEC_SOURCES+:`FSL_STATUS_W*ENC_SOURCES] = enc_rec_status;
  assign src_crc_ok[DEC_SOURCES+:ENC_SOURCES] = {ENC_SOURCES{1'b0}};
  assign src_rnti_index[`FSL_RNTI_IDX_W*DEC_SOURCES+:`FSL_RNTI_IDX_W*ENC_SOURCES] =
      {(`FSL_RNTI_IDX_W * ENC_SOURCES) {1'b0}};
  assign src_engine[2*DEC_SOURCES+:2*ENC_SOURCES] = {(2 * ENC_SOURCES) {1'b0}};
  assign src_tag[16*DEC_SOURCES+:16*ENC_SOURCES] = enc_rec_tag;
  assign src_metric[`FSL_PM_W*DEC_SOURCES+:`FSL_PM_W*ENC_SOURCES] =
      {(`FSL_PM_W * ENC_SOURCES) {1'b0}};
  assign src_tick_slot[32*DEC_SOURCES+:32*ENC_SOURCES] = enc_rec_tick_slot;
  assign src_predicted[32*DEC_SOURCES+:32*ENC_SOURCES] = {(32 * ENC_SOURCES) {1'b0}};
  assign src_observed[32*DEC_SOURCES+:32*ENC_SOURCES] = enc_rec_observed;
  // A done record comes a cycle after its last beat, so its slot is the held one, which
  // counts a strobe on the beat's cycle and not one on the record's.
  assign src_done_slot[32*DEC_SOURCES+:32*ENC_SOURCES] = {
    strobe_slot, {(ENC_SOURCES - 1) {latest_slot}}
  };
  assign src_start_offset[32*DEC_SOURCES+:32*ENC_SOURCES] = enc_rec_start_offset;
  assign src_payload[`FSL_A_MAX*DEC_SOURCES+:`FSL_A_MAX*ENC_SOURCES] =
      {(`FSL_A_MAX * ENC_SOURCES) {1'b0}};

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_engine
      localparam [1:0] UNIT_INDEX = unit;
      fsl_sched_engine #(
          .CYCLE_W(CYCLE_W)
      ) u_engine (
          .clk(clk),
          .rst(rst),
          .cycle(now),
          .latest_slot(latest_slot),
          .push(track_push[unit]),
          .push_dec_start(track_dec_start),
          .push_done(track_done),
          .push_tick(track_tick),
          .push_tag(track_tag),
          .push_start(track_start),
          .push_cancel(track_cancel),
          .dec_start(eng_dec_start[unit]),
          .done(eng_done[unit]),
          .done_status(eng_done_status[`FSL_STATUS_W*unit+:`FSL_STATUS_W]),
          .done_payload(eng_done_payload[`FSL_A_MAX*unit+:`FSL_A_MAX]),
          .done_metric(eng_done_metric[`FSL_PM_W*unit+:`FSL_PM_W]),
          .done_rnti_index(eng_done_rnti_index[`FSL_RNTI_IDX_W*unit+:`FSL_RNTI_IDX_W]),
          .rec_valid(src_valid[unit+1]),
          .rec_status(src_status[`FSL_STATUS_W*(unit+1)+:`FSL_STATUS_W]),
          .rec_crc_ok(src_crc_ok[unit+1]),
          .rec_rnti_index(src_rnti_index[`FSL_RNTI_IDX_W*(unit+1)+:`FSL_RNTI_IDX_W]),
          .rec_tag(src_tag[16*(unit+1)+:16]),
          .rec_metric(src_metric[`FSL_PM_W*(unit+1)+:`FSL_PM_W]),
          .rec_tick_slot(src_tick_slot[32*(unit+1)+:32]),
          .rec_predicted(src_predicted[32*(unit+1)+:32]),
          .rec_observed(src_observed[32*(unit+1)+:32]),
          .rec_done_slot(src_done_slot[32*(unit+1)+:32]),
          .rec_payload(src_payload[`FSL_A_MAX*(unit+1)+:`FSL_A_MAX]),
          .timing_error(timing_error[unit])
      );
      assign src_engine[2*(unit+1)+:2] = UNIT_INDEX;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      err_timing <= 1'b0;
    end else begin
      err_timing <= |timing_error;
    end
  end

  fsl_sched_record #(
      .ENGINES(ENGINES),
      .ENC_SOURCES(ENC_SOURCES)
  ) u_record (
      .clk(clk),
      .rst(rst),
      .src_valid(src_valid),
      .src_status(src_status),
      .src_crc_ok(src_crc_ok),
      .src_rnti_index(src_rnti_index),
      .src_engine(src_engine),
      .src_tag(src_tag),
      .src_metric(src_metric),
      .src_tick_slot(src_tick_slot),
      .src_predicted(src_predicted),
      .src_observed(src_observed),
      .src_done_slot(src_done_slot),
      .src_start_offset(src_start_offset),
      .src_payload(src_payload),
      .src_hold(src_hold),
      .rec_valid(dec_rec_valid),
      .rec_data(dec_rec_data),
      .rec_hold(dec_rec_hold)
  );

endmodule
