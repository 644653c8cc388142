`include "fsl_defs.vh"

module fsl_dec #(
    parameter DEC_N_MAX = 512,
    parameter LIST_SIZE = 8,
    parameter DEC_UPLINK = 0,
    parameter SCH_DEPTH = 384,
    parameter SCH_AW = $clog2(SCH_DEPTH),
    parameter CH_AW = (DEC_N_MAX >= 64) ? $clog2(DEC_N_MAX / 16) : 1,
    parameter LM_AW = (DEC_N_MAX >= 32) ? $clog2(DEC_N_MAX / 8) : 1
) (
    input clk,
    input rst,

    // job load into the shadow side
    input load_start,
    input [`FSL_MODE_W-1:0] load_mode,
    input [`FSL_N_LOG_W-1:0] load_n_log,
    input [`FSL_A_W-1:0] load_a,
    input [`FSL_K_W-1:0] load_k,
    input [4:0] load_crc_len,
    input [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti,
    input [2:0] load_rnti_count,
    input ch_wr_en,
    input [CH_AW-1:0] ch_wr_addr,
    input [`FSL_CH_BEAT_LLRS*`FSL_LLR_W-1:0] ch_wr_data,
    input sch_wr_en,
    input [SCH_AW-1:0] sch_wr_addr,
    input [`FSL_INSTR_W-1:0] sch_wr_data,
    input lm_wr_en,
    input [LM_AW-1:0] lm_wr_addr,
    input [`FSL_FOLD_LEAVES*`FSL_LMAP_W-1:0] lm_wr_data,
    output crc_ready,

    // decode
    input dec_start,
    output busy,
    output done,
    output [`FSL_STATUS_W-1:0] done_status,
    output [`FSL_A_MAX-1:0] done_payload,
    output [`FSL_PM_W-1:0] done_metric,
    output [`FSL_RNTI_IDX_W-1:0] done_rnti_index
);

  localparam L = LIST_SIZE;
  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam PE = `FSL_PE_COUNT;
  localparam VEC_W = PE * `FSL_LLR_W;
  localparam PEN_W = `FSL_PEN_W;
  localparam SRAM_DEPTH = (DEC_N_MAX >= 256) ? DEC_N_MAX / 64 - 2 : 0;
  localparam SRAM_AW = (SRAM_DEPTH > 2) ? $clog2(SRAM_DEPTH) : 1;
  localparam LM_DEPTH = (DEC_N_MAX >= 16) ? DEC_N_MAX / 8 : 2;
  localparam LM_W = `FSL_FOLD_LEAVES * `FSL_LMAP_W;
  localparam FOLD_W = `FSL_FOLD_LEAVES;
  localparam CH_WORD_AW = (DEC_N_MAX >= 512) ? $clog2(DEC_N_MAX / 128) : 1;

  // job parameters, shadow and active
  reg [`FSL_N_LOG_W-1:0] shadow_n_log_reg;
  reg [`FSL_K_W-1:0] shadow_k_reg;
  reg [`FSL_N_LOG_W-1:0] active_n_log_reg;
  reg [`FSL_K_W-1:0] active_k_reg;
  reg active_sel_reg;
  reg [28:0] first_instr_reg;

  always @(posedge clk) begin
    if (rst) begin
      shadow_n_log_reg <= {`FSL_N_LOG_W{1'b0}};
      shadow_k_reg <= {`FSL_K_W{1'b0}};
      active_n_log_reg <= {`FSL_N_LOG_W{1'b0}};
      active_k_reg <= {`FSL_K_W{1'b0}};
      active_sel_reg <= 1'b0;
      first_instr_reg <= 29'd0;
    end else begin
      if (load_start) begin
        shadow_n_log_reg <= load_n_log;
        shadow_k_reg <= load_k;
      end
      if (dec_start) begin
        active_n_log_reg <= shadow_n_log_reg;
        active_k_reg <= shadow_k_reg;
        active_sel_reg <= !active_sel_reg;
      end

      // the first instruction is kept in a register so it can issue right after dec_start
      if (sch_wr_en && (sch_wr_addr == {SCH_AW{1'b0}})) begin
        first_instr_reg <= sch_wr_data[28:0];
      end
    end
  end

  // sequencer
  wire sch_rd_en;
  wire [SCH_AW-1:0] sch_rd_addr;
  wire [`FSL_INSTR_W-1:0] sch_rdata;
  wire [`FSL_OP_W-1:0] op;
  wire [3:0] stage;
  wire [`FSL_LEAF_W-1:0] leaf;
  wire [`FSL_LEAF_TYPE_W-1:0] ltype;
  wire [`FSL_CIDX_W-1:0] cidx;
  wire ch_rd_en;
  wire [CH_WORD_AW-1:0] ch_rd_word;
  wire [L-1:0] fg_load_reg;
  wire [L-1:0] fg_load_upper;
  wire [L-1:0] fg_load_lower;
  wire [L-1:0] fg_compute;
  wire [L-1:0] fg_use_chan;
  wire [L-1:0] fg_done;
  wire beta_load;
  wire [2:0] beta_beat;
  wire [L-1:0] sram_ce;
  wire [L-1:0] sram_we;
  wire [L*SRAM_AW-1:0] sram_addr;
  wire node_load;
  wire pen_issue;
  wire upd_issue;
  wire x_init_zero;
  wire x_init_node;
  wire x_set_pc;
  wire combine;
  wire commit;
  wire u_compute;
  wire fold_next;
  wire fold_issue;
  wire [2:0] fold_beat;
  wire lm_rd_en;
  wire [LM_AW-1:0] lm_rd_word;
  wire readout_start;
  wire seq_done;

  fsl_dec_seq #(
      .SCH_AW(SCH_AW),
      .SRAM_AW(SRAM_AW),
      .BANKS(L),
      .LM_AW(LM_AW),
      .CH_WORD_AW(CH_WORD_AW)
  ) u_seq (
      .clk(clk),
      .rst(rst),
      .dec_start(dec_start),
      .first_instr(first_instr_reg),
      .n_log(active_n_log_reg),
      .start_n_log(shadow_n_log_reg),
      .k(active_k_reg),
      .sch_rd_en(sch_rd_en),
      .sch_rd_addr(sch_rd_addr),
      .sch_rdata(sch_rdata),
      .op(op),
      .stage(stage),
      .leaf(leaf),
      .ltype(ltype),
      .cidx(cidx),
      .ch_rd_en(ch_rd_en),
      .ch_rd_word(ch_rd_word),
      .fg_load_reg(fg_load_reg),
      .fg_load_upper(fg_load_upper),
      .fg_load_lower(fg_load_lower),
      .fg_compute(fg_compute),
      .fg_use_chan(fg_use_chan),
      .fg_done(fg_done),
      .beta_load(beta_load),
      .beta_beat(beta_beat),
      .sram_ce(sram_ce),
      .sram_we(sram_we),
      .sram_addr(sram_addr),
      .node_load(node_load),
      .pen_issue(pen_issue),
      .upd_issue(upd_issue),
      .x_init_zero(x_init_zero),
      .x_init_node(x_init_node),
      .x_set_pc(x_set_pc),
      .combine(combine),
      .commit(commit),
      .u_compute(u_compute),
      .fold_next(fold_next),
      .fold_issue(fold_issue),
      .fold_beat(fold_beat),
      .lm_rd_en(lm_rd_en),
      .lm_rd_word(lm_rd_word),
      .readout_start(readout_start),
      .done(seq_done),
      .busy(busy)
  );

  // Schedule and leaf-map writes are registered ahead of the stores, so that no input
  // port drives a macro pin directly. Each write keeps the shadow bank of its own cycle.
  reg sch_write_reg;
  reg sch_write_bank_reg;
  reg [SCH_AW-1:0] sch_write_addr_reg;
  reg [`FSL_INSTR_W-1:0] sch_write_data_reg;
  reg lm_write_reg;
  reg lm_write_bank_reg;
  reg [LM_AW-1:0] lm_write_addr_reg;
  reg [LM_W-1:0] lm_write_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      sch_write_reg <= 1'b0;
      lm_write_reg  <= 1'b0;
    end else begin
      sch_write_reg <= sch_wr_en;
      lm_write_reg  <= lm_wr_en;
    end
  end

  always @(posedge clk) begin
    sch_write_bank_reg <= !active_sel_reg;
    sch_write_addr_reg <= sch_wr_addr;
    sch_write_data_reg <= sch_wr_data;
    lm_write_bank_reg  <= !active_sel_reg;
    lm_write_addr_reg  <= lm_wr_addr;
    lm_write_data_reg  <= lm_wr_data;
  end

  // The sequencer's read of word 1 at dec_start is served from a copy of that word, since
  // the last registered write may land in the same bank on that cycle.
  reg [`FSL_INSTR_W-1:0] second_instr_reg;
  reg second_sel_reg;

  always @(posedge clk) begin
    if (rst) begin
      second_instr_reg <= {`FSL_INSTR_W{1'b0}};
      second_sel_reg   <= 1'b0;
    end else begin
      second_sel_reg <= dec_start;
      if (sch_wr_en && (sch_wr_addr == {{(SCH_AW - 1) {1'b0}}, 1'b1})) begin
        second_instr_reg <= sch_wr_data;
      end
    end
  end

  // schedule store, double buffered
  reg sch_rd_bank_reg;
  wire [2*`FSL_INSTR_W-1:0] sch_bank_rdata;

  always @(posedge clk) begin
    if (rst) begin
      sch_rd_bank_reg <= 1'b0;
    end else if (sch_rd_en) begin
      sch_rd_bank_reg <= active_sel_reg;
    end
  end

  // leaf-map store, double buffered
  wire [2*LM_W-1:0] lm_bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_store
      wire sch_write = sch_write_reg && (sch_write_bank_reg == bank);
      wire sch_read = sch_rd_en && !dec_start && (active_sel_reg == bank);
      wire lm_write = lm_write_reg && (lm_write_bank_reg == bank);
      wire lm_read = lm_rd_en && (active_sel_reg == bank);

      fsl_ram_sp #(
          .WIDTH(`FSL_INSTR_W),
          .DEPTH(SCH_DEPTH)
      ) u_sch (
          .clk(clk),
          .ce(sch_write || sch_read),
          .we(sch_write),
          .addr(sch_write ? sch_write_addr_reg : sch_rd_addr),
          .wdata(sch_write_data_reg),
          .rdata(sch_bank_rdata[bank*`FSL_INSTR_W+:`FSL_INSTR_W])
      );

      fsl_ram_sp #(
          .WIDTH(LM_W),
          .DEPTH(LM_DEPTH)
      ) u_lm (
          .clk(clk),
          .ce(lm_write || lm_read),
          .we(lm_write),
          .addr(lm_write ? lm_write_addr_reg : lm_rd_word),
          .wdata(lm_write_data_reg),
          .rdata(lm_bank_rdata[bank*LM_W+:LM_W])
      );
    end
  endgenerate

  wire [`FSL_INSTR_W-1:0] sch_ram_rdata = sch_rd_bank_reg ?
      sch_bank_rdata[`FSL_INSTR_W+:`FSL_INSTR_W] : sch_bank_rdata[0+:`FSL_INSTR_W];
  assign sch_rdata = second_sel_reg ? second_instr_reg : sch_ram_rdata;

  // channel store
  wire [VEC_W-1:0] ch_upper;
  wire [VEC_W-1:0] ch_lower;

  fsl_dec_chbuf #(
      .DEC_N_MAX(DEC_N_MAX),
      .CH_AW(CH_AW),
      .WORD_AW(CH_WORD_AW)
  ) u_chbuf (
      .clk(clk),
      .wr_en(ch_wr_en),
      .wr_buffer(!active_sel_reg),
      .wr_n_log(shadow_n_log_reg),
      .wr_addr(ch_wr_addr),
      .wr_data(ch_wr_data),
      .rd_en(ch_rd_en),
      .rd_buffer(active_sel_reg),
      .rd_word(ch_rd_word),
      .rd_upper(ch_upper),
      .rd_lower(ch_lower)
  );

  // fold beats: leaf types from the leaf map, u from fsl_psum
  reg lm_bank_reg;
  reg fold_valid_reg;
  reg [`FSL_LEAF_W-1:0] fold_leaf_reg;
  reg [FOLD_W*`FSL_LEAF_TYPE_W-1:0] fold_ltype_reg;
  wire [LM_W-1:0] lm_rdata = lm_bank_reg ? lm_bank_rdata[LM_W+:LM_W] : lm_bank_rdata[0+:LM_W];

  always @(posedge clk) begin
    if (rst) begin
      lm_bank_reg <= 1'b0;
      fold_valid_reg <= 1'b0;
      fold_leaf_reg <= {`FSL_LEAF_W{1'b0}};
    end else begin
      if (lm_rd_en) begin
        lm_bank_reg <= active_sel_reg;
      end
      fold_valid_reg <= fold_issue;
      if (fold_issue) begin
        fold_leaf_reg <= leaf + {4'd0, fold_beat, 3'd0};
      end
    end
  end

  always @(posedge clk) begin : b_fold_types
    integer lane;
    integer source;
    if (fold_issue) begin
      for (lane = 0; lane < FOLD_W; lane = lane + 1) begin
        // nodes under eight leaves sit inside one leaf-map word at leaf mod 8
        source = (stage < 4'd3) ? lane + {29'd0, leaf[2:0]} : lane;
        if (((stage >= 4'd3) || (lane < (1 << stage))) && (source < FOLD_W)) begin
          fold_ltype_reg[lane*`FSL_LEAF_TYPE_W+:`FSL_LEAF_TYPE_W] <=
              lm_rdata[source*`FSL_LMAP_W+`FSL_CIDX_W+:`FSL_LEAF_TYPE_W];
        end else begin
          fold_ltype_reg[lane*`FSL_LEAF_TYPE_W+:`FSL_LEAF_TYPE_W] <= `FSL_LEAF_FROZEN;
        end
      end
    end
  end

  // datapath
  wire [L*PE-1:0] beta;
  wire [L-1:0] pc_value;
  wire sel_valid;
  wire [L*SLOT_W-1:0] sel_parent;
  wire [L-1:0] sel_branch;
  wire [L-1:0] sel_live;
  wire split_valid;
  wire [L*PEN_W-1:0] split_pen0;
  wire [L*PEN_W-1:0] split_pen1;
  wire upd_valid;
  wire [L*PEN_W-1:0] upd_delta;
  wire [L*6-1:0] split_pos;
  wire [L-1:0] split_hard;
  wire [L*6-1:0] split_min_pos;
  wire [L*PE-1:0] node_hard;
  wire [L-1:0] node_parity;
  wire [L*6-1:0] node_min_pos;
  wire [L*FOLD_W-1:0] fold_u;
  wire [L-1:0] live;
  wire [L*`FSL_PM_W-1:0] metric;

  fsl_pe #(
      .LIST_SIZE(LIST_SIZE),
      .DEC_N_MAX(DEC_N_MAX),
      .SRAM_AW  (SRAM_AW)
  ) u_pe (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_start),
      .n_log(active_n_log_reg),
      .op(op),
      .stage(stage),
      .fg_load_reg(fg_load_reg),
      .fg_load_upper(fg_load_upper),
      .fg_load_lower(fg_load_lower),
      .fg_compute(fg_compute),
      .fg_use_chan(fg_use_chan),
      .fg_done(fg_done),
      .sram_ce(sram_ce),
      .sram_we(sram_we),
      .sram_addr(sram_addr),
      .ch_upper(ch_upper),
      .ch_lower(ch_lower),
      .beta(beta),
      .node_load(node_load),
      .pen_issue(pen_issue),
      .upd_issue(upd_issue),
      .x_init_node(x_init_node),
      .pc_value(pc_value),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .split_valid(split_valid),
      .split_pen0(split_pen0),
      .split_pen1(split_pen1),
      .upd_valid(upd_valid),
      .upd_delta(upd_delta),
      .split_pos(split_pos),
      .split_hard(split_hard),
      .split_min_pos(split_min_pos),
      .node_hard(node_hard),
      .node_parity(node_parity),
      .node_min_pos(node_min_pos)
  );

  fsl_psum #(
      .LIST_SIZE(LIST_SIZE),
      .DEC_N_MAX(DEC_N_MAX)
  ) u_psum (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_start),
      .n_log(active_n_log_reg),
      .op(op),
      .stage(stage),
      .leaf(leaf),
      .beta_load(beta_load),
      .beta_beat(beta_beat),
      .beta(beta),
      .combine(combine),
      .commit(commit),
      .x_init_zero(x_init_zero),
      .x_init_node(x_init_node),
      .x_set_pc(x_set_pc),
      .node_hard(node_hard),
      .node_parity(node_parity),
      .node_min_pos(node_min_pos),
      .pc_value(pc_value),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .split_pos(split_pos),
      .split_hard(split_hard),
      .split_min_pos(split_min_pos),
      .u_compute(u_compute),
      .fold_next(fold_next),
      .fold_u(fold_u)
  );

  // list management
  fsl_path #(
      .LIST_SIZE(LIST_SIZE)
  ) u_path (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_start),
      .upd_valid(upd_valid),
      .upd_delta(upd_delta),
      .split_valid(split_valid),
      .split_pen0(split_pen0),
      .split_pen1(split_pen1),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .sel_live(sel_live),
      .live(live),
      .metric(metric)
  );

  wire split_is_leaf = (op == `FSL_OP_LEAF);
  wire res_valid;
  wire res_check_error;

  fsl_crc #(
      .LIST_SIZE (LIST_SIZE),
      .DEC_UPLINK(DEC_UPLINK)
  ) u_crc (
      .clk(clk),
      .rst(rst),
      .load_start(load_start),
      .load_mode(load_mode),
      .load_a(load_a),
      .load_k(load_k),
      .load_crc_len(load_crc_len),
      .load_rnti(load_rnti),
      .load_rnti_count(load_rnti_count),
      .crc_ready(crc_ready),
      .dec_init(dec_start),
      .split_valid(split_valid),
      .split_ltype(split_is_leaf ? ltype : `FSL_LEAF_FROZEN),
      .split_cidx(split_is_leaf ? cidx : {`FSL_CIDX_W{1'b0}}),
      .split_leaf(leaf),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .sel_live(sel_live),
      .fold_valid(fold_valid_reg),
      .fold_leaf(fold_leaf_reg),
      .fold_ltype(fold_ltype_reg),
      .fold_u(fold_u),
      .pc_leaf(leaf),
      .pc_value(pc_value),
      .readout_start(readout_start),
      .live(live),
      .metric(metric),
      .res_valid(res_valid),
      .res_status(done_status),
      .res_payload(done_payload),
      .res_metric(done_metric),
      .res_rnti_index(done_rnti_index),
      .res_check_error(res_check_error)
  );

  assign done = seq_done;

endmodule
