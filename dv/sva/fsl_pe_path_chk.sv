`include "fsl_defs.vh"

// stage selects, node registers and operands of one path
module fsl_pe_path_chk (
    input logic clk,
    input logic rst,
    input logic [3:0] stage,
    input logic fg_load_reg,
    input logic fg_compute,
    input logic fg_use_chan,
    input logic node_load,
    input logic [`FSL_NODE_LOG_MAX-1:0] read_stage,
    input logic [127*`FSL_LLR_W-1:0] stage_llr,
    input logic [`FSL_PE_COUNT*`FSL_LLR_W-1:0] node_llr,
    input logic [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_upper,
    input logic [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_lower,
    input logic [`FSL_PE_COUNT*`FSL_LLR_W-1:0] operand_upper,
    input logic [`FSL_PE_COUNT*`FSL_LLR_W-1:0] operand_lower
);

  localparam int LLR_W = `FSL_LLR_W;

  a_read_stage_predicted :
  assert property (@(posedge clk) disable iff (rst)
      fg_load_reg |-> read_stage == `FSL_NODE_LOG_MAX'(1) << (stage - 4'd1))
  else $error("%m reads stage one-hot %b at stage %0d", read_stage, stage);

  // first lane of the running stage whose node register differs from the own bank, or -1
  wire [`FSL_PE_COUNT-1:0] stage_valid = (stage >= 4'd6) ? '1 : ~('1 << (7'd1 << stage));
  int node_llr_miss;

  always_comb begin
    node_llr_miss = -1;
    for (int e = `FSL_PE_COUNT - 1; e >= 0; e--) begin
      if (stage_valid[e] &&
          node_llr[e*LLR_W+:LLR_W] != stage_llr[((1<<int'(stage))-1+e)*LLR_W+:LLR_W])
        node_llr_miss = e;
    end
  end

  a_node_llr_own :
  assert property (@(posedge clk) disable iff (rst) node_load |-> node_llr_miss < 0)
  else $error("%m node register %0d differs from its own stage %0d", node_llr_miss, stage);

  // F(s) and G(s) use the first 2^(s-1) lanes, all 64 from stage 7 on. Their operands
  // there are channel, f and g LLRs, all in [-127, +127], so the clamp of f_op for a
  // magnitude of 128 is never taken.
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};
  wire [`FSL_PE_COUNT-1:0] fg_lanes = (stage >= 4'd7) ? '1 : ~('1 << (7'd1 << (stage - 4'd1)));

  function automatic int operand_min_lane();
    for (int e = 0; e < `FSL_PE_COUNT; e++) begin
      logic [LLR_W-1:0] upper = fg_use_chan ? ch_upper[e*LLR_W+:LLR_W] :
          operand_upper[e*LLR_W+:LLR_W];
      logic [LLR_W-1:0] lower = fg_use_chan ? ch_lower[e*LLR_W+:LLR_W] :
          operand_lower[e*LLR_W+:LLR_W];
      if (fg_lanes[e] && (upper == LLR_MIN || lower == LLR_MIN)) return e;
    end
    return -1;
  endfunction

  a_operand_range :
  assert property (@(posedge clk) disable iff (rst) fg_compute |-> operand_min_lane() < 0)
  else $error("%m lane %0d operand is -128 at stage %0d", operand_min_lane(), stage);

endmodule

bind fsl_pe_path fsl_pe_path_chk u_fsl_pe_path_chk (
    .clk(clk),
    .rst(rst),
    .stage(stage),
    .fg_load_reg(fg_load_reg),
    .fg_compute(fg_compute),
    .fg_use_chan(fg_use_chan),
    .node_load(node_load),
    .read_stage(read_stage_reg),
    .stage_llr(stage_llr),
    .node_llr(node_llr),
    .ch_upper(ch_upper),
    .ch_lower(ch_lower),
    .operand_upper(operand_upper),
    .operand_lower(operand_lower)
);
