`include "fsl_defs.vh"

// lazy-copy checks
module fsl_pe_chk #(
    parameter int LIST_SIZE = 8,
    parameter int DEC_N_MAX = 512,
    parameter int SRAM_AW   = 3
) (
    input logic clk,
    input logic rst,
    input logic [`FSL_N_LOG_W-1:0] n_log,
    input logic [`FSL_OP_W-1:0] op,
    input logic [3:0] stage,
    input logic fg_load_reg,
    input logic fg_compute,
    input logic fg_done,
    input logic sram_ce,
    input logic sram_we,
    input logic [SRAM_AW-1:0] sram_addr,
    input logic node_load,
    input logic sel_valid,
    input logic [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input logic [$clog2(DEC_N_MAX)*$clog2(LIST_SIZE)-1:0] ptr_row[LIST_SIZE],
    input logic [LIST_SIZE-1:0] read_bank[LIST_SIZE],
    input logic [`FSL_PE_COUNT-1:0] node_valid
);

  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int N_LOG_MAX = $clog2(DEC_N_MAX);

  // stage held at an sram word: stage s >= 7 starts at word 2^(s-6) - 2
  function automatic int addr_stage(int address);
    for (int s = 7; s <= N_LOG_MAX; s++) begin
      if (address >= (1 << (s - 6)) - 2 && address < (1 << (s - 5)) - 2) return s;
    end
    return -1;
  endfunction

  wire  is_fg = (op == `FSL_OP_F) || (op == `FSL_OP_G);
  wire  sram_read = sram_ce && !sram_we;
  wire  sram_write = sram_ce && sram_we;
  wire  reg_write = fg_compute && (stage <= 4'd7);
  wire  reg_read = fg_load_reg || (node_load && (stage != n_log));

  // stage written by the running instruction
  logic write_open;
  int   write_stage;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_open  <= 1'b0;
      write_stage <= -1;
    end else if (fg_done) begin
      write_open <= 1'b0;
    end else if (sram_write || reg_write) begin
      write_open  <= 1'b1;
      write_stage <= int'(stage) - 1;
    end
  end

  a_sram_read_stage :
  assert property (@(posedge clk) disable iff (rst) sram_read |-> (is_fg && addr_stage(
      int'(sram_addr)
  ) == int'(stage) && stage < n_log))
  else $error("sram read of word %0d outside source stage %0d", sram_addr, stage);

  a_sram_write_stage :
  assert property (@(posedge clk) disable iff (rst) sram_write |-> (is_fg && addr_stage(
      int'(sram_addr)
  ) == int'(stage) - 1))
  else $error("sram write of word %0d outside stage %0d", sram_addr, stage - 1);

  a_no_sram_read_of_written_stage :
  assert property (@(posedge clk) disable iff (rst) (sram_read && write_open) |-> (addr_stage(
      int'(sram_addr)
  ) != write_stage))
  else $error("stage %0d read while it is being written", write_stage);

  a_no_reg_read_of_written_stage :
  assert property (@(posedge clk) disable iff (rst)
      (reg_read && write_open) |-> (int'(stage) != write_stage));

  a_write_below_read :
  assert property (@(posedge clk) disable iff (rst)
      (sram_write || reg_write) |-> (stage != 4'd0 && stage <= n_log));

  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_slot
    a_own_stage_after_write :
    assert property (@(posedge clk) disable iff (rst)
        (fg_done && stage != 4'd0) |=> (ptr_row[l][(int'($past(
        stage
    ))-1)*SLOT_W+:SLOT_W] == SLOT_W'(l)));
  end

  // the read selects, registered a cycle ahead, match the running stage and pointer rows
  wire stage_fetch = fg_load_reg || sram_read;
  wire [`FSL_PE_COUNT-1:0] stage_valid = (stage >= 4'd6) ? '1 : ~('1 << (7'd1 << stage));

  a_node_valid :
  assert property (@(posedge clk) disable iff (rst) node_load |-> node_valid == stage_valid);

  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_select
    a_read_bank_predicted :
    assert property (@(posedge clk) disable iff (rst)
        stage_fetch && int'(stage) < N_LOG_MAX |->
        read_bank[l] == LIST_SIZE'(1) << ptr_row[l][int'(stage)*SLOT_W+:SLOT_W])
    else $error("slot %0d reads bank one-hot %b at stage %0d", l, read_bank[l], stage);
  end

  // node registers hold only f and g results, so the root is always split by F
  a_no_root_node :
  assert property (@(posedge clk) disable iff (rst) node_load |-> stage != n_log)
  else $error("node instruction at the root, stage %0d", stage);

  c_sram_stage_write :
  cover property (@(posedge clk) sram_write);
  c_clone :
  cover property (@(posedge clk) sel_valid && sel_parent[SLOT_W+:SLOT_W] == 0);

endmodule

bind fsl_pe fsl_pe_chk #(
    .LIST_SIZE(LIST_SIZE),
    .DEC_N_MAX(DEC_N_MAX),
    .SRAM_AW  (SRAM_AW)
) u_fsl_pe_chk (
    .clk(clk),
    .rst(rst),
    .n_log(n_log),
    .op(op),
    .stage(stage),
    .fg_load_reg(fg_load_reg[0]),
    .fg_compute(fg_compute[0]),
    .fg_done(fg_done[0]),
    .sram_ce(sram_ce[0]),
    .sram_we(sram_we[0]),
    .sram_addr(sram_addr[SRAM_AW-1:0]),
    .node_load(node_load),
    .sel_valid(sel_valid),
    .sel_parent(sel_parent),
    .ptr_row(u_cross.ptr_row),
    .read_bank(u_cross.read_bank_reg),
    .node_valid(u_cross.node_valid_reg)
);

// ownership shadow: every f or g writes stage s - 1 of each slot's own bank and every
// node load fills each slot's own node registers with fresh content; a selection
// hands each child the content its parent must see. every read of a live path
// through the pointer tables must find that content
module fsl_pe_owner_chk #(
    parameter int LIST_SIZE = 8,
    parameter int DEC_N_MAX = 512
) (
    input logic clk,
    input logic rst,
    input logic dec_start,
    input logic [`FSL_N_LOG_W-1:0] n_log,
    input logic [`FSL_OP_W-1:0] op,
    input logic [3:0] stage,
    input logic fg_load_reg,
    input logic fg_load_upper,
    input logic fg_load_lower,
    input logic fg_done,
    input logic node_load,
    input logic pen_issue,
    input logic upd_issue,
    input logic sel_valid,
    input logic [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input logic [LIST_SIZE-1:0] live,
    input logic [$clog2(DEC_N_MAX)*$clog2(LIST_SIZE)-1:0] ptr_row[LIST_SIZE],
    input logic [$clog2(LIST_SIZE)-1:0] node_ptr[LIST_SIZE],
    input logic [6:0] split_count
);

  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam int UNWRITTEN = -1;
  localparam int NOTHING = -2;

  // content versions: held by bank and stage, wanted by path and stage
  int stamp;
  int held[LIST_SIZE][N_LOG_MAX];
  int wanted[LIST_SIZE][N_LOG_MAX];
  int node_held[LIST_SIZE];
  int node_wanted[LIST_SIZE];

  int next_held[LIST_SIZE][N_LOG_MAX];
  int next_wanted[LIST_SIZE][N_LOG_MAX];
  int written_wanted[LIST_SIZE][N_LOG_MAX];
  int next_node_held[LIST_SIZE];
  int next_node_wanted[LIST_SIZE];
  int written_node_wanted[LIST_SIZE];

  wire stage_write = fg_done && stage != 4'd0 && int'(stage) <= N_LOG_MAX;

  always_comb begin
    next_held = held;
    written_wanted = wanted;
    next_node_held = node_held;
    written_node_wanted = node_wanted;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (stage_write) begin
        next_held[l][int'(stage)-1] = stamp * LIST_SIZE + l;
        written_wanted[l][int'(stage)-1] = stamp * LIST_SIZE + l;
      end
      if (node_load) begin
        next_node_held[l] = stamp * LIST_SIZE + l;
        written_node_wanted[l] = stamp * LIST_SIZE + l;
      end
    end
    next_wanted = written_wanted;
    next_node_wanted = written_node_wanted;
    if (sel_valid) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        next_wanted[l] = written_wanted[sel_parent[l*SLOT_W+:SLOT_W]];
        next_node_wanted[l] = written_node_wanted[sel_parent[l*SLOT_W+:SLOT_W]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || dec_start) begin
      stamp <= 0;
      for (int l = 0; l < LIST_SIZE; l++) begin
        for (int t = 0; t < N_LOG_MAX; t++) begin
          held[l][t]   <= NOTHING;
          wanted[l][t] <= UNWRITTEN;
        end
        node_held[l]   <= NOTHING;
        node_wanted[l] <= UNWRITTEN;
      end
    end else begin
      if (stage_write || node_load) stamp <= stamp + 1;
      held <= next_held;
      wanted <= next_wanted;
      node_held <= next_node_held;
      node_wanted <= next_node_wanted;
    end
  end

  // first live path whose read misses its content, or -1
  function automatic int stage_miss();
    int t;
    t = int'(stage);
    if (t >= N_LOG_MAX) return LIST_SIZE;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (wanted[l][t] == UNWRITTEN ||
                      held[ptr_row[l][t*SLOT_W+:SLOT_W]][t] != wanted[l][t]))
        return l;
    end
    return -1;
  endfunction

  function automatic int node_miss(bit through_pointer);
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (node_wanted[l] == UNWRITTEN ||
                      node_held[through_pointer ? int'(node_ptr[l]) : l] != node_wanted[l]))
        return l;
    end
    return -1;
  endfunction

  wire stage_read = (fg_load_reg || fg_load_upper || fg_load_lower || node_load) && stage != n_log;

  a_stage_read_owner :
  assert property (@(posedge clk) disable iff (rst || dec_start) stage_read |-> stage_miss() < 0)
  else
    $error(
        "path %0d reads stage %0d from bank %0d, which no longer holds its content",
        stage_miss(),
        stage,
        ptr_row[stage_miss()][int'(stage)*SLOT_W+:SLOT_W]
    );

  // split penalties read the node registers through the node pointers
  a_node_read_owner :
  assert property (@(posedge clk) disable iff (rst || dec_start)
      pen_issue && !node_load |-> node_miss(
      1'b1
  ) < 0)
  else
    $error(
        "path %0d reads node registers of slot %0d, which hold other content",
        node_miss(
            1'b1
        ),
        node_ptr[node_miss(
            1'b1
        )]
    );

  // metric updates read each slot's own node registers
  a_node_update_owner :
  assert property (@(posedge clk) disable iff (rst || dec_start)
      upd_issue && !node_load |-> node_miss(
      1'b0
  ) < 0)
  else $error("path %0d updates its metric from node registers it does not own", node_miss(1'b0));

  // a full list where one parent keeps both children at a node's first split, so its
  // copy lands in a live slot whose node registers and x hold another path's node
  function automatic bit copy_to_other_slot();
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (int'(sel_parent[l*SLOT_W+:SLOT_W]) != l) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire first_split_copy = sel_valid && split_count == '0 && &live && copy_to_other_slot();

  c_r1_first_split_copy :
  cover property (@(posedge clk) first_split_copy && op == `FSL_OP_R1);
  c_spc_first_split_copy :
  cover property (@(posedge clk) first_split_copy && op == `FSL_OP_SPC);

  c_foreign_stage_read :
  cover property (@(posedge clk) stage_read && live[1] && int'(stage) < N_LOG_MAX &&
                  ptr_row[1][int'(stage)*SLOT_W+:SLOT_W] != SLOT_W'(1));

endmodule

bind fsl_dec fsl_pe_owner_chk #(
    .LIST_SIZE(LIST_SIZE),
    .DEC_N_MAX(DEC_N_MAX)
) u_fsl_pe_owner_chk (
    .clk(clk),
    .rst(rst),
    .dec_start(dec_start),
    .n_log(active_n_log_reg),
    .op(op),
    .stage(stage),
    .fg_load_reg(fg_load_reg[0]),
    .fg_load_upper(fg_load_upper[0]),
    .fg_load_lower(fg_load_lower[0]),
    .fg_done(fg_done[0]),
    .node_load(node_load),
    .pen_issue(pen_issue),
    .upd_issue(upd_issue),
    .sel_valid(sel_valid),
    .sel_parent(sel_parent),
    .live(live),
    .ptr_row(u_pe.u_cross.ptr_row),
    .node_ptr(u_pe.u_cross.node_ptr),
    .split_count(u_pe.u_cross.split_count_reg)
);
