`include "fsl_defs.vh"

module fsl_construct #(
    parameter DEC_N_MAX   = 512,
    // A legal code longer than DEC_N_MAX, up to LEGAL_N_MAX, is reported legal with its
    // figures but is refused after setup like an illegal one, with nothing written.
    parameter LEGAL_N_MAX = DEC_N_MAX,
    // the longest schedule of any legal job is 370 words (DCI, E = 353, N = 512)
    parameter SCH_DEPTH   = 384
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           start,
    input  wire [        `FSL_MODE_W-1:0] mode,
    input  wire [           `FSL_A_W-1:0] a,
    input  wire [           `FSL_E_W-1:0] e,
    output wire                           busy,
    output wire                           done,
    output wire [       `FSL_N_LOG_W-1:0] n_log,
    output wire [           `FSL_K_W-1:0] k,
    output wire [                    4:0] crc_len,
    output wire [                   15:0] t_core,
    output wire [                   15:0] t_out,
    output reg  [                   15:0] t_cons,
    output wire                           legal,
    output wire                           sch_wr_en,
    output wire [  $clog2(SCH_DEPTH)-1:0] sch_wr_addr,
    output wire [       `FSL_INSTR_W-1:0] sch_wr_data,
    output wire                           lm_wr_en,
    output wire [$clog2(DEC_N_MAX/8)-1:0] lm_wr_addr,
    output wire [      8*`FSL_LMAP_W-1:0] lm_wr_data
);

  localparam SCH_AW = $clog2(SCH_DEPTH);
  localparam LM_AW = $clog2(DEC_N_MAX / 8);
  localparam LEAF_W = `FSL_LEAF_W;
  localparam N_W = 11;
  localparam WIDE_W = 18;
  localparam [31:0] N_LIMIT_FULL = DEC_N_MAX;
  localparam [WIDE_W-1:0] N_LIMIT = N_LIMIT_FULL[WIDE_W-1:0];
  localparam [31:0] LEGAL_LIMIT_FULL = LEGAL_N_MAX;
  localparam [WIDE_W-1:0] LEGAL_LIMIT = LEGAL_LIMIT_FULL[WIDE_W-1:0];

  // run time in cycles, start cycle to done cycle
  //   start and setup         9
  //   reliability walk        133, of which 128 words
  //   leaf pass               N/8 + 6
  //   node schedule           L_sch + 3, L_sch words including END
  //   total                   151 + N/8 + L_sch, or 9 for a job not built
  localparam SETUP_CYCLES = 8;
  localparam [3:0] SETUP_LAST = SETUP_CYCLES - 1;
  localparam WALK_WORDS = 128;
  localparam [15:0] CONS_FIXED = 23 + WALK_WORDS;
  localparam [15:0] CONS_REFUSED = SETUP_CYCLES + 1;

  localparam STATE_W = 3;
  localparam STATE_IDLE = 3'd0;
  localparam STATE_SETUP = 3'd1;
  localparam STATE_WALK = 3'd2;
  localparam STATE_LEAF = 3'd3;
  localparam STATE_DFS = 3'd4;
  localparam STATE_DONE = 3'd5;

  integer                   i;

  reg     [    STATE_W-1:0] state_reg;
  reg     [            3:0] setup_count;
  reg                       walk_go;
  reg                       leaf_go;
  reg                       dfs_go;
  wire                      walk_finish;
  wire                      leaf_finish;
  wire                      dfs_finish;

  // job parameters
  reg     [`FSL_MODE_W-1:0] mode_reg;
  reg     [   `FSL_A_W-1:0] a_reg;
  reg     [   `FSL_E_W-1:0] e_reg;

  always @(posedge clk) begin
    if (rst) begin
      mode_reg <= `FSL_MODE_DCI;
      a_reg    <= {`FSL_A_W{1'b0}};
      e_reg    <= {`FSL_E_W{1'b0}};
    end else if (start & ~busy) begin
      mode_reg <= mode;
      a_reg    <= a;
      e_reg    <= e;
    end
  end

  wire       is_uci = mode_reg == `FSL_MODE_UCI;
  wire       is_dci = mode_reg == `FSL_MODE_DCI;
  wire       is_bch = mode_reg == `FSL_MODE_BCH;

  // setup 1: crc length, K, ceil(log2 E)
  reg  [4:0] crc_len_reg;
  reg        pc_bits_reg;
  reg  [8:0] k_reg;
  reg  [3:0] e_log_reg;
  reg        mode_ok_reg;
  reg        e_ok_reg;
  reg  [3:0] n_max_reg;

  always @(posedge clk) begin
    crc_len_reg <= crc_length(mode_reg, a_reg);
    pc_bits_reg <= is_uci & (a_reg <= 8'd19);
    k_reg <= {1'b0, a_reg} + {4'd0, crc_length(mode_reg, a_reg)};
    e_log_reg <= bit_length(e_reg - 14'd1);
    mode_ok_reg <= (is_dci & (a_reg >= 8'd12) & (a_reg <= 8'd140))
                 | (is_bch & (a_reg == 8'd32))
                 | (is_uci & (a_reg >= 8'd12));
    e_ok_reg <= (e_reg != 14'd0) & (e_reg <= `FSL_E_MAX);
    n_max_reg <= is_uci ? 4'd10 : 4'd9;
  end

  // setup 2: scaled E and K
  wire [WIDE_W-1:0] e_wide = {{(WIDE_W - `FSL_E_W) {1'b0}}, e_reg};
  wire [WIDE_W-1:0] k_wide = {{(WIDE_W - 9) {1'b0}}, k_reg};
  reg  [WIDE_W-1:0] e7_reg;
  reg  [WIDE_W-1:0] e8_reg;
  reg  [WIDE_W-1:0] e9_reg;
  reg  [WIDE_W-1:0] k16_reg;
  reg  [WIDE_W-1:0] half_limit_reg;
  reg  [       3:0] k_log_reg;
  reg               size_ok_reg;
  reg               weight_pc_reg;

  always @(posedge clk) begin
    e7_reg         <= (e_wide << 3) - e_wide;
    e8_reg         <= e_wide << 3;
    e9_reg         <= (e_wide << 3) + e_wide;
    k16_reg        <= k_wide << 4;
    half_limit_reg <= {{(WIDE_W - 4) {1'b0}}, 4'd9} << (e_log_reg - 4'd1);
    k_log_reg      <= bit_length({5'd0, k_reg} - 14'd1);
    size_ok_reg    <= (k_reg <= `FSL_K_MAX) & (e_wide >= k_wide + (pc_bits_reg ? 18'd3 : 18'd0));
    weight_pc_reg  <= pc_bits_reg & (e_wide > k_wide + 18'd189);
  end

  // setup 3: n1 and n2 of the mother code length rule
  reg [3:0] n1_reg;
  reg [3:0] n2_reg;
  reg       config_ok_reg;

  always @(posedge clk) begin
    if ((e8_reg <= half_limit_reg) & (k16_reg < e9_reg)) n1_reg <= e_log_reg - 4'd1;
    else n1_reg <= e_log_reg;
    n2_reg        <= k_log_reg + 4'd3;
    config_ok_reg <= mode_ok_reg & e_ok_reg & size_ok_reg;
  end

  // setup 4: n
  reg [3:0] n_reg;
  reg [3:0] n_min;

  always @(*) begin
    n_min = n1_reg;
    if (n2_reg < n_min) n_min = n2_reg;
    if (n_max_reg < n_min) n_min = n_max_reg;
    if (n_min < `FSL_N_LOG_MIN) n_min = `FSL_N_LOG_MIN;
  end

  always @(posedge clk) n_reg <= n_min;

  // setup 5: N and the rate-matching kind
  wire [WIDE_W-1:0] n_power = {{(WIDE_W - 1) {1'b0}}, 1'b1} << n_reg;
  reg  [   N_W-1:0] length_reg;
  reg               puncture_reg;
  reg               shorten_reg;
  reg               legal_reg;
  reg               build_reg;
  reg  [       2:0] shift_reg;
  reg  [       4:0] mask_reg;

  always @(posedge clk) begin
    length_reg   <= n_power[N_W-1:0];
    puncture_reg <= (e_wide < n_power) & (k16_reg <= e7_reg);
    shorten_reg  <= (e_wide < n_power) & (k16_reg > e7_reg);
    shift_reg    <= n_reg[2:0] - 3'd5;
    mask_reg     <= (5'd1 << (n_reg - 4'd5)) - 5'd1;
  end

  always @(posedge clk) begin
    if (rst) begin
      legal_reg <= 1'b0;
      build_reg <= 1'b0;
    end else begin
      legal_reg <= config_ok_reg & (n_power <= LEGAL_LIMIT);
      build_reg <= config_ok_reg & (n_power <= N_LIMIT);
    end
  end

  // setup 6: pattern length and the extra puncturing range
  wire [WIDE_W-1:0] n_wide = {{(WIDE_W - N_W) {1'b0}}, length_reg};
  reg [N_W-1:0] pattern_len_reg;
  reg [LEAF_W-1:0] low_limit_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] low_wide = (e_wide << 2) >= ((n_wide << 1) + n_wide)
                             ? (((n_wide << 1) + n_wide - (e_wide << 1) + 18'd3) >> 2)
                             : (((n_wide << 3) + n_wide - (e_wide << 2) + 18'd15) >> 4);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    pattern_len_reg <= puncture_reg ? length_reg - e_reg[N_W-1:0] : e_reg[N_W-1:0];
    low_limit_reg   <= puncture_reg ? low_wide[LEAF_W-1:0] : {LEAF_W{1'b0}};
  end

  // setup 7: whole and partial sub-blocks
  reg [4:0] part_block_reg;
  reg [4:0] part_offset_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_W-1:0] part_whole = pattern_len_reg >> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    part_block_reg  <= part_whole[4:0];
    part_offset_reg <= pattern_len_reg[4:0] & mask_reg;
  end

  // setup 8: frozen sub-blocks and walk targets
  wire [32*5-1:0] sbl_pattern;
  wire [32*5-1:0] sbl_inverse;
  reg  [    31:0] block_frozen_reg;
  reg  [     4:0] part_pattern_reg;
  reg  [     8:0] info_target_reg;
  reg  [     8:0] low_first_reg;
  reg  [     8:0] top_target_reg;
  reg  [    15:0] t_out_reg;
  reg  [     6:0] last_word_reg;

  always @(posedge clk) begin
    for (i = 0; i < 32; i = i + 1) begin
      block_frozen_reg[i] <= (puncture_reg & (sbl_inverse[5*i+:5] < part_block_reg))
                           | (shorten_reg & (sbl_inverse[5*i+:5] > part_block_reg));
    end
    part_pattern_reg <= sbl_pattern[5*part_block_reg+:5];
    info_target_reg  <= k_reg + (pc_bits_reg ? 9'd3 : 9'd0);
    low_first_reg    <= k_reg + {8'd0, weight_pc_reg};
    top_target_reg   <= k_reg;
    t_out_reg        <= 16'd6 + {7'd0, (k_reg + 9'd7) >> 3};
    last_word_reg    <= length_reg[9:3] - 7'd1;
  end

  // control
  wire setup_last = (state_reg == STATE_SETUP) & (setup_count == SETUP_LAST);

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= STATE_IDLE;
      setup_count <= 4'd0;
      walk_go     <= 1'b0;
      leaf_go     <= 1'b0;
      dfs_go      <= 1'b0;
    end else begin
      walk_go <= setup_last & build_reg;
      leaf_go <= (state_reg == STATE_WALK) & walk_finish;
      dfs_go  <= (state_reg == STATE_LEAF) & leaf_finish;
      case (state_reg)
        STATE_IDLE, STATE_DONE: begin
          setup_count <= 4'd0;
          state_reg   <= start ? STATE_SETUP : STATE_IDLE;
        end
        STATE_SETUP: begin
          setup_count <= setup_count + 4'd1;
          if (setup_last) state_reg <= build_reg ? STATE_WALK : STATE_DONE;
        end
        STATE_WALK: if (walk_finish) state_reg <= STATE_LEAF;
        STATE_LEAF: if (leaf_finish) state_reg <= STATE_DFS;
        STATE_DFS: if (dfs_finish) state_reg <= STATE_DONE;
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // a new job may start in the done cycle, so busy is already low there
  assign busy = (state_reg != STATE_IDLE) & (state_reg != STATE_DONE);
  assign done = state_reg == STATE_DONE;

  // tables
  wire [     6:0] rel_seq_addr;
  wire [8*10-1:0] rel_seq_data;
  wire [     6:0] rel_rank_addr;
  wire [8*10-1:0] rel_rank_data;
  wire [     4:0] il_addr;
  wire [ 8*8-1:0] il_data;

  fsl_rel_rom u_rel_rom (
      .seq_addr (rel_seq_addr),
      .seq_data (rel_seq_data),
      .rank_addr(rel_rank_addr),
      .rank_data(rel_rank_data)
  );

  fsl_il_rom u_il_rom (
      .il_addr    (il_addr),
      .il_data    (il_data),
      .sbl_pattern(sbl_pattern),
      .sbl_inverse(sbl_inverse)
  );

  // reliability walk
  wire [  LEAF_W-1:0] threshold;

  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                threshold_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         2:0] pc_valid;
  wire [3*LEAF_W-1:0] pc_position;

  fsl_construct_walk u_walk (
      .clk            (clk),
      .rst            (rst),
      .go             (walk_go),
      .finish         (walk_finish),
      .rom_addr       (rel_seq_addr),
      .rom_data       (rel_seq_data),
      .code_length    (length_reg),
      .block_shift    (shift_reg),
      .offset_mask    (mask_reg),
      .puncture       (puncture_reg),
      .shorten        (shorten_reg),
      .block_frozen   (block_frozen_reg),
      .part_block     (part_pattern_reg),
      .part_offset    (part_offset_reg),
      .low_limit      (low_limit_reg),
      .info_target    (info_target_reg),
      .low_first      (low_first_reg),
      .top_target     (top_target_reg),
      .weight_pc      (weight_pc_reg),
      .threshold      (threshold),
      .threshold_valid(threshold_valid),
      .pc_valid       (pc_valid),
      .pc_position    (pc_position)
  );

  // input interleaver pattern
  wire [  `FSL_CIDX_W-1:0] pi_base;
  wire [  `FSL_CIDX_W-1:0] leaf_pi_base;
  wire [  `FSL_CIDX_W-1:0] dfs_pi_base;
  wire [8*`FSL_CIDX_W-1:0] pi_window;

  assign pi_base = (state_reg == STATE_DFS) ? dfs_pi_base : leaf_pi_base;

  fsl_construct_pi u_pi (
      .clk        (clk),
      .rst        (rst),
      .go         (walk_go),
      .rom_addr   (il_addr),
      .rom_data   (il_data),
      .k_value    (k_reg[`FSL_K_W-1:0]),
      .read_base  (pi_base),
      .read_window(pi_window)
  );

  // leaf pass
  wire             class_wr_en;
  wire [LM_AW-1:0] class_wr_addr;
  wire [  8*2-1:0] class_wr_types;
  wire [      8:0] masked_first = {1'b0, a_reg} + 9'd8;

  fsl_construct_leaf #(
      .LM_AW(LM_AW)
  ) u_leaf (
      .clk           (clk),
      .rst           (rst),
      .go            (leaf_go),
      .finish        (leaf_finish),
      .last_word     (last_word_reg),
      .rom_addr      (rel_rank_addr),
      .rom_data      (rel_rank_data),
      .block_shift   (shift_reg),
      .offset_mask   (mask_reg),
      .puncture      (puncture_reg),
      .shorten       (shorten_reg),
      .block_frozen  (block_frozen_reg),
      .part_block    (part_pattern_reg),
      .part_offset   (part_offset_reg),
      .low_limit     (low_limit_reg),
      .threshold     (threshold),
      .pc_valid      (pc_valid),
      .pc_position   (pc_position),
      .interleave    (~is_uci),
      .mask_rnti     (is_dci),
      .a_value       ({1'b0, a_reg}),
      .masked_first  (masked_first),
      .pi_base       (leaf_pi_base),
      .pi_window     (pi_window),
      .lm_wr_en      (lm_wr_en),
      .lm_wr_addr    (lm_wr_addr),
      .lm_wr_data    (lm_wr_data),
      .class_wr_en   (class_wr_en),
      .class_wr_addr (class_wr_addr),
      .class_wr_types(class_wr_types)
  );

  // node classes
  wire [          3:0] look_stage;
  wire [   LEAF_W-1:0] look_leaf;
  wire [`FSL_OP_W-1:0] look_op;

  fsl_construct_class #(
      .DEC_N_MAX(DEC_N_MAX),
      .LM_AW    (LM_AW)
  ) u_class (
      .clk     (clk),
      .rst     (rst),
      .wr_en   (class_wr_en),
      .wr_addr (class_wr_addr),
      .wr_types(class_wr_types),
      .rd_stage(look_stage),
      .rd_leaf (look_leaf),
      .rd_op   (look_op)
  );

  // node schedule
  wire [SCH_AW:0] sch_length;
  wire [    15:0] dfs_t_core;

  fsl_construct_dfs #(
      .SCH_AW(SCH_AW)
  ) u_dfs (
      .clk         (clk),
      .rst         (rst),
      .go          (dfs_go),
      .finish      (dfs_finish),
      .n_log       (n_reg),
      .interleave  (~is_uci),
      .mask_rnti   (is_dci),
      .a_value     ({1'b0, a_reg}),
      .masked_first(masked_first),
      .look_stage  (look_stage),
      .look_leaf   (look_leaf),
      .look_op     (look_op),
      .pi_base     (dfs_pi_base),
      .pi_entry    (pi_window[`FSL_CIDX_W-1:0]),
      .sch_wr_en   (sch_wr_en),
      .sch_wr_addr (sch_wr_addr),
      .sch_wr_data (sch_wr_data),
      .t_core      (dfs_t_core),
      .length      (sch_length)
  );

  // results
  always @(posedge clk) begin
    if (rst) begin
      t_cons <= 16'd0;
    end else if (dfs_finish) begin
      t_cons <= CONS_FIXED + {{(16 - 8) {1'b0}}, length_reg[10:3]} + {{(16 - SCH_AW - 1) {1'b0}}, sch_length};
    end else if (setup_last & ~build_reg) begin
      t_cons <= CONS_REFUSED;
    end
  end

  assign legal = legal_reg;
  assign n_log = n_reg;
  assign k = k_reg[`FSL_K_W-1:0];
  assign crc_len = crc_len_reg;
  assign t_core = build_reg ? dfs_t_core : 16'd0;
  assign t_out = t_out_reg;

  function automatic [4:0] crc_length;
    input [`FSL_MODE_W-1:0] job_mode;
    input [`FSL_A_W-1:0] payload;
    begin
      case (job_mode)
        `FSL_MODE_UCI: crc_length = (payload <= 8'd19) ? 5'd6 : 5'd11;
        `FSL_MODE_RAW: crc_length = 5'd0;
        default:       crc_length = 5'd24;
      endcase
    end
  endfunction

  function automatic [3:0] bit_length;
    input [`FSL_E_W-1:0] value;
    integer bit_index;
    begin
      bit_length = 4'd0;
      for (bit_index = 0; bit_index < `FSL_E_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) bit_length = bit_index[3:0] + 4'd1;
      end
    end
  endfunction

endmodule
