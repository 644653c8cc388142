`include "fsl_defs.vh"

module fsl_enc #(
    parameter CYCLE_W = 32,
    parameter SLOTS   = 4,
    parameter JOBS    = 8
) (
    input wire clk,
    input wire rst,

    // descriptors and the queue credit
    input wire desc_valid,
    input wire [223:0] desc_data,
    output wire queue_pop,

    // timer, whose cycle bits above CYCLE_W are zero in tests that narrow the counter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] cycle,
    input wire [31:0] strobe_cycle,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] slot_time,
    input wire symbol_strobe,
    input wire strobe_seen,
    input wire [31:0] strobe_slot,

    // payload reads
    output wire pay_valid,
    output wire [58:0] pay_address,
    input wire pay_issue,
    input wire pay_beat,
    input wire pay_beat_error,
    input wire [127:0] pay_beat_data,

    // records: refusal, bus error, done
    output wire [2:0] rec_valid,
    output wire [3*`FSL_STATUS_W-1:0] rec_status,
    output wire [3*16-1:0] rec_tag,
    output wire [3*32-1:0] rec_tick_slot,
    output wire [3*32-1:0] rec_observed,
    output wire [3*32-1:0] rec_start_offset,

    output wire [63:0] m_axis_enc_tdata,
    output wire [15:0] m_axis_enc_tuser,
    output wire m_axis_enc_tlast,
    output wire m_axis_enc_tvalid,
    input wire m_axis_enc_tready
);

  localparam [7:0] OPCODE_ENCODE = 8'h02;
  localparam SLOT_W = $clog2(SLOTS);
  localparam SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam [SLOT_COUNT_W-1:0] SLOTS_FULL = SLOTS;
  localparam JOB_COUNT_W = $clog2(JOBS) + 1;
  localparam [JOB_COUNT_W-1:0] JOBS_FULL = JOBS;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_W = 16 + `FSL_MODE_W + `FSL_A_W + `FSL_E_W + 32 + 30 + 59 + 16 + 1;
  localparam SIDE_W = `FSL_E_W + 1 + 16;
  localparam DONE_W = 16 + 32 + CYCLE_W + 32;
  localparam ELAPSED_W = 33;
  localparam [`FSL_STATUS_W-1:0] STATUS_LATE = `FSL_STATUS_LATE;
  localparam [`FSL_STATUS_W-1:0] STATUS_BAD = `FSL_STATUS_BAD_DESCRIPTOR;

  // descriptor fields
  wire [7:0] opcode = desc_data[7:0];
  wire [`FSL_MODE_W-1:0] desc_mode = desc_data[9:8];
  wire [15:0] desc_tag = desc_data[31:16];
  wire [`FSL_A_W-1:0] desc_a = desc_data[32+:8];
  wire [`FSL_E_W-1:0] desc_e = desc_data[40+:14];
  wire [31:0] desc_start = desc_data[64+:32];
  wire [29:0] desc_latest = desc_data[96+:30];
  wire [63:0] desc_payload = desc_data[128+:64];
  wire [15:0] desc_rnti = desc_data[192+:16];

  // reserved descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] desc_reserved = {
    desc_data[223:208], desc_data[127:126], desc_data[63:54], desc_data[15:10]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // checks, the legal codes of fsl_construct's setup
  wire mode_dci = (desc_mode == `FSL_MODE_DCI);
  wire mode_bch = (desc_mode == `FSL_MODE_BCH);
  wire mode_uci = (desc_mode == `FSL_MODE_UCI);
  wire [4:0] crc_length = mode_uci ? ((desc_a <= 8'd19) ? 5'd6 : 5'd11) : 5'd24;
  wire [8:0] desc_k = {1'b0, desc_a} + {4'd0, crc_length};
  wire [8:0] desc_k_pc = desc_k + ((mode_uci && (desc_a <= 8'd19)) ? 9'd3 : 9'd0);
  wire a_legal = (mode_dci && (desc_a >= 8'd12) && (desc_a <= 8'd140))
      || (mode_bch && (desc_a == 8'd32)) || (mode_uci && (desc_a >= 8'd12));
  wire e_legal = (desc_e != 14'd0) && (desc_e <= `FSL_E_MAX) && ({5'd0, desc_k_pc} <= desc_e);
  wire desc_bad = (opcode != OPCODE_ENCODE) || (desc_mode == `FSL_MODE_RAW) || !a_legal || !e_legal
      || (desc_k > `FSL_K_MAX) || (desc_payload[4:0] != 5'd0);

  // job queue in ring order, entered on the cycle after the descriptor
  reg entry_valid_reg;
  reg [QUEUE_W-1:0] entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= desc_valid;
    end
    if (desc_valid) begin
      entry_reg <= {
        desc_bad,
        desc_tag,
        desc_mode,
        desc_a,
        desc_e,
        desc_start,
        desc_latest,
        desc_payload[63:5],
        desc_rnti
      };
    end
  end

  wire queue_valid;
  wire [QUEUE_W-1:0] queue_data;
  wire [QUEUE_W-1:0] queue_next_unused;

  // the queue credits in fsl_regs keep the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [4:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fsl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(entry_valid_reg),
      .s_ready(queue_ready),
      .s_data(entry_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data),
      .m_data_next(queue_next_unused),
      .count(queue_count)
  );

  // head job
  reg head_valid_reg;
  reg head_bad_reg;
  reg [15:0] head_tag_reg;
  reg [`FSL_MODE_W-1:0] head_mode_reg;
  reg [`FSL_A_W-1:0] head_a_reg;
  reg [`FSL_E_W-1:0] head_e_reg;
  reg [31:0] head_start_reg;
  reg [29:0] head_latest_reg;
  reg [58:0] head_address_reg;
  reg [15:0] head_rnti_reg;
  reg head_armed_reg;
  reg [CYCLE_W-1:0] head_tick_reg;
  reg [ELAPSED_W-1:0] head_elapsed_reg;

  wire head_leave;

  assign queue_pop = queue_valid && (!head_valid_reg || head_leave);

  // start tick: the latest strobe, counting one on this cycle
  wire [CYCLE_W-1:0] now = cycle[CYCLE_W-1:0];
  wire latest_seen = strobe_seen || symbol_strobe;
  wire [31:0] latest_slot = symbol_strobe ? slot_time : strobe_slot;
  wire [CYCLE_W-1:0] latest_cycle = symbol_strobe ? now : strobe_cycle[CYCLE_W-1:0];
  wire [31:0] slot_ahead = latest_slot - head_start_reg;
  wire on_tick = latest_seen && (slot_ahead == 32'd0);
  wire behind = latest_seen && (slot_ahead != 32'd0) && !slot_ahead[31];
  wire [CYCLE_W-1:0] since_tick = now - latest_cycle;

  // a start is the cycle after the issue, which must not pass tick + LATEST_START
  wire [ELAPSED_W-1:0] latest = {{(ELAPSED_W - 30) {1'b0}}, head_latest_reg};
  wire missed = head_armed_reg && (head_elapsed_reg > latest);
  wire in_time = head_armed_reg && (head_elapsed_reg < latest);

  // payload slots, in start order
  reg [SLOT_COUNT_W-1:0] slots_used_reg;
  wire [SLOT_COUNT_W-1:0] slots_used_next;

  wire refuse_bad = head_valid_reg && head_bad_reg;
  wire refuse_behind = head_valid_reg && !head_bad_reg && !head_armed_reg && behind;
  wire refuse_late = head_valid_reg && !head_bad_reg && missed;
  wire refuse = !rst && (refuse_bad || refuse_behind || refuse_late);

  assign pay_valid = !rst && head_valid_reg && !head_bad_reg && in_time
      && (slots_used_reg != SLOTS_FULL);
  assign pay_address = head_address_reg;
  assign head_leave = refuse || pay_issue;

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      head_armed_reg <= 1'b0;
    end else begin
      if (queue_pop) begin
        head_valid_reg <= 1'b1;
        head_armed_reg <= 1'b0;
      end else if (head_leave) begin
        head_valid_reg <= 1'b0;
        head_armed_reg <= 1'b0;
      end else if (head_valid_reg && !head_bad_reg && !head_armed_reg && on_tick) begin
        head_armed_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      {head_bad_reg, head_tag_reg, head_mode_reg, head_a_reg, head_e_reg, head_start_reg,
          head_latest_reg, head_address_reg, head_rnti_reg} <= queue_data;
    end
    if (!head_armed_reg) begin
      head_tick_reg <= latest_cycle;
      head_elapsed_reg <= {{(ELAPSED_W - CYCLE_W) {1'b0}}, since_tick} + 1'b1;
    end else if (!missed) begin
      head_elapsed_reg <= head_elapsed_reg + 1'b1;
    end
  end

  // refusal record
  assign rec_valid[0] = refuse;
  assign rec_status[0+:`FSL_STATUS_W] = refuse_bad ? STATUS_BAD : STATUS_LATE;
  assign rec_tag[0+:16] = head_tag_reg;
  assign rec_tick_slot[0+:32] = head_start_reg;
  assign rec_observed[0+:32] = 32'd0;
  assign rec_start_offset[0+:32] = 32'd0;

  // slot contents, with the start offset counted to the cycle after the issue
  wire [31:0] start_offset = head_elapsed_reg[31:0] + 1'b1;
  localparam RECORD_W = 16 + 32 + 32;
  localparam JOB_W = `FSL_MODE_W + `FSL_A_W + `FSL_E_W + 16 + CYCLE_W;

  reg [RECORD_W-1:0] slot_record_reg[0:SLOTS-1];
  reg [JOB_W-1:0] slot_job_reg[0:SLOTS-1];
  reg [`FSL_A_MAX-1:0] slot_payload_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_error_reg;
  reg [SLOTS-1:0] slot_full_reg;
  reg [SLOT_W-1:0] start_slot_reg;
  reg [SLOT_W-1:0] fill_slot_reg;
  reg fill_second_reg;
  reg [SLOT_W-1:0] send_slot_reg;

  always @(posedge clk) begin
    if (pay_issue) begin
      slot_record_reg[start_slot_reg] <= {head_tag_reg, head_start_reg, start_offset};
      slot_job_reg[start_slot_reg] <= {
        head_mode_reg, head_a_reg, head_e_reg, head_rnti_reg, head_tick_reg
      };
    end
    if (pay_beat) begin
      if (fill_second_reg) begin
        slot_payload_reg[fill_slot_reg][191:128] <= pay_beat_data[63:0];
      end else begin
        slot_payload_reg[fill_slot_reg][127:0] <= pay_beat_data;
      end
    end
  end

  // a payload read that returns an error ends the job on its last beat
  wire fill_error = slot_error_reg[fill_slot_reg] || pay_beat_error;
  wire fill_done = pay_beat && fill_second_reg;
  wire [RECORD_W-1:0] fill_record = slot_record_reg[fill_slot_reg];

  assign rec_valid[1] = fill_done && fill_error;
  assign rec_status[`FSL_STATUS_W+:`FSL_STATUS_W] = `FSL_STATUS_BUS_ERROR;
  assign rec_tag[16+:16] = fill_record[RECORD_W-1-:16];
  assign rec_tick_slot[32+:32] = fill_record[32+:32];
  assign rec_observed[32+:32] = 32'd0;
  assign rec_start_offset[32+:32] = fill_record[31:0];

  // jobs leave the slots in start order, to the front or, after an error, nowhere
  wire send_ready = slot_full_reg[send_slot_reg];
  wire send_error = slot_error_reg[send_slot_reg];
  wire [15:0] send_tag;
  wire [`FSL_MODE_W-1:0] send_mode;
  wire [`FSL_A_W-1:0] send_a;
  wire [`FSL_E_W-1:0] send_e;
  wire [15:0] send_rnti;
  wire [31:0] send_start;
  wire [CYCLE_W-1:0] send_tick;
  wire [31:0] send_offset;

  assign {send_tag, send_start, send_offset} = slot_record_reg[send_slot_reg];
  assign {send_mode, send_a, send_e, send_rnti, send_tick} = slot_job_reg[send_slot_reg];

  reg [JOB_COUNT_W-1:0] jobs_reg;
  wire front_valid;
  wire front_ready;
  wire front_take = front_valid && front_ready;
  wire send_drop = send_ready && send_error;
  wire send_leave = front_take || send_drop;
  wire job_finish;

  assign front_valid = send_ready && !send_error && (jobs_reg != JOBS_FULL);

  // payload bits beyond A are ignored
  reg [`FSL_A_MAX-1:0] send_payload;
  integer j;

  always @* begin
    for (j = 0; j < `FSL_A_MAX; j = j + 1) begin
      send_payload[j] = slot_payload_reg[send_slot_reg][j] && (j < send_a);
    end
  end

  assign slots_used_next = slots_used_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, pay_issue}
      - {{(SLOT_COUNT_W - 1) {1'b0}}, send_leave};

  always @(posedge clk) begin
    if (rst) begin
      slots_used_reg <= {SLOT_COUNT_W{1'b0}};
      slot_full_reg <= {SLOTS{1'b0}};
      slot_error_reg <= {SLOTS{1'b0}};
      start_slot_reg <= {SLOT_W{1'b0}};
      fill_slot_reg <= {SLOT_W{1'b0}};
      fill_second_reg <= 1'b0;
      send_slot_reg <= {SLOT_W{1'b0}};
      jobs_reg <= {JOB_COUNT_W{1'b0}};
    end else begin
      slots_used_reg <= slots_used_next;
      if (pay_issue) begin
        start_slot_reg <= start_slot_reg + 1'b1;
      end
      if (pay_beat) begin
        fill_second_reg <= !fill_second_reg;
        slot_error_reg[fill_slot_reg] <= fill_error;
      end
      if (fill_done) begin
        slot_full_reg[fill_slot_reg] <= 1'b1;
        fill_slot_reg <= fill_slot_reg + 1'b1;
      end
      if (send_leave) begin
        slot_full_reg[send_slot_reg] <= 1'b0;
        slot_error_reg[send_slot_reg] <= 1'b0;
        send_slot_reg <= send_slot_reg + 1'b1;
      end
      jobs_reg <= jobs_reg + {{(JOB_COUNT_W - 1) {1'b0}}, front_take}
          - {{(JOB_COUNT_W - 1) {1'b0}}, job_finish};
    end
  end

  // job information for the back end and for the done record, in job order
  wire side_pop;
  wire [SIDE_W-1:0] side_data;
  wire [DONE_W-1:0] done_data;
  wire [SIDE_W-1:0] side_next_unused;
  wire [DONE_W-1:0] done_next_unused;

  // The job count keeps both queues from filling. Their flags are read only by the
  // checker, which asserts that each pop finds an entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire done_valid;
  wire side_ready;
  wire side_valid;
  wire [JOB_COUNT_W-1:0] side_count;
  wire done_ready;
  wire [JOB_COUNT_W-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fsl_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(JOBS)
  ) u_side (
      .clk(clk),
      .rst(rst),
      .s_valid(front_take),
      .s_ready(side_ready),
      .s_data({send_e, send_mode == `FSL_MODE_UCI, send_tag}),
      .m_valid(side_valid),
      .m_ready(side_pop),
      .m_data(side_data),
      .m_data_next(side_next_unused),
      .count(side_count)
  );

  fsl_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(JOBS)
  ) u_done (
      .clk(clk),
      .rst(rst),
      .s_valid(front_take),
      .s_ready(done_ready),
      .s_data({send_tag, send_start, send_tick, send_offset}),
      .m_valid(done_valid),
      .m_ready(job_finish),
      .m_data(done_data),
      .m_data_next(done_next_unused),
      .count(done_count)
  );

  // front end
  wire cw_valid;
  wire cw_ready;
  wire [63:0] cw_data;
  wire cw_last;
  wire [`FSL_N_LOG_W-1:0] cw_n_log;
  wire [1:0] cw_kind;

  fsl_enc_front u_front (
      .clk(clk),
      .rst(rst),
      .job_valid(front_valid),
      .job_ready(front_ready),
      .job_mode(send_mode),
      .job_a(send_a),
      .job_e(send_e),
      .job_rnti(send_rnti),
      .job_payload(send_payload),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cw_n_log(cw_n_log),
      .cw_kind(cw_kind)
  );

  // back end and the stream
  fsl_enc_back u_back (
      .clk(clk),
      .rst(rst),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cw_n_log(cw_n_log),
      .cw_kind(cw_kind),
      .side_pop(side_pop),
      .side_e(side_data[SIDE_W-1-:`FSL_E_W]),
      .side_uci(side_data[16]),
      .side_tag(side_data[15:0]),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tuser(m_axis_enc_tuser),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .last_beat(job_finish)
  );

  // done record on the cycle after the last beat is accepted
  // OBSERVED counts to the handshake a cycle earlier, now - 1 - tick
  wire [15:0] done_tag;
  wire [31:0] done_start;
  wire [CYCLE_W-1:0] done_tick;
  wire [31:0] done_offset;
  wire [CYCLE_W-1:0] done_observed = now + ~done_tick;

  assign {done_tag, done_start, done_tick, done_offset} = done_data;

  assign rec_valid[2] = job_finish;
  assign rec_status[2*`FSL_STATUS_W+:`FSL_STATUS_W] = `FSL_STATUS_DONE;
  assign rec_tag[32+:16] = done_tag;
  assign rec_tick_slot[64+:32] = done_start;
  assign rec_observed[64+:32] = {{(32 - CYCLE_W) {1'b0}}, done_observed};
  assign rec_start_offset[64+:32] = done_offset;

endmodule
