`include "fsl_defs.vh"

module fsl_sched_launch #(
    parameter ENGINES  = 2,
    parameter ENGINE_W = 1,
    parameter CYCLE_W  = 32,
    parameter DEPTH    = 64
) (
    input clk,
    input rst,
    input [CYCLE_W-1:0] cycle,

    // admitted job or reservation, taking effect at the end of cycle d_k + 3
    input admit,
    input reserve,
    input [ENGINE_W-1:0] admit_engine,
    input [CYCLE_W-1:0] admit_load_start,
    input [CYCLE_W-1:0] admit_rr_free,
    input [CYCLE_W-1:0] admit_dec_start,
    input [CYCLE_W-1:0] admit_done,
    input [CYCLE_W-1:0] admit_tick,
    input [15:0] admit_tag,
    input [31:0] admit_start,
    input [15:0] admit_occasion,
    input [14:0] admit_extent,
    input [`FSL_MODE_W-1:0] admit_mode,
    input [`FSL_N_LOG_W-1:0] admit_n_log,
    input [`FSL_A_W-1:0] admit_a,
    input [`FSL_K_W-1:0] admit_k,
    input [`FSL_E_W-1:0] admit_e,
    input [4:0] admit_crc_len,
    input [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] admit_rnti,
    input [2:0] admit_rnti_count,
    input admit_descramble,
    input [30:0] admit_c_init,
    input admit_pdcch,
    input [13:0] admit_llr_offset,
    input [7:0] admit_first_cce,
    input [2:0] admit_al_log2,
    input [1:0] admit_duration,
    input admit_interleaved,
    input [7:0] admit_coreset_cces,
    input [1:0] admit_bundle,
    input [1:0] admit_il_size,
    input [8:0] admit_shift,

    // occasion state at load start
    output [15:0] occ_query_seq,
    input occ_query_held,
    input occ_query_buffer,
    input occ_query_complete,
    input occ_query_bad,
    input [14:0] occ_query_length,

    // occasions still needed
    input  [15:0] occ_need_seq0,
    input  [15:0] occ_need_seq1,
    input  [15:0] occ_need_seq2,
    output [ 2:0] occ_need,

    // load start, engine side and rate recovery
    output [ENGINES-1:0] load_start,
    output [`FSL_MODE_W-1:0] load_mode,
    output [`FSL_N_LOG_W-1:0] load_n_log,
    output [`FSL_A_W-1:0] load_a,
    output [`FSL_K_W-1:0] load_k,
    output [`FSL_E_W-1:0] load_e,
    output [4:0] load_crc_len,
    output [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti,
    output [2:0] load_rnti_count,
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
    output [8:0] rr_shift,

    // reservation leaving the list
    output late_leave,

    // committed job handed to its engine's tracker
    output reg [ENGINES-1:0] track_push,
    output reg [CYCLE_W-1:0] track_dec_start,
    output reg [CYCLE_W-1:0] track_done,
    output reg [CYCLE_W-1:0] track_tick,
    output reg [15:0] track_tag,
    output reg [31:0] track_start,
    output reg [`FSL_STATUS_W-1:0] track_cancel
);

  localparam PTR_W = $clog2(DEPTH);
  localparam ENTRY_W = ENGINE_W + CYCLE_W * 5 + 32 + 16 + 16 + 15 + `FSL_MODE_W + `FSL_N_LOG_W +
  `FSL_A_W
  + `FSL_K_W + `FSL_E_W + 5 + `FSL_RNTI_COUNT * `FSL_RNTI_W + 3 + 1 + 31 + 1 + 14 + 8 + 3 + 2 + 1 +
      8 + 2 + 2 + 9;

  // admitted jobs and reservations waiting for their load start, in load-start order
  wire push = admit || reserve;
  wire [ENTRY_W-1:0] entry_in = {
    admit_engine,
    admit_load_start,
    admit_rr_free,
    admit_dec_start,
    admit_done,
    admit_tick,
    admit_start,
    admit_tag,
    admit_occasion,
    admit_extent,
    admit_mode,
    admit_n_log,
    admit_a,
    admit_k,
    admit_e,
    admit_crc_len,
    admit_rnti,
    admit_rnti_count,
    admit_descramble,
    admit_c_init,
    admit_pdcch,
    admit_llr_offset,
    admit_first_cce,
    admit_al_log2,
    admit_duration,
    admit_interleaved,
    admit_coreset_cces,
    admit_bundle,
    admit_il_size,
    admit_shift
  };
  wire [ENTRY_W-1:0] entry;
  wire [ENTRY_W-1:0] entry_next;
  wire entry_valid;
  wire fire;
  wire push_ready_unused;
  wire [PTR_W:0] count_unused;

  fsl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_pending (
      .clk(clk),
      .rst(rst),
      .s_valid(push),
      .s_ready(push_ready_unused),
      .s_data(entry_in),
      .m_valid(entry_valid),
      .m_ready(fire),
      .m_data(entry),
      .m_data_next(entry_next),
      .count(count_unused)
  );

  wire [ENGINE_W-1:0] job_engine;
  wire [CYCLE_W-1:0] job_load_start;
  wire [CYCLE_W-1:0] job_rr_free;
  wire [CYCLE_W-1:0] job_dec_start;
  wire [CYCLE_W-1:0] job_done;
  wire [CYCLE_W-1:0] job_tick;
  wire [31:0] job_start;
  wire [15:0] job_tag;
  wire [15:0] job_occasion;
  wire [14:0] job_extent;

  assign {job_engine, job_load_start, job_rr_free, job_dec_start, job_done, job_tick, job_start,
          job_tag, job_occasion, job_extent, load_mode, load_n_log, load_a, load_k, load_e,
          load_crc_len, load_rnti, load_rnti_count, rr_descramble, rr_c_init, rr_pdcch,
          rr_llr_offset, rr_first_cce, rr_al_log2, rr_duration, rr_interleaved, rr_coreset_cces,
          rr_bundle, rr_il_size, rr_shift} = entry;

  // A reservation's load start can be over before it reaches the head, so it leaves on the
  // first cycle at or after its load start and starts nothing.
  reg [DEPTH-1:0] reserve_reg;
  wire job_reserve;
  wire start_passed;
  wire end_ahead;

  fsl_sched_later #(
      .CYCLE_W(CYCLE_W)
  ) u_start_passed (
      .first (cycle),
      .second(job_load_start),
      .later (start_passed)
  );

  fsl_sched_later #(
      .CYCLE_W(CYCLE_W)
  ) u_end_ahead (
      .first (job_rr_free),
      .second(cycle),
      .later (end_ahead)
  );

  // Load start on the committed cycle. The compare is made a cycle early on the queue's
  // next head and registered, so that no compare of the head delays load_start and rr_start.
  localparam LOAD_START_LSB = ENTRY_W - ENGINE_W - CYCLE_W;
  wire [CYCLE_W-1:0] next_load_start = entry_next[LOAD_START_LSB+:CYCLE_W];
  wire [CYCLE_W-1:0] next_cycle = cycle + 1'b1;
  reg on_start_reg;

  always @(posedge clk) begin
    if (rst) begin
      on_start_reg <= 1'b0;
    end else begin
      on_start_reg <= (next_cycle == next_load_start);
    end
  end

  assign fire = entry_valid && (on_start_reg || (job_reserve && start_passed));
  wire launch = entry_valid && on_start_reg && !job_reserve;

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_start
      localparam [ENGINE_W-1:0] UNIT_INDEX = unit;
      assign load_start[unit] = launch && (job_engine == UNIT_INDEX);
    end
  endgenerate

  assign rr_engine = job_engine;
  assign rr_buffer = occ_query_buffer;

  // The next head's occasion and extent are registered like the start test, so that the
  // occasion lookup and the length compare start at flops and not behind the queue's head mux.
  localparam OCCASION_LSB = LOAD_START_LSB - CYCLE_W * 4 - 32 - 16 - 16;
  localparam EXTENT_LSB = OCCASION_LSB - 15;
  reg [15:0] head_occasion_reg;
  reg [14:0] head_extent_reg;

  always @(posedge clk) begin
    head_occasion_reg <= entry_next[OCCASION_LSB+:16];
    head_extent_reg   <= entry_next[EXTENT_LSB+:15];
  end

  assign occ_query_seq = head_occasion_reg;

  // occasion check, on the state at the start of the load-start cycle
  wire missing = !occ_query_held || !occ_query_complete;
  wire short_input = occ_query_bad || (head_extent_reg > occ_query_length);
  wire [`FSL_STATUS_W-1:0] cancel = missing ?
  `FSL_STATUS_INPUT_MISSING
  : (short_input ? `FSL_STATUS_INPUT_ERROR : `FSL_STATUS_FOUND);

  // a cancelled job leaves the rate recovery idle, since its occasion may already hold new data
  assign rr_start = launch && (cancel == `FSL_STATUS_FOUND);

  always @(posedge clk) begin
    if (rst) begin
      track_push <= {ENGINES{1'b0}};
    end else begin
      track_push <= load_start;
    end
    track_dec_start <= job_dec_start;
    track_done <= job_done;
    track_tick <= job_tick;
    track_tag <= job_tag;
    track_start <= job_start;
    track_cancel <= cancel;
  end

  // occasions named by admitted jobs and reservations that have not finished loading
  reg [15:0] occasion_reg[0:DEPTH-1];
  reg [DEPTH-1:0] waiting_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg loading_reg;
  reg [15:0] loading_occasion_reg;
  reg [CYCLE_W-1:0] loading_end_reg;
  reg [2:0] need;
  integer i;

  assign job_reserve = reserve_reg[read_ptr_reg];
  assign late_leave  = fire && job_reserve;

  always @(posedge clk) begin
    if (push) begin
      occasion_reg[write_ptr_reg] <= admit_occasion;
      reserve_reg[write_ptr_reg]  <= reserve;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      waiting_reg <= {DEPTH{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      loading_reg <= 1'b0;
      loading_occasion_reg <= 16'd0;
      loading_end_reg <= {CYCLE_W{1'b0}};
    end else begin
      if (push) begin
        waiting_reg[write_ptr_reg] <= 1'b1;
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (fire) begin
        waiting_reg[read_ptr_reg] <= 1'b0;
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end

      // a loading job or reservation counts through cycle load_start + T_rr
      if (rr_start || (fire && job_reserve && end_ahead)) begin
        loading_reg <= 1'b1;
        loading_occasion_reg <= job_occasion;
        loading_end_reg <= job_rr_free;
      end else if (loading_reg && (cycle == loading_end_reg)) begin
        loading_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    need[0] = loading_reg && (loading_occasion_reg == occ_need_seq0);
    need[1] = loading_reg && (loading_occasion_reg == occ_need_seq1);
    need[2] = loading_reg && (loading_occasion_reg == occ_need_seq2);
    for (i = 0; i < DEPTH; i = i + 1) begin
      need[0] = need[0] || (waiting_reg[i] && (occasion_reg[i] == occ_need_seq0));
      need[1] = need[1] || (waiting_reg[i] && (occasion_reg[i] == occ_need_seq1));
      need[2] = need[2] || (waiting_reg[i] && (occasion_reg[i] == occ_need_seq2));
    end
  end

  assign occ_need = need;

endmodule
