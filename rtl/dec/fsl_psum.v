`include "fsl_defs.vh"

module fsl_psum #(
    parameter LIST_SIZE = 8,
    parameter DEC_N_MAX = 512
) (
    input clk,
    input rst,
    input dec_init,

    input [`FSL_N_LOG_W-1:0] n_log,
    input [`FSL_OP_W-1:0] op,
    input [3:0] stage,
    input [`FSL_LEAF_W-1:0] leaf,

    input beta_load,
    input [2:0] beta_beat,
    output [LIST_SIZE*`FSL_PE_COUNT-1:0] beta,

    input combine,
    input commit,
    input x_init_zero,
    input x_init_node,
    input x_set_pc,
    input [LIST_SIZE*`FSL_PE_COUNT-1:0] node_hard,
    input [LIST_SIZE-1:0] node_parity,
    input [LIST_SIZE*6-1:0] node_min_pos,
    input [LIST_SIZE-1:0] pc_value,

    input sel_valid,
    input [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input [LIST_SIZE-1:0] sel_branch,
    input [LIST_SIZE*6-1:0] split_pos,
    input [LIST_SIZE-1:0] split_hard,
    input [LIST_SIZE*6-1:0] split_min_pos,

    input u_compute,
    input fold_next,
    output [LIST_SIZE*`FSL_FOLD_LEAVES-1:0] fold_u
);

  localparam L = LIST_SIZE;
  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam PE = `FSL_PE_COUNT;
  localparam HALF_W = DEC_N_MAX / 2;
  localparam VIEW_W = (HALF_W < PE) ? PE : HALF_W;
  localparam PTR_W = N_LOG_MAX * SLOT_W;
  localparam FOLD_W = `FSL_FOLD_LEAVES;

  function automatic [PE-1:0] polar_transform;
    input [PE-1:0] bits;
    integer span;
    integer index;
    begin
      polar_transform = bits;
      for (span = 1; span < PE; span = span * 2) begin
        for (index = 0; index < PE; index = index + 1) begin
          if ((index & span) == 0) begin
            polar_transform[index] = polar_transform[index] ^ polar_transform[index+span];
          end
        end
      end
    end
  endfunction

  reg [HALF_W-1:0] right_bits[0:L-1];
  reg [PTR_W-1:0] ptr_row[0:L-1];
  reg [PE-1:0] x_reg[0:L-1];
  reg [PE-1:0] u_reg[0:L-1];
  reg [FOLD_W-1:0] fold_u_reg[0:L-1];
  reg [PE-1:0] beta_reg[0:L-1];

  // codeword stored at the end of a node or combine
  wire [3:0] below = stage - 1'b1;
  wire [PE-1:0] node_mask = (stage >= 4'd6) ? {PE{1'b1}} : ~({PE{1'b1}} << (7'd1 << stage));
  wire store = (combine || commit) && (stage < n_log);
  wire store_left = ((leaf >> stage) & 10'd1) == 10'd0;
  wire [VIEW_W-1:0] low_mask = ~({VIEW_W{1'b1}} << (11'd1 << below));
  wire [VIEW_W-1:0] pair_mask = ~({VIEW_W{1'b1}} << (11'd2 << below));
  wire [L*VIEW_W-1:0] left_view;
  reg [VIEW_W-1:0] left_xbar[0:L-1];
  reg [VIEW_W-1:0] store_vec[0:L-1];

  always @* begin : b_store
    integer slot;
    reg [VIEW_W-1:0] right_wide;
    for (slot = 0; slot < L; slot = slot + 1) begin
      right_wide = {VIEW_W{1'b0}};
      right_wide[HALF_W-1:0] = right_bits[slot];
      if (combine) begin
        store_vec[slot] = ((left_xbar[slot] ^ right_wide) & low_mask) |
            ((right_wide << (11'd1 << below)) & pair_mask & ~low_mask);
      end else begin
        store_vec[slot] = {VIEW_W{1'b0}};
        store_vec[slot][PE-1:0] = x_reg[slot] & node_mask;
      end
    end
  end

  // left partial sums, one register per slot and stage
  genvar store_slot;
  genvar store_stage;
  generate
    for (store_slot = 0; store_slot < L; store_slot = store_slot + 1) begin : g_left
      wire [N_LOG_MAX*VIEW_W-1:0] stage_view;
      reg [VIEW_W-1:0] merged_view;

      for (store_stage = 0; store_stage < N_LOG_MAX; store_stage = store_stage + 1) begin : g_stage
        localparam WIDTH = 1 << store_stage;
        reg [WIDTH-1:0] bits;

        always @(posedge clk) begin
          if (store && store_left && (stage == store_stage)) begin
            bits <= store_vec[store_slot][WIDTH-1:0];
          end
        end

        if (WIDTH < VIEW_W) begin : g_pad
          assign stage_view[store_stage*VIEW_W+:VIEW_W] = (below == store_stage) ?
              {{(VIEW_W - WIDTH) {1'b0}}, bits} : {VIEW_W{1'b0}};
        end else begin : g_full
          assign stage_view[store_stage*VIEW_W+:VIEW_W] = (below == store_stage) ? bits :
              {VIEW_W{1'b0}};
        end
      end

      always @* begin : b_view
        integer view_stage;
        reg [VIEW_W-1:0] merged;
        merged = {VIEW_W{1'b0}};
        for (view_stage = 0; view_stage < N_LOG_MAX; view_stage = view_stage + 1) begin
          merged = merged | stage_view[view_stage*VIEW_W+:VIEW_W];
        end
        merged_view = merged;
      end

      assign left_view[store_slot*VIEW_W+:VIEW_W] = merged_view;
    end
  endgenerate

  // left partial sums of stage s-1 through the pointer table
  always @* begin : b_left_xbar
    integer slot;
    reg [SLOT_W-1:0] source;
    for (slot = 0; slot < L; slot = slot + 1) begin
      source = {SLOT_W{1'b0}};
      if ({28'd0, below} < N_LOG_MAX) begin
        source = ptr_row[slot][below*SLOT_W+:SLOT_W];
      end
      left_xbar[slot] = left_view[source*VIEW_W+:VIEW_W];
    end
  end

  // pointer table
  reg [PTR_W-1:0] ptr_identity[0:L-1];

  always @* begin : b_identity
    integer slot;
    integer part;
    for (slot = 0; slot < L; slot = slot + 1) begin
      for (part = 0; part < N_LOG_MAX; part = part + 1) begin
        ptr_identity[slot][part*SLOT_W+:SLOT_W] = slot[SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin : b_pointers
    integer slot;
    if (rst) begin
      for (slot = 0; slot < L; slot = slot + 1) begin
        ptr_row[slot] <= ptr_identity[slot];
      end
    end else begin
      for (slot = 0; slot < L; slot = slot + 1) begin
        if (dec_init) begin
          ptr_row[slot] <= ptr_identity[slot];
        end else if (sel_valid) begin
          ptr_row[slot] <= ptr_row[sel_parent[slot*SLOT_W+:SLOT_W]];
        end else if (store && store_left) begin
          ptr_row[slot][stage*SLOT_W+:SLOT_W] <= slot[SLOT_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin : b_right
    integer slot;
    for (slot = 0; slot < L; slot = slot + 1) begin
      if (store && !store_left) begin
        right_bits[slot] <= store_vec[slot][HALF_W-1:0];
      end
    end
  end

  // node codeword per slot
  always @(posedge clk) begin : b_codeword
    integer slot;
    reg [SLOT_W-1:0] parent;
    reg [PE-1:0] word;
    reg [PE-1:0] flip;
    for (slot = 0; slot < L; slot = slot + 1) begin
      parent = sel_parent[slot*SLOT_W+:SLOT_W];
      if (x_init_zero) begin
        x_reg[slot] <= {PE{1'b0}};
      end else if (x_init_node) begin
        flip = {PE{1'b0}};
        if ((op == `FSL_OP_SPC) && node_parity[slot]) begin
          flip[node_min_pos[slot*6+:6]] = 1'b1;
        end
        x_reg[slot] <= node_hard[slot*PE+:PE] ^ flip;
      end else if (x_set_pc) begin
        x_reg[slot] <= {{(PE - 1) {1'b0}}, pc_value[slot]};
      end else if (sel_valid) begin
        if (op == `FSL_OP_REP) begin
          x_reg[slot] <= {PE{sel_branch[slot]}};
        end else begin
          word = x_reg[parent];
          word[split_pos[parent*6+:6]] = sel_branch[slot];
          if ((op == `FSL_OP_SPC) && (sel_branch[slot] != split_hard[parent])) begin
            word[split_min_pos[parent*6+:6]] = !word[split_min_pos[parent*6+:6]];
          end
          x_reg[slot] <= word;
        end
      end
    end
  end

  // u = x * G of the node, sent eight leaves per beat
  always @(posedge clk) begin : b_fold
    integer slot;
    reg [PE-1:0] u_word;
    for (slot = 0; slot < L; slot = slot + 1) begin
      if (u_compute) begin
        u_word = polar_transform(x_reg[slot] & node_mask);
        fold_u_reg[slot] <= u_word[FOLD_W-1:0];
        u_reg[slot] <= u_word >> FOLD_W;
      end else if (fold_next) begin
        fold_u_reg[slot] <= u_reg[slot][FOLD_W-1:0];
        u_reg[slot] <= u_reg[slot] >> FOLD_W;
      end
    end
  end

  // g operand bits for one beat
  always @(posedge clk) begin : b_beta
    integer slot;
    if (beta_load) begin
      for (slot = 0; slot < L; slot = slot + 1) begin
        beta_reg[slot] <= left_xbar[slot][beta_beat*PE+:PE];
      end
    end
  end

  genvar out_slot;
  generate
    for (out_slot = 0; out_slot < L; out_slot = out_slot + 1) begin : g_out
      assign beta[out_slot*PE+:PE] = beta_reg[out_slot];
      assign fold_u[out_slot*FOLD_W+:FOLD_W] = fold_u_reg[out_slot];
    end
  endgenerate

endmodule
