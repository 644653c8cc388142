`include "fsl_defs.vh"

module fsl_lazy_formal #(
    parameter int LIST_SIZE = 2,
    parameter int DEC_N_MAX = 32
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    dec_start,
    input logic [                            28:0] first_instr,
    input logic [                             3:0] start_n_log,
    input logic [                   `FSL_K_W-1:0] start_k,
    input logic [                `FSL_INSTR_W-1:0] sch_rdata,
    input logic [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input logic [                   LIST_SIZE-1:0] sel_branch,
    input logic [                   LIST_SIZE-1:0] sel_live,
    input logic [                   LIST_SIZE-1:0] pc_value,
    input logic [ `FSL_PE_COUNT*`FSL_LLR_W-1:0]   ch_upper,
    input logic [ `FSL_PE_COUNT*`FSL_LLR_W-1:0]   ch_lower,
    input logic                                    choose_pe,
    input logic                                    choose_psum
);

  localparam int L = LIST_SIZE;
  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam int PE = `FSL_PE_COUNT;

  // sequencer with its legal schedule and timeline reference. the llr and
  // penalty datapath is cut: channel words and pc values are free, and fsl_path
  // is replaced by free selections below
  fsl_dec_seq_formal #(
      .N_LOG_MIN(3),
      .N_LOG_MAX(N_LOG_MAX),
      .COVERS(0)
  ) u_seq (
      .clk(clk),
      .rst(rst),
      .dec_start(dec_start),
      .first_instr(first_instr),
      .start_n_log(start_n_log),
      .start_k(start_k),
      .sch_rdata(sch_rdata)
  );

  wire [`FSL_N_LOG_W-1:0] n_log = u_seq.n_log_reg;
  wire [`FSL_OP_W-1:0] op = u_seq.dut.op;
  wire [3:0] stage = u_seq.dut.stage;
  wire [`FSL_LEAF_W-1:0] leaf = u_seq.dut.leaf;
  wire fg_load_reg = u_seq.dut.fg_load_reg;
  wire fg_load_upper = u_seq.dut.fg_load_upper;
  wire fg_load_lower = u_seq.dut.fg_load_lower;
  wire fg_compute = u_seq.dut.fg_compute;
  wire fg_use_chan = u_seq.dut.fg_use_chan;
  wire fg_done = u_seq.dut.fg_done;
  wire beta_load = u_seq.dut.beta_load;
  wire [2:0] beta_beat = u_seq.dut.beta_beat;
  wire sram_ce = u_seq.dut.sram_ce;
  wire sram_we = u_seq.dut.sram_we;
  wire sram_addr = u_seq.dut.sram_addr[0];
  wire node_load = u_seq.dut.node_load;
  wire pen_issue = u_seq.dut.pen_issue;
  wire upd_issue = u_seq.dut.upd_issue;
  wire x_init_zero = u_seq.dut.x_init_zero;
  wire x_init_node = u_seq.dut.x_init_node;
  wire x_set_pc = u_seq.dut.x_set_pc;
  wire combine = u_seq.dut.combine;
  wire commit = u_seq.dut.commit;
  wire u_compute = u_seq.dut.u_compute;
  wire fold_next = u_seq.dut.fold_next;

  // selections as fsl_path delivers them: two cycles after the split, parents
  // live, distinct candidates, min(L, 2 * live) survivors, a parent with a
  // surviving child keeps its own slot, dead slots copy themselves
  logic split_valid;
  logic split_d1;
  logic sel_valid;
  logic [L-1:0] live;

  always_ff @(posedge clk) begin
    if (rst) begin
      split_d1 <= 1'b0;
      sel_valid <= 1'b0;
      live <= '0;
    end else begin
      split_d1 <= split_valid;
      sel_valid <= split_d1;
      if (dec_start) live <= L'(1);
      else if (sel_valid) live <= sel_live;
    end
  end

  logic sel_ok;

  always_comb begin
    int live_before;
    int live_after;
    sel_ok = 1'b1;
    live_before = 0;
    live_after = 0;
    for (int i = 0; i < L; i++) begin
      live_before = live_before + int'(live[i]);
      live_after = live_after + int'(sel_live[i]);
      if (sel_live[i] && !live[sel_parent[i*SLOT_W+:SLOT_W]]) sel_ok = 1'b0;
      if (!sel_live[i] && (int'(sel_parent[i*SLOT_W+:SLOT_W]) != i || sel_branch[i])) sel_ok = 1'b0;
      if (sel_live[i] && !(sel_live[sel_parent[i*SLOT_W+:SLOT_W]] &&
                           sel_parent[sel_parent[i*SLOT_W+:SLOT_W]*SLOT_W+:SLOT_W] ==
                           sel_parent[i*SLOT_W+:SLOT_W]))
        sel_ok = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (sel_live[i] && sel_live[j] && sel_parent[i*SLOT_W+:SLOT_W] == sel_parent[j*SLOT_W+:SLOT_W] &&
            sel_branch[i] == sel_branch[j])
          sel_ok = 1'b0;
      end
    end
    if (live_after != ((2 * live_before < L) ? 2 * live_before : L)) sel_ok = 1'b0;
  end

  always_comb begin
    if (!rst && sel_valid) assume (sel_ok);
  end

  // engine units under test
  wire [L*PE-1:0] beta;
  wire [L*6-1:0] split_pos;
  wire [L-1:0] split_hard;
  wire [L*6-1:0] split_min_pos;
  wire [L*PE-1:0] node_hard;
  wire [L-1:0] node_parity;
  wire [L*6-1:0] node_min_pos;

  fsl_pe #(
      .LIST_SIZE(LIST_SIZE),
      .DEC_N_MAX(DEC_N_MAX),
      .SRAM_AW(1)
  ) u_pe (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_start),
      .n_log(n_log),
      .op(op),
      .stage(stage),
      .fg_load_reg({LIST_SIZE{fg_load_reg}}),
      .fg_load_upper({LIST_SIZE{fg_load_upper}}),
      .fg_load_lower({LIST_SIZE{fg_load_lower}}),
      .fg_compute({LIST_SIZE{fg_compute}}),
      .fg_use_chan({LIST_SIZE{fg_use_chan}}),
      .fg_done({LIST_SIZE{fg_done}}),
      .sram_ce({LIST_SIZE{sram_ce}}),
      .sram_we({LIST_SIZE{sram_we}}),
      .sram_addr({LIST_SIZE{sram_addr}}),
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
      .split_pen0(),
      .split_pen1(),
      .upd_valid(),
      .upd_delta(),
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
      .n_log(n_log),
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
      .fold_u()
  );

  // at one free write of the tracked stage the bank written by the tracked slot
  // is marked, and the mark follows that path's lineage through every
  // selection. a marked path must point at a bank that still holds the marked
  // content, so no path reads a bank stage that another path has written since
  // its pointer was copied

  // tracked stage and slot, free but fixed
  logic [3:0] track_stage;
  logic [SLOT_W-1:0] track_slot;

  always_ff @(posedge clk) begin
    track_stage <= track_stage;
    track_slot <= track_slot;
  end

  always_comb assume (int'(track_stage) < N_LOG_MAX);

  logic [SLOT_W-1:0] pe_ptr[L];
  logic [SLOT_W-1:0] psum_ptr[L];

  always_comb begin
    for (int l = 0; l < L; l++) begin
      pe_ptr[l] = u_pe.u_cross.ptr_row[l][track_stage*SLOT_W+:SLOT_W];
      psum_ptr[l] = u_psum.ptr_row[l][track_stage*SLOT_W+:SLOT_W];
    end
  end

  // stage banks: every slot writes its own bank of stage s - 1 while an f or g
  // at stage s computes, the pointers move at the end of the instruction
  wire pe_write = fg_compute && (stage <= 4'd7) && (stage == track_stage + 4'd1);
  wire pe_done = fg_done && (stage == track_stage + 4'd1);
  wire pe_read = (fg_load_reg || node_load) && (stage == track_stage) && (stage != n_log);

  logic pe_tracking;
  logic pe_window;
  logic [L-1:0] pe_mark;
  logic [L-1:0] pe_phys;
  logic [L-1:0] pe_mark_next;

  always_comb begin
    logic [L-1:0] written;
    written = pe_mark;
    if (pe_write) written = (!pe_tracking && choose_pe) ? L'(1) << track_slot : '0;
    pe_mark_next = written;
    if (sel_valid) begin
      for (int i = 0; i < L; i++) pe_mark_next[i] = written[sel_parent[i*SLOT_W+:SLOT_W]];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || dec_start) begin
      pe_tracking <= 1'b0;
      pe_window <= 1'b0;
      pe_mark <= '0;
      pe_phys <= '0;
    end else begin
      pe_mark <= pe_mark_next;
      if (pe_write) begin
        pe_tracking <= pe_tracking || choose_pe;
        pe_phys <= (!pe_tracking && choose_pe) ? L'(1) << track_slot : '0;
      end
      if (pe_done) pe_window <= 1'b0;
      else if (pe_write) pe_window <= 1'b1;
    end
  end

  // left partial sums: a left child's codeword goes into every slot's own
  // register of its stage, and the pointers move in the same cycle
  wire psum_write = u_psum.store && u_psum.store_left && (stage == track_stage);
  wire psum_read = (combine || beta_load) && (stage == track_stage + 4'd1);

  logic psum_tracking;
  logic [L-1:0] psum_mark;
  logic [L-1:0] psum_phys;
  logic [L-1:0] psum_mark_next;

  always_comb begin
    logic [L-1:0] written;
    written = psum_mark;
    if (psum_write) written = (!psum_tracking && choose_psum) ? L'(1) << track_slot : '0;
    psum_mark_next = written;
    if (sel_valid) begin
      for (int i = 0; i < L; i++) psum_mark_next[i] = written[sel_parent[i*SLOT_W+:SLOT_W]];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || dec_start) begin
      psum_tracking <= 1'b0;
      psum_mark <= '0;
      psum_phys <= '0;
    end else begin
      psum_mark <= psum_mark_next;
      if (psum_write) begin
        psum_tracking <= psum_tracking || choose_psum;
        psum_phys <= (!psum_tracking && choose_psum) ? L'(1) << track_slot : '0;
      end
    end
  end

  // checks over every slot
  logic pe_held;
  logic pe_read_ok;
  logic psum_held;
  logic psum_read_ok;
  logic foreign_read;
  logic psum_foreign_read;
  logic owners_live;

  always_comb begin
    pe_held = 1'b1;
    pe_read_ok = 1'b1;
    psum_held = 1'b1;
    psum_read_ok = 1'b1;
    foreign_read = 1'b0;
    psum_foreign_read = 1'b0;
    owners_live = 1'b1;
    for (int l = 0; l < L; l++) begin
      if (pe_mark[l] && !pe_phys[pe_window ? SLOT_W'(l) : pe_ptr[l]]) pe_held = 1'b0;
      if (live[l] && pe_mark[l] && !pe_phys[pe_ptr[l]]) pe_read_ok = 1'b0;
      if (psum_mark[l] && !psum_phys[psum_ptr[l]]) psum_held = 1'b0;
      if (live[l] && psum_mark[l] && !psum_phys[psum_ptr[l]]) psum_read_ok = 1'b0;
      if (live[l] && pe_mark[l] && int'(pe_ptr[l]) != l) foreign_read = 1'b1;
      if (live[l] && psum_mark[l] && int'(psum_ptr[l]) != l) psum_foreign_read = 1'b1;
      if (live[l] && !(live[pe_ptr[l]] && live[psum_ptr[l]])) owners_live = 1'b0;
    end
  end

  wire checking = u_seq.checking;
  wire split_in_flight = split_valid || split_d1 || sel_valid;
  wire split_op = (op == `FSL_OP_LEAF) || (op == `FSL_OP_REP) || (op == `FSL_OP_R1) ||
      (op == `FSL_OP_SPC);

  // no read of a bank stage while it is being written, and every read of a
  // marked path finds the marked content
  a_pe_no_read_in_write : assert property (@(posedge clk) !checking || !pe_read || !pe_window);
  a_pe_read : assert property (@(posedge clk) !checking || !pe_read || pe_read_ok);
  a_psum_read : assert property (@(posedge clk) !checking || !psum_read || psum_read_ok);

  // the same held at every cycle, which makes the reads inductive
  a_pe_held : assert property (@(posedge clk) !checking || pe_held);
  a_psum_held : assert property (@(posedge clk) !checking || psum_held);

  // every pointer of a live path names the bank of a live slot
  a_owner_live : assert property (@(posedge clk) !checking || owners_live);

  // selections land only inside the node instruction that split, never on a
  // partial-sum store and never while a stage is half written
  a_split_in_node : assert property (@(posedge clk)
      !checking || !split_in_flight || (u_seq.running && split_op));
  a_pe_window_scope : assert property (@(posedge clk)
      !checking || !pe_window ||
      (u_seq.running && (op == `FSL_OP_F || op == `FSL_OP_G) && stage == track_stage + 4'd1));
  a_sel_not_on_store : assert property (@(posedge clk)
      !checking || !sel_valid || !(u_psum.store || pe_window || fg_compute));

  always_comb begin
    if (checking) begin
      c_pe_foreign : cover (pe_read && foreign_read);
      c_psum_foreign : cover (psum_read && psum_foreign_read);
    end
  end

endmodule
