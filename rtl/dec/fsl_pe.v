`include "fsl_defs.vh"

module fsl_pe #(
    parameter LIST_SIZE = 8,
    parameter DEC_N_MAX = 512,
    parameter SRAM_AW   = 3
) (
    input clk,
    input rst,
    input dec_init,

    input [`FSL_N_LOG_W-1:0] n_log,
    input [`FSL_OP_W-1:0] op,
    input [3:0] stage,

    // f and g
    input [LIST_SIZE-1:0] fg_load_reg,
    input [LIST_SIZE-1:0] fg_load_upper,
    input [LIST_SIZE-1:0] fg_load_lower,
    input [LIST_SIZE-1:0] fg_compute,
    input [LIST_SIZE-1:0] fg_use_chan,
    input [LIST_SIZE-1:0] fg_done,
    input [LIST_SIZE-1:0] sram_ce,
    input [LIST_SIZE-1:0] sram_we,
    input [LIST_SIZE*SRAM_AW-1:0] sram_addr,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_upper,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_lower,
    input [LIST_SIZE*`FSL_PE_COUNT-1:0] beta,

    // nodes
    input node_load,
    input pen_issue,
    input upd_issue,
    input x_init_node,
    input [LIST_SIZE-1:0] pc_value,

    // selection
    input sel_valid,
    input [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input [LIST_SIZE-1:0] sel_branch,

    output split_valid,
    output [LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    output [LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    output upd_valid,
    output [LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,

    output [LIST_SIZE*6-1:0] split_pos,
    output [LIST_SIZE-1:0] split_hard,
    output [LIST_SIZE*6-1:0] split_min_pos,
    output [LIST_SIZE*`FSL_PE_COUNT-1:0] node_hard,
    output [LIST_SIZE-1:0] node_parity,
    output [LIST_SIZE*6-1:0] node_min_pos
);

  localparam L = LIST_SIZE;
  localparam N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam PE = `FSL_PE_COUNT;
  localparam LLR_W = `FSL_LLR_W;
  localparam VEC_W = PE * LLR_W;
  localparam PEN_W = `FSL_PEN_W;

  // between the cross-path logic and the paths
  wire [L*VEC_W-1:0] xbar_upper;
  wire [L*VEC_W-1:0] xbar_lower;
  wire [L*VEC_W-1:0] xbar_sram;
  wire [L*VEC_W-1:0] view_upper;
  wire [L*VEC_W-1:0] view_lower;
  wire [L*VEC_W-1:0] sram_rdata;
  wire [L*N_LOG_MAX-1:0] write_stage;
  wire [VEC_W-1:0] node_llr[0:L-1];
  wire [L*LLR_W-1:0] node_first_llr;
  wire [PE-1:0] node_valid;
  wire node_step1;

  // between the cross-path logic and the node modules
  wire [L*2*LLR_W-1:0] node_mag_low;
  wire [L*2-1:0] node_hard_low;
  wire [L*PEN_W-1:0] sum_neg;
  wire [L*PEN_W-1:0] sum_pos;
  wire [L*9-1:0] min_abs;
  wire [L-1:0] parity;
  wire [L*LLR_W-1:0] node_min_abs;

  fsl_pe_cross #(
      .LIST_SIZE(LIST_SIZE),
      .DEC_N_MAX(DEC_N_MAX)
  ) u_cross (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_init),
      .op(op),
      .stage(stage),
      .fg_compute(fg_compute[0]),
      .fg_done(fg_done),
      .node_load(node_load),
      .pen_issue(pen_issue),
      .upd_issue(upd_issue),
      .x_init_node(x_init_node),
      .pc_value(pc_value),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .view_upper(view_upper),
      .view_lower(view_lower),
      .sram_rdata(sram_rdata),
      .write_stage(write_stage),
      .node_first_llr(node_first_llr),
      .node_mag_low(node_mag_low),
      .node_hard_low(node_hard_low),
      .sum_neg(sum_neg),
      .sum_pos(sum_pos),
      .min_abs(min_abs),
      .parity(parity),
      .node_min_abs(node_min_abs),
      .node_min_pos(node_min_pos),
      .node_parity(node_parity),
      .xbar_upper(xbar_upper),
      .xbar_lower(xbar_lower),
      .xbar_sram(xbar_sram),
      .node_valid(node_valid),
      .node_step1(node_step1),
      .split_valid(split_valid),
      .split_pen0(split_pen0),
      .split_pen1(split_pen1),
      .upd_valid(upd_valid),
      .upd_delta(upd_delta),
      .split_pos(split_pos),
      .split_hard(split_hard),
      .split_min_pos(split_min_pos)
  );

  // paths
  genvar path;
  generate
    for (path = 0; path < L; path = path + 1) begin : g_path
      fsl_pe_path #(
          .DEC_N_MAX(DEC_N_MAX),
          .SRAM_AW  (SRAM_AW)
      ) u_path (
          .clk(clk),
          .rst(rst),
          .op(op),
          .stage(stage),
          .fg_load_reg(fg_load_reg[path]),
          .fg_load_upper(fg_load_upper[path]),
          .fg_load_lower(fg_load_lower[path]),
          .fg_compute(fg_compute[path]),
          .fg_use_chan(fg_use_chan[path]),
          .fg_done(fg_done[path]),
          .sram_ce(sram_ce[path]),
          .sram_we(sram_we[path]),
          .sram_addr(sram_addr[path*SRAM_AW+:SRAM_AW]),
          .ch_upper(ch_upper),
          .ch_lower(ch_lower),
          .beta(beta[path*PE+:PE]),
          .node_load(node_load),
          .xbar_upper(xbar_upper[path*VEC_W+:VEC_W]),
          .xbar_lower(xbar_lower[path*VEC_W+:VEC_W]),
          .xbar_sram(xbar_sram[path*VEC_W+:VEC_W]),
          .view_upper(view_upper[path*VEC_W+:VEC_W]),
          .view_lower(view_lower[path*VEC_W+:VEC_W]),
          .sram_rdata(sram_rdata[path*VEC_W+:VEC_W]),
          .write_stage(write_stage[path*N_LOG_MAX+:N_LOG_MAX]),
          .node_llr(node_llr[path])
      );

      fsl_pe_node u_node (
          .clk(clk),
          .op(op),
          .node_load(node_load),
          .node_step1(node_step1),
          .sel_valid(sel_valid),
          .node_llr(node_llr[path]),
          .node_valid(node_valid),
          .node_mag_low(node_mag_low[path*2*LLR_W+:2*LLR_W]),
          .node_hard(node_hard[path*PE+:PE]),
          .sum_neg(sum_neg[path*PEN_W+:PEN_W]),
          .sum_pos(sum_pos[path*PEN_W+:PEN_W]),
          .min_abs(min_abs[path*9+:9]),
          .parity(parity[path]),
          .node_min_abs(node_min_abs[path*LLR_W+:LLR_W]),
          .node_min_pos(node_min_pos[path*6+:6]),
          .node_parity(node_parity[path])
      );

      assign node_first_llr[path*LLR_W+:LLR_W] = node_llr[path][LLR_W-1:0];
      assign node_hard_low[path*2+:2] = node_hard[path*PE+:2];
    end
  endgenerate

endmodule
