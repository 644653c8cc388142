`include "fsl_defs.vh"

module fsl_sched_formal #(
    parameter int ENGINES = 2,
    parameter int ENGINE_W = 1,
    parameter int CYCLE_W = 16,
    parameter bit COVERS = 1
) (
    input logic clk,
    input logic rst,
    input logic symbol_strobe,
    input logic dec_desc_valid,
    input logic [351:0] dec_desc_data,
    input logic occ_query_held,
    input logic occ_query_buffer,
    input logic occ_query_complete,
    input logic occ_query_bad,
    input logic [14:0] occ_query_length,
    input logic [15:0] occ_need_seq0,
    input logic [15:0] occ_need_seq1,
    input logic [15:0] occ_need_seq2,
    input logic [ENGINES-1:0] found,
    input logic [ENGINES-1:0][28:0] first_instr,
    input logic [ENGINES-1:0][`FSL_INSTR_W-1:0] sch_rdata,

    // read by the latency stand-in
    input logic latency_go,
    input logic latency_refuse,
    input logic [5:0] latency_t_rr,
    input logic [5:0] latency_t_more,
    input logic [14:0] latency_extent
);

  `include "fsl_cost.svh"

  localparam int SCH_AW = 9;

  // T_core of each configuration class, free but fixed
  logic [3:0][15:0] t_core_class;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) t_core_class[c] <= t_core_class[c];
  end

  always_comb begin
    for (int c = 0; c < 4; c++) assume (t_core_class[c] < 16'd1024);
  end

  // timer: strobes on free cycles, each carrying the cycle count as slot_time,
  // so the tick of a job is the cycle equal to its START
  logic [CYCLE_W-1:0] now;

  always_ff @(posedge clk) begin
    if (rst) now <= '0;
    else now <= now + 1'b1;
  end

  wire [31:0] slot_time = 32'(now);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire checking = started && !rst;

  // descriptors: decode opcode, UCI with CRC6 at N = 32, no PDCCH candidate,
  // at most one every four cycles, START in submission order
  wire [7:0] desc_a = dec_desc_data[39:32];
  wire [13:0] desc_e = dec_desc_data[53:40];
  wire [31:0] desc_start = dec_desc_data[95:64];
  wire [29:0] desc_budget = dec_desc_data[125:96];
  wire [13:0] desc_llr_offset = dec_desc_data[173:160];

  logic [2:0] desc_gap;
  logic [31:0] last_start;
  logic any_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_gap <= '0;
      any_start <= 1'b0;
    end else if (dec_desc_valid) begin
      desc_gap <= 3'd3;
      any_start <= 1'b1;
      last_start <= desc_start;
    end else if (desc_gap != 3'd0) begin
      desc_gap <= desc_gap - 3'd1;
    end
  end

  always_comb begin
    if (!started) assume (rst);
    if (dec_desc_valid) begin
      assume (desc_gap == 3'd0);
      assume (dec_desc_data[7:0] == 8'h01);
      assume (dec_desc_data[9:8] == `FSL_MODE_UCI);
      assume (!dec_desc_data[12]);
      assume (desc_a >= 8'd12 && desc_a <= 8'd19);
      assume (desc_e >= 14'(desc_a) + 14'd9 && desc_e <= 14'd32);
      assume (desc_llr_offset <= 14'd16000);
      assume (desc_budget < 30'(1 << (CYCLE_W - 2)));
      assume (!any_start || desc_start >= last_start);
      // fields that only steer rate recovery and the read-out are zero
      assume (dec_desc_data[351:128] == '0 && dec_desc_data[15:10] == '0 &&
              dec_desc_data[63:54] == '0);
    end
    if (latency_go) assume (latency_t_rr != 6'd0);
  end

  logic [ENGINES-1:0] eng_load_start;
  logic [ENGINES-1:0] eng_dec_start;
  logic [ENGINES-1:0] eng_done;
  logic [`FSL_MODE_W-1:0] load_mode;
  logic [`FSL_N_LOG_W-1:0] load_n_log;
  logic [`FSL_A_W-1:0] load_a;
  logic [`FSL_K_W-1:0] load_k;
  logic [`FSL_E_W-1:0] load_e;
  logic err_timing;
  logic dec_rec_valid;
  logic [511:0] dec_rec_data;
  logic [ENGINES*`FSL_STATUS_W-1:0] done_status;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      done_status[e*`FSL_STATUS_W+:`FSL_STATUS_W] = found[e] ? `FSL_STATUS_FOUND : `FSL_STATUS_NOT_FOUND;
    end
  end

  // the encoder sends no records, so the merge carries decode records only
  fsl_sched #(
      .ENGINES(ENGINES),
      .DEC_N_MAX(1024),
      .DEC_UPLINK(1),
      .ENGINE_W(ENGINE_W),
      .CYCLE_W(CYCLE_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .slot_time(slot_time),
      .symbol_strobe(symbol_strobe),
      .cycle(),
      .strobe_seen(),
      .strobe_cycle(),
      .strobe_slot(),
      .err_timing(err_timing),
      .dec_queue_pop(),
      .dec_desc_valid(dec_desc_valid),
      .dec_desc_data(dec_desc_data),
      .dec_rec_valid(dec_rec_valid),
      .dec_rec_data(dec_rec_data),
      .enc_rec_valid('0),
      .enc_rec_status('0),
      .enc_rec_tag('0),
      .enc_rec_tick_slot('0),
      .enc_rec_observed('0),
      .enc_rec_start_offset('0),
      .occ_query_seq(),
      .occ_query_held(occ_query_held),
      .occ_query_buffer(occ_query_buffer),
      .occ_query_complete(occ_query_complete),
      .occ_query_bad(occ_query_bad),
      .occ_query_length(occ_query_length),
      .occ_need_seq0(occ_need_seq0),
      .occ_need_seq1(occ_need_seq1),
      .occ_need_seq2(occ_need_seq2),
      .occ_need(),
      .occ_release_valid(),
      .occ_release_seq(),
      .eng_load_start(eng_load_start),
      .load_mode(load_mode),
      .load_n_log(load_n_log),
      .load_a(load_a),
      .load_k(load_k),
      .load_e(load_e),
      .load_crc_len(),
      .load_rnti(),
      .load_rnti_count(),
      .eng_dec_start(eng_dec_start),
      .eng_done(eng_done),
      .eng_done_status(done_status),
      .eng_done_payload('0),
      .eng_done_metric('0),
      .eng_done_rnti_index('0),
      .rr_start(),
      .rr_engine(),
      .rr_buffer(),
      .rr_descramble(),
      .rr_c_init(),
      .rr_pdcch(),
      .rr_llr_offset(),
      .rr_first_cce(),
      .rr_al_log2(),
      .rr_duration(),
      .rr_interleaved(),
      .rr_coreset_cces(),
      .rr_bundle(),
      .rr_il_size(),
      .rr_shift()
  );

  // record fields
  wire [3:0] rec_status = dec_rec_data[3:0];
  wire [1:0] rec_engine = dec_rec_data[9:8];
  wire [31:0] rec_tick_slot = dec_rec_data[95:64];
  wire [31:0] rec_predicted = dec_rec_data[127:96];
  wire [31:0] rec_observed = dec_rec_data[159:128];
  wire rec_from_engine = dec_rec_valid && (rec_status == `FSL_STATUS_FOUND ||
      rec_status == `FSL_STATUS_NOT_FOUND || rec_status == `FSL_STATUS_INPUT_MISSING ||
      rec_status == `FSL_STATUS_INPUT_ERROR);

  // engines: the sequencer of fsl_dec with its datapath cut. the engine takes
  // the job's N and K at load start and makes them active at dec_start, and its
  // schedule is a free legal one whose T_core is that of the job's class
  localparam int FIFO_DEPTH = 8;

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit++) begin : g_engine
      logic [`FSL_N_LOG_W-1:0] shadow_n_log;
      logic [`FSL_K_W-1:0] shadow_k;
      logic [1:0] shadow_class;
      logic [`FSL_N_LOG_W-1:0] active_n_log;
      logic [`FSL_K_W-1:0] active_k;
      logic [1:0] active_class;
      logic busy;
      logic sch_rd_en;
      logic [SCH_AW-1:0] sch_rd_addr;

      always_ff @(posedge clk) begin
        if (rst) begin
          shadow_n_log <= '0;
          shadow_k <= '0;
          shadow_class <= '0;
          active_n_log <= '0;
          active_k <= '0;
          active_class <= '0;
        end else begin
          if (eng_load_start[unit]) begin
            shadow_n_log <= load_n_log;
            shadow_k <= load_k;
            shadow_class <= {load_a[0], load_e[0]};
          end
          if (eng_dec_start[unit]) begin
            active_n_log <= shadow_n_log;
            active_k <= shadow_k;
            active_class <= shadow_class;
          end
        end
      end

      fsl_dec_seq #(
          .SCH_AW(SCH_AW),
          .SRAM_AW(1),
          .LM_AW(2),
          .CH_WORD_AW(1)
      ) u_seq (
          .clk(clk),
          .rst(rst),
          .dec_start(eng_dec_start[unit]),
          .first_instr(first_instr[unit]),
          .n_log(active_n_log),
          .start_n_log(shadow_n_log),
          .k(active_k),
          .sch_rd_en(sch_rd_en),
          .sch_rd_addr(sch_rd_addr),
          .sch_rdata(sch_rdata[unit]),
          .op(),
          .stage(),
          .leaf(),
          .ltype(),
          .cidx(),
          .ch_rd_en(),
          .ch_rd_word(),
          .fg_load_reg(),
          .fg_load_upper(),
          .fg_load_lower(),
          .fg_compute(),
          .fg_use_chan(),
          .fg_done(),
          .beta_load(),
          .beta_beat(),
          .sram_ce(),
          .sram_we(),
          .sram_addr(),
          .node_load(),
          .pen_issue(),
          .upd_issue(),
          .x_init_zero(),
          .x_init_node(),
          .x_set_pc(),
          .combine(),
          .commit(),
          .u_compute(),
          .fold_next(),
          .fold_issue(),
          .fold_beat(),
          .lm_rd_en(),
          .lm_rd_word(),
          .readout_start(),
          .done(eng_done[unit]),
          .busy(busy)
      );

      logic end_now;
      logic [15:0] t_core_now;

      fsl_schedule_legal #(
          .SCH_AW(SCH_AW)
      ) u_legal (
          .clk(clk),
          .rst(rst),
          .dec_start(eng_dec_start[unit]),
          .start_n_log(shadow_n_log),
          .first_instr(first_instr[unit]),
          .sch_rd_en(sch_rd_en),
          .sch_rd_addr(sch_rd_addr),
          .sch_rdata(sch_rdata[unit]),
          .word_valid(),
          .word(),
          .end_now(end_now),
          .t_core_now(t_core_now),
          .end_held(),
          .t_core_held(),
          .fetch_in_order()
      );

      // the engine's schedule costs what the scheduler was told
      wire [1:0] class_now = eng_dec_start[unit] ? shadow_class : active_class;

      always_comb begin
        // the running sum only grows, so a class below it can never be met; this
        // keeps a trace cut before END from giving its job a T_core no
        // schedule has
        if (checking && (busy || eng_dec_start[unit])) assume (t_core_now <= t_core_class[class_now]);
        if (checking && end_now) assume (t_core_now == t_core_class[class_now]);
      end

      // closed form from dec_start: done after T_core + T_out
      logic [15:0] since;
      wire [15:0] t_out = 16'd6 + 16'(active_k[7:3]) + 16'(active_k[2:0] != 3'd0);

      always_ff @(posedge clk) begin
        if (rst) since <= '0;
        else if (eng_dec_start[unit]) since <= 16'd1;
        else if (since != 16'hffff) since <= since + 16'd1;
      end

      // actual completion cycles, in order, until their records leave
      logic [FIFO_DEPTH-1:0][CYCLE_W-1:0] done_at;
      logic [3:0] done_count;
      wire record_here = rec_from_engine && (rec_engine == 2'(unit));

      always_ff @(posedge clk) begin
        if (rst) begin
          done_count <= '0;
        end else begin
          if (record_here) begin
            for (int i = 0; i < FIFO_DEPTH - 1; i++) done_at[i] <= done_at[i+1];
          end
          if (eng_done[unit]) done_at[done_count-4'(record_here)] <= now;
          done_count <= done_count + 4'(eng_done[unit]) - 4'(record_here);
        end
      end

      a_start_when_free : assert property (@(posedge clk)
          !checking || !eng_dec_start[unit] || !busy || eng_done[unit]);
      a_done_closed_form : assert property (@(posedge clk)
          !checking || !eng_done[unit] ||
          since == t_core_class[active_class] + t_out);
      a_fifo_room : assert property (@(posedge clk)
          !checking || !eng_done[unit] || done_count < 4'(FIFO_DEPTH));
      a_record_has_done : assert property (@(posedge clk)
          !checking || !record_here || done_count != 4'd0);
      a_observed : assert property (@(posedge clk)
          !checking || !record_here || done_count == 4'd0 ||
          rec_observed == 32'(done_at[0] - CYCLE_W'(rec_tick_slot)));

      always_comb begin
        if (COVERS && checking) begin
          c_record : cover (record_here && rec_status == `FSL_STATUS_FOUND);
        end
      end
    end
  endgenerate

  // every engine record is on its predicted cycle, and TIMING never rises
  a_predicted : assert property (@(posedge clk)
      !checking || !rec_from_engine || rec_predicted == rec_observed);
  a_no_timing : assert property (@(posedge clk) !checking || !err_timing);

  always_comb begin
    if (COVERS && checking) begin
      c_cancelled : cover (rec_from_engine && rec_status == `FSL_STATUS_INPUT_MISSING);
      c_refused : cover (dec_rec_valid && rec_status == `FSL_STATUS_DEADLINE);
    end
  end

endmodule
