`include "fsl_defs.vh"

module fsl_sched_latency #(
    parameter DEC_N_MAX = 512,
    parameter UPLINK = 0
) (
    input clk,
    input rst,

    // queue entry at the latency pointer
    input pending,
    output key_re,
    input key_bad,
    input [`FSL_MODE_W-1:0] key_mode,
    input [`FSL_A_W-1:0] key_a,
    input [`FSL_E_W-1:0] key_e,
    input key_pdcch,
    input [1:0] key_duration,
    input [2:0] key_al_log2,
    input key_interleaved,
    input [7:0] key_first_cce,
    input [13:0] key_llr_offset,
    input [7:0] key_coreset_cces,
    input [1:0] key_bundle,
    input [1:0] key_il_size,
    input [8:0] key_shift,

    // latency figure written back
    output lat_we,
    output reg lat_refuse,
    output reg [`FSL_STATUS_W-1:0] lat_status,
    output reg [`FSL_N_LOG_W-1:0] lat_n_log,
    output reg [`FSL_K_W-1:0] lat_k,
    output reg [4:0] lat_crc_len,
    output reg [15:0] lat_t_rr,
    output [15:0] lat_t_load,
    output reg [15:0] lat_t_exec,
    output [15:0] lat_t_sum,
    output reg [14:0] lat_extent
);

  localparam CACHE = 8;
  localparam N_LOG_LIMIT = $clog2(DEC_N_MAX);
  localparam [`FSL_N_LOG_W-1:0] N_LOG_MAX = N_LOG_LIMIT[`FSL_N_LOG_W-1:0];
  localparam [15:0] RR_FIXED = 16'd10;
  localparam [15:0] CRC_FIXED = 16'd26;
  localparam [15:0] RR_SORT = 16'd64;
  localparam [15:0] RR_WALK_GAP = 16'd5;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_KEY = 3'd1;
  localparam [2:0] STATE_CONS = 3'd2;
  localparam [2:0] STATE_ORDER = 3'd3;
  localparam [2:0] STATE_CALC = 3'd4;
  localparam [2:0] STATE_WRITE = 3'd5;
  localparam [2:0] STATE_SETTLE = 3'd6;

  reg [2:0] state_reg;

  // key of the job in hand
  reg bad_reg;
  reg [`FSL_MODE_W-1:0] mode_reg;
  reg [`FSL_A_W-1:0] a_reg;
  reg [`FSL_E_W-1:0] e_reg;
  reg pdcch_reg;
  reg [1:0] duration_reg;
  reg [2:0] al_log2_reg;
  reg interleaved_reg;
  reg [7:0] first_cce_reg;
  reg [13:0] llr_offset_reg;
  reg [1:0] bundle_reg;
  wire interleaved;
  wire bundles_ready;

  // construction figures of the job in hand
  reg legal_reg;
  reg [`FSL_N_LOG_W-1:0] n_log_reg;
  reg [`FSL_K_W-1:0] k_reg;
  reg [4:0] crc_len_reg;
  reg [15:0] t_core_reg;
  reg [15:0] t_out_reg;
  reg [15:0] t_cons_reg;

  // construction cache, keyed by mode, a and e
  reg [CACHE-1:0] cache_valid_reg;
  reg [`FSL_MODE_W-1:0] cache_mode_reg[0:CACHE-1];
  reg [`FSL_A_W-1:0] cache_a_reg[0:CACHE-1];
  reg [`FSL_E_W-1:0] cache_e_reg[0:CACHE-1];
  reg cache_legal_reg[0:CACHE-1];
  reg [`FSL_N_LOG_W-1:0] cache_n_log_reg[0:CACHE-1];
  reg [`FSL_K_W-1:0] cache_k_reg[0:CACHE-1];
  reg [4:0] cache_crc_len_reg[0:CACHE-1];
  reg [15:0] cache_t_core_reg[0:CACHE-1];
  reg [15:0] cache_t_out_reg[0:CACHE-1];
  reg [15:0] cache_t_cons_reg[0:CACHE-1];
  reg [2:0] victim_reg;

  reg [CACHE-1:0] hit_vector;
  reg [2:0] hit_index;
  reg hit;
  integer i;

  always @(*) begin
    hit = 1'b0;
    hit_index = 3'd0;
    for (i = 0; i < CACHE; i = i + 1) begin
      hit_vector[i] = cache_valid_reg[i] && (cache_mode_reg[i] == key_mode)
          && (cache_a_reg[i] == key_a) && (cache_e_reg[i] == key_e);
    end
    for (i = CACHE - 1; i >= 0; i = i - 1) begin
      if (hit_vector[i]) begin
        hit = 1'b1;
        hit_index = i[2:0];
      end
    end
  end

  // construction unit for the latency figure only, started on a miss as the key is read
  wire key_interleaved_job = key_pdcch && key_interleaved && !key_bad;
  wire cons_start = (state_reg == STATE_KEY) && !key_bad && !hit;
  wire cons_busy_unused;
  wire cons_done;
  wire [`FSL_N_LOG_W-1:0] cons_n_log;
  wire [`FSL_K_W-1:0] cons_k;
  wire [4:0] cons_crc_len;
  wire [15:0] cons_t_core;
  wire [15:0] cons_t_out;
  wire [15:0] cons_t_cons;
  wire cons_legal;
  wire cons_sch_wr_en_unused;
  wire [8:0] cons_sch_wr_addr_unused;
  wire [`FSL_INSTR_W-1:0] cons_sch_wr_data_unused;
  wire cons_lm_wr_en_unused;
  wire [$clog2(DEC_N_MAX/8)-1:0] cons_lm_wr_addr_unused;
  wire [8*`FSL_LMAP_W-1:0] cons_lm_wr_data_unused;

  // a UCI code of N = 1024 in a build of DEC_N_MAX 512 is legal but not built here
  fsl_construct #(
      .DEC_N_MAX(DEC_N_MAX),
      .LEGAL_N_MAX(1024),
      .SCH_DEPTH(384)
  ) u_construct (
      .clk(clk),
      .rst(rst),
      .start(cons_start),
      .mode(key_mode),
      .a(key_a),
      .e(key_e),
      .busy(cons_busy_unused),
      .done(cons_done),
      .n_log(cons_n_log),
      .k(cons_k),
      .crc_len(cons_crc_len),
      .t_core(cons_t_core),
      .t_out(cons_t_out),
      .t_cons(cons_t_cons),
      .legal(cons_legal),
      .sch_wr_en(cons_sch_wr_en_unused),
      .sch_wr_addr(cons_sch_wr_addr_unused),
      .sch_wr_data(cons_sch_wr_data_unused),
      .lm_wr_en(cons_lm_wr_en_unused),
      .lm_wr_addr(cons_lm_wr_addr_unused),
      .lm_wr_data(cons_lm_wr_data_unused)
  );

  // Sequencing in queue order, four cycles a job when the cache hits. A miss spends one more
  // cycle after the construction's done, so that it takes T_cons + 5 cycles in all.
  assign key_re = (state_reg == STATE_IDLE) && pending;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: if (pending) state_reg <= STATE_KEY;
        STATE_KEY: begin
          if (!(key_bad || hit)) state_reg <= STATE_CONS;
          else state_reg <= key_interleaved_job ? STATE_ORDER : STATE_CALC;
        end
        STATE_CONS: if (cons_done) state_reg <= STATE_SETTLE;
        STATE_SETTLE: state_reg <= interleaved ? STATE_ORDER : STATE_CALC;
        STATE_ORDER: if (bundles_ready) state_reg <= STATE_CALC;
        STATE_CALC: state_reg <= STATE_WRITE;
        STATE_WRITE: state_reg <= STATE_IDLE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bad_reg <= 1'b0;
      mode_reg <= `FSL_MODE_DCI;
      a_reg <= {`FSL_A_W{1'b0}};
      e_reg <= {`FSL_E_W{1'b0}};
      pdcch_reg <= 1'b0;
      duration_reg <= 2'd0;
      al_log2_reg <= 3'd0;
      interleaved_reg <= 1'b0;
      first_cce_reg <= 8'd0;
      llr_offset_reg <= 14'd0;
      bundle_reg <= 2'd0;
    end else if (state_reg == STATE_KEY) begin
      bad_reg <= key_bad;
      mode_reg <= key_mode;
      a_reg <= key_a;
      e_reg <= key_e;
      pdcch_reg <= key_pdcch;
      duration_reg <= key_duration;
      al_log2_reg <= key_al_log2;
      interleaved_reg <= key_interleaved;
      first_cce_reg <= key_first_cce;
      llr_offset_reg <= key_llr_offset;
      bundle_reg <= key_bundle;
    end
  end

  // the last bundle of an interleaved candidate bounds the llrs it reads
  assign interleaved = pdcch_reg && interleaved_reg && !bad_reg;
  wire [5:0] bundle_count_unused;
  wire [9:0] bundle_entry_unused;
  wire [9:0] bundle_last;

  fsl_ratercv_bundle u_bundle (
      .clk(clk),
      .rst(rst),
      .start(state_reg == STATE_KEY),
      .first_cce(key_first_cce),
      .al_log2(key_al_log2),
      .coreset_cces(key_coreset_cces),
      .bundle(key_bundle),
      .il_size(key_il_size),
      .shift(key_shift),
      .ready(bundles_ready),
      .count(bundle_count_unused),
      .index(6'd0),
      .entry(bundle_entry_unused),
      .last(bundle_last)
  );

  // figures from the cache or the construction unit
  always @(posedge clk) begin
    if (rst) begin
      legal_reg <= 1'b0;
      n_log_reg <= 4'd0;
      k_reg <= {`FSL_K_W{1'b0}};
      crc_len_reg <= 5'd0;
      t_core_reg <= 16'd0;
      t_out_reg <= 16'd0;
      t_cons_reg <= 16'd0;
      cache_valid_reg <= {CACHE{1'b0}};
      victim_reg <= 3'd0;
    end else begin
      if ((state_reg == STATE_KEY) && (key_bad || hit)) begin
        legal_reg <= !key_bad && cache_legal_reg[hit_index];
        n_log_reg <= cache_n_log_reg[hit_index];
        k_reg <= cache_k_reg[hit_index];
        crc_len_reg <= cache_crc_len_reg[hit_index];
        t_core_reg <= cache_t_core_reg[hit_index];
        t_out_reg <= cache_t_out_reg[hit_index];
        t_cons_reg <= cache_t_cons_reg[hit_index];
      end
      if ((state_reg == STATE_CONS) && cons_done) begin
        legal_reg <= cons_legal;
        n_log_reg <= cons_n_log;
        k_reg <= cons_k;
        crc_len_reg <= cons_crc_len;
        t_core_reg <= cons_t_core;
        t_out_reg <= cons_t_out;
        t_cons_reg <= cons_t_cons;
        cache_valid_reg[victim_reg] <= 1'b1;
        victim_reg <= victim_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_CONS) && cons_done) begin
      cache_mode_reg[victim_reg] <= mode_reg;
      cache_a_reg[victim_reg] <= a_reg;
      cache_e_reg[victim_reg] <= e_reg;
      cache_legal_reg[victim_reg] <= cons_legal;
      cache_n_log_reg[victim_reg] <= cons_n_log;
      cache_k_reg[victim_reg] <= cons_k;
      cache_crc_len_reg[victim_reg] <= cons_crc_len;
      cache_t_core_reg[victim_reg] <= cons_t_core;
      cache_t_out_reg[victim_reg] <= cons_t_out;
      cache_t_cons_reg[victim_reg] <= cons_t_cons;
    end
  end

  // both walks of a uci job's coded-bit deinterleaver
  wire [9:0] walk;

  generate
    if (UPLINK != 0) begin : g_uplink
      wire [7:0] rows_unused;
      wire [`FSL_E_W-1:0] size_unused;
      wire [9:0] walk_value;
      reg [9:0] walk_reg;

      fsl_ratercv_rows u_rows (
          .e(key_e),
          .rows(rows_unused),
          .size(size_unused),
          .walk(walk_value)
      );

      always @(posedge clk) begin
        if (rst) begin
          walk_reg <= 10'd0;
        end else if (state_reg == STATE_KEY) begin
          walk_reg <= (key_mode == `FSL_MODE_UCI) ? walk_value : 10'd0;
        end
      end

      assign walk = walk_reg;
    end else begin : g_downlink
      assign walk = 10'd0;
    end
  endgenerate

  // load durations and the checks that need the code
  wire [4:0] level = 5'd1 << al_log2_reg;
  wire reg_wise = pdcch_reg && ((duration_reg != 2'd1) || interleaved_reg);
  wire uci_walks = (UPLINK != 0) && (mode_reg == `FSL_MODE_UCI);
  wire [15:0] reads = uci_walks ? {5'd0, walk, 1'b0} + RR_WALK_GAP
                    : (reg_wise ? {11'd0, level} * 16'd12 : {6'd0, e_reg[13:4]} + {15'd0, e_reg[3:0] != 4'd0});
  wire [15:0] pass = (n_log_reg == 4'd10) ? 16'd64 : 16'd32;
  wire [15:0] t_rr = reads + pass + RR_FIXED + (interleaved ? RR_SORT : 16'd0);
  wire [15:0] t_crc = {8'd0, a_reg} + CRC_FIXED;
  reg [15:0] t_crc_reg;
  reg [15:0] t_cons_next_reg;
  wire [15:0] t_load_rc = (lat_t_rr > t_crc_reg) ? lat_t_rr : t_crc_reg;
  wire [15:0] t_load = (t_load_rc > t_cons_next_reg) ? t_load_rc : t_cons_next_reg;
  wire [14:0] candidate_end = ({7'd0, first_cce_reg} + {10'd0, level}) * 15'd108;
  wire [14:0] bundle_llrs = (bundle_reg == 2'd0) ? 15'd36 : ((bundle_reg == 2'd1) ? 15'd54 : 15'd108);
  wire [14:0] bundle_end = ({5'd0, bundle_last} + 15'd1) * bundle_llrs;
  wire [14:0] extent = {1'b0, llr_offset_reg} + (interleaved ? bundle_end
                     : (pdcch_reg ? candidate_end : {1'b0, e_reg}));
  wire unsupported = ((mode_reg == `FSL_MODE_UCI) && (UPLINK == 0)) || (n_log_reg > N_LOG_MAX);

  assign lat_we = (state_reg == STATE_WRITE);
  assign lat_t_load = t_load;
  assign lat_t_sum = t_load + lat_t_exec;

  always @(posedge clk) begin
    if (rst) begin
      lat_refuse <= 1'b0;
      lat_status <= `FSL_STATUS_FOUND;
      lat_n_log <= 4'd0;
      lat_k <= {`FSL_K_W{1'b0}};
      lat_crc_len <= 5'd0;
      lat_t_rr <= 16'd0;
      t_crc_reg <= 16'd0;
      t_cons_next_reg <= 16'd0;
      lat_t_exec <= 16'd0;
      lat_extent <= 15'd0;
    end else begin
      if (state_reg == STATE_CALC) begin
        lat_refuse <= !legal_reg || unsupported;
        lat_status <= !legal_reg ?
        `FSL_STATUS_BAD_DESCRIPTOR
        : (unsupported ? `FSL_STATUS_UNSUPPORTED : `FSL_STATUS_FOUND);
        lat_n_log <= n_log_reg;
        lat_k <= k_reg;
        lat_crc_len <= crc_len_reg;
        lat_t_rr <= t_rr;
        t_crc_reg <= t_crc;
        t_cons_next_reg <= t_cons_reg;
        lat_t_exec <= t_core_reg + t_out_reg;
        lat_extent <= extent;
      end

    end
  end

endmodule
