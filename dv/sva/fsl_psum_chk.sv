`include "fsl_defs.vh"

// partial-sum shadow: left children's codewords per path and stage, the right child
// waiting for its combine, and the version of the content in each slot's own left
// registers. a selection hands each child its parent's partial sums. every read of
// a live path through the pointer table must find its own content, and every
// combine must give (left xor right, right)
module fsl_psum_chk #(
    parameter int LIST_SIZE = 8,
    parameter int DEC_N_MAX = 512
) (
    input logic clk,
    input logic rst,
    input logic dec_start,
    input logic [`FSL_N_LOG_W-1:0] n_log,
    input logic [3:0] stage,
    input logic [`FSL_LEAF_W-1:0] leaf,
    input logic combine,
    input logic commit,
    input logic beta_load,
    input logic [2:0] beta_beat,
    input logic [LIST_SIZE*`FSL_PE_COUNT-1:0] beta,
    input logic sel_valid,
    input logic [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input logic [LIST_SIZE-1:0] live,
    input logic [$clog2(DEC_N_MAX)*$clog2(LIST_SIZE)-1:0] ptr_row[LIST_SIZE],
    input logic [((DEC_N_MAX/2 < `FSL_PE_COUNT) ? `FSL_PE_COUNT : DEC_N_MAX/2)-1:0] left_xbar[LIST_SIZE],
    input logic [((DEC_N_MAX/2 < `FSL_PE_COUNT) ? `FSL_PE_COUNT : DEC_N_MAX/2)-1:0] store_vec[LIST_SIZE],
    input logic [`FSL_PE_COUNT-1:0] x_reg[LIST_SIZE]
);

  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam int PE = `FSL_PE_COUNT;
  localparam int VIEW_W = (DEC_N_MAX / 2 < PE) ? PE : DEC_N_MAX / 2;
  localparam int UNWRITTEN = -1;
  localparam int NOTHING = -2;

  typedef logic [VIEW_W-1:0] view_t;

  function automatic view_t low_bits(int width);
    return (width >= VIEW_W) ? '1 : ~({VIEW_W{1'b1}} << width);
  endfunction

  // shadow state
  int stamp;
  int held[LIST_SIZE][N_LOG_MAX];
  int wanted[LIST_SIZE][N_LOG_MAX];
  view_t left_value[LIST_SIZE][N_LOG_MAX];
  view_t right_value[LIST_SIZE];
  int right_stage[LIST_SIZE];

  int next_held[LIST_SIZE][N_LOG_MAX];
  int written_wanted[LIST_SIZE][N_LOG_MAX];
  int next_wanted[LIST_SIZE][N_LOG_MAX];
  view_t written_left[LIST_SIZE][N_LOG_MAX];
  view_t next_left[LIST_SIZE][N_LOG_MAX];
  view_t written_right[LIST_SIZE];
  view_t next_right[LIST_SIZE];
  int written_right_stage[LIST_SIZE];
  int next_right_stage[LIST_SIZE];

  wire store = (combine || commit) && stage < n_log;
  wire to_left = ((leaf >> stage) & `FSL_LEAF_W'(1)) == '0;
  wire [3:0] below = stage - 4'd1;

  // codeword of the node that ends here: the node's own codeword, or for a combine
  // beta_s = (beta_left xor beta_right, beta_right) from the shadow
  function automatic view_t expected_store(int l);
    view_t half_left;
    view_t half_right;
    int half;
    if (!combine) return view_t'(x_reg[l]) & low_bits(1 << int'(stage));
    half = 1 << int'(below);
    half_left = left_value[l][int'(below)] & low_bits(half);
    half_right = right_value[l] & low_bits(half);
    return (half_left ^ half_right) | (half_right << half);
  endfunction

  always_comb begin
    next_held = held;
    written_wanted = wanted;
    written_left = left_value;
    written_right = right_value;
    written_right_stage = right_stage;
    if (store) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        if (to_left) begin
          next_held[l][int'(stage)] = stamp * LIST_SIZE + l;
          written_wanted[l][int'(stage)] = stamp * LIST_SIZE + l;
          written_left[l][int'(stage)] = expected_store(l);
        end else begin
          written_right[l] = expected_store(l);
          written_right_stage[l] = int'(stage);
        end
      end
    end
    next_wanted = written_wanted;
    next_left = written_left;
    next_right = written_right;
    next_right_stage = written_right_stage;
    if (sel_valid) begin
      for (int l = 0; l < LIST_SIZE; l++) begin
        next_wanted[l] = written_wanted[sel_parent[l*SLOT_W+:SLOT_W]];
        next_left[l] = written_left[sel_parent[l*SLOT_W+:SLOT_W]];
        next_right[l] = written_right[sel_parent[l*SLOT_W+:SLOT_W]];
        next_right_stage[l] = written_right_stage[sel_parent[l*SLOT_W+:SLOT_W]];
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
        right_stage[l] <= UNWRITTEN;
      end
    end else begin
      if (store && to_left) stamp <= stamp + 1;
      held <= next_held;
      wanted <= next_wanted;
      right_stage <= next_right_stage;
    end
    left_value  <= next_left;
    right_value <= next_right;
  end

  // checks over the live paths, each the first failing path or -1
  wire left_read = (combine || beta_load) && stage != 4'd0 && int'(stage) <= N_LOG_MAX;

  function automatic int owner_miss();
    int t;
    t = int'(below);
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (wanted[l][t] == UNWRITTEN ||
                      held[ptr_row[l][t*SLOT_W+:SLOT_W]][t] != wanted[l][t]))
        return l;
    end
    return -1;
  endfunction

  function automatic int value_miss();
    view_t mask;
    mask = low_bits(1 << int'(below));
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (left_xbar[l] & mask) != (left_value[l][int'(below)] & mask)) return l;
    end
    return -1;
  endfunction

  function automatic int combine_miss();
    view_t mask;
    mask = low_bits(1 << int'(stage));
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] && (right_stage[l] != int'(below) || (store_vec[l] & mask) != expected_store(l)))
        return l;
    end
    return -1;
  endfunction

  a_left_owner :
  assert property (@(posedge clk) disable iff (rst || dec_start) left_read |-> owner_miss() < 0)
  else
    $error(
        "path %0d reads left partial sums of stage %0d from slot %0d, which holds other content",
        owner_miss(),
        below,
        ptr_row[owner_miss()][int'(below)*SLOT_W+:SLOT_W]
    );

  a_left_value :
  assert property (@(posedge clk) disable iff (rst || dec_start) left_read |-> value_miss() < 0)
  else $error("path %0d reads wrong left partial sums at stage %0d", value_miss(), stage);

  a_combine :
  assert property (@(posedge clk) disable iff (rst || dec_start) combine && store |-> combine_miss() < 0)
  else
    $error("combine at stage %0d gives the wrong partial sums for path %0d", stage, combine_miss());

  // g operands one cycle after their load
  logic beta_check;
  logic [LIST_SIZE-1:0] beta_live;
  logic [LIST_SIZE*PE-1:0] beta_want;
  logic [PE-1:0] beta_mask;

  always_ff @(posedge clk) begin
    if (rst) begin
      beta_check <= 1'b0;
    end else begin
      beta_check <= beta_load && !dec_start && stage != 4'd0;
    end
    if (beta_load) begin
      beta_live <= live;
      beta_mask <= PE'(low_bits(1 << int'(below)) >> (int'(beta_beat) * PE));
      for (int l = 0; l < LIST_SIZE; l++) begin
        beta_want[l*PE+:PE] <= PE'(left_value[l][int'(below)] >> (int'(beta_beat) * PE));
      end
    end
  end

  function automatic int beta_miss();
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (beta_live[l] && ((beta[l*PE+:PE] ^ beta_want[l*PE+:PE]) & beta_mask) != '0) return l;
    end
    return -1;
  endfunction

  a_beta :
  assert property (@(posedge clk) disable iff (rst || dec_start) beta_check |-> beta_miss() < 0)
  else $error("g operand bits of path %0d differ from its left partial sums", beta_miss());

  c_foreign_left_read :
  cover property (@(posedge clk) left_read && live[1] &&
                  ptr_row[1][int'(below)*SLOT_W+:SLOT_W] != SLOT_W'(1));
  c_cascade :
  cover property (@(posedge clk) combine && store && !to_left);

endmodule

bind fsl_dec fsl_psum_chk #(
    .LIST_SIZE(LIST_SIZE),
    .DEC_N_MAX(DEC_N_MAX)
) u_fsl_psum_chk (
    .clk(clk),
    .rst(rst),
    .dec_start(dec_start),
    .n_log(active_n_log_reg),
    .stage(stage),
    .leaf(leaf),
    .combine(combine),
    .commit(commit),
    .beta_load(beta_load),
    .beta_beat(beta_beat),
    .beta(beta),
    .sel_valid(sel_valid),
    .sel_parent(sel_parent),
    .live(live),
    .ptr_row(u_psum.ptr_row),
    .left_xbar(u_psum.left_xbar),
    .store_vec(u_psum.store_vec),
    .x_reg(u_psum.x_reg)
);
