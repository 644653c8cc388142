`include "fsl_defs.vh"

// lazy-copy checks
module fsl_pe_chk #(
    parameter int LIST_SIZE = 8,
    parameter int DEC_N_MAX = 512,
    parameter int SRAM_AW   = 3
) (
    input logic clk,
    input logic rst,
    input logic dec_init,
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
    input logic [$clog2(LIST_SIZE)-1:0] node_ptr[LIST_SIZE]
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

  // ancestry: which slot last wrote each stage for each slot's history
  logic [SLOT_W-1:0] ancestor[LIST_SIZE][N_LOG_MAX];
  logic [SLOT_W-1:0] node_ancestor[LIST_SIZE];

  always_ff @(posedge clk) begin
    if (rst || dec_init) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        for (int t = 0; t < N_LOG_MAX; t++) ancestor[l][t] <= SLOT_W'(l);
        node_ancestor[l] <= SLOT_W'(l);
      end
    end else begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (sel_valid) begin
          for (int t = 0; t < N_LOG_MAX; t++) begin
            ancestor[l][t] <= ancestor[sel_parent[l*SLOT_W+:SLOT_W]][t];
          end
          node_ancestor[l] <= node_ancestor[sel_parent[l*SLOT_W+:SLOT_W]];
        end else if (fg_done && stage != 4'd0) begin
          ancestor[l][stage-1] <= SLOT_W'(l);
        end
        if (node_load) begin
          node_ancestor[l] <= SLOT_W'(l);
        end
      end
    end
  end

  for (genvar l = 0; l < LIST_SIZE; l++) begin : g_slot
    for (genvar t = 0; t < N_LOG_MAX; t++) begin : g_stage
      a_pointer_follows_ancestry :
      assert property (@(posedge clk) disable iff (rst || dec_init)
          ptr_row[l][t*SLOT_W+:SLOT_W] == ancestor[l][t])
      else
        $error(
            "slot %0d stage %0d points at bank %0d, ancestry says %0d",
            l,
            t,
            ptr_row[l][t*SLOT_W+:SLOT_W],
            ancestor[l][t]
        );
    end

    a_node_pointer_follows_ancestry :
    assert property (@(posedge clk) disable iff (rst || dec_init) node_ptr[l] == node_ancestor[l]);

    a_own_stage_after_write :
    assert property (@(posedge clk) disable iff (rst)
        (fg_done && stage != 4'd0) |=> (ptr_row[l][($past(
        stage
    )-1)*SLOT_W+:SLOT_W] == SLOT_W'(l)));
  end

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
    .dec_init(dec_init),
    .n_log(n_log),
    .op(op),
    .stage(stage),
    .fg_load_reg(fg_load_reg),
    .fg_compute(fg_compute),
    .fg_done(fg_done),
    .sram_ce(sram_ce),
    .sram_we(sram_we),
    .sram_addr(sram_addr),
    .node_load(node_load),
    .sel_valid(sel_valid),
    .sel_parent(sel_parent),
    .ptr_row(ptr_row),
    .node_ptr(node_ptr)
);
