`include "fsl_defs.vh"

module fsl_pe_node (
    input clk,

    input [`FSL_OP_W-1:0] op,
    input node_load,
    input node_step1,
    input sel_valid,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] node_llr,
    input [`FSL_PE_COUNT-1:0] node_valid,

    output [2*`FSL_LLR_W-1:0] node_mag_low,
    output [`FSL_PE_COUNT-1:0] node_hard,
    output reg [`FSL_PEN_W-1:0] sum_neg,
    output reg [`FSL_PEN_W-1:0] sum_pos,
    output reg [8:0] min_abs,
    output reg parity,
    output reg [`FSL_LLR_W-1:0] node_min_abs,
    output reg [5:0] node_min_pos,
    output reg node_parity
);

  localparam PE = `FSL_PE_COUNT;
  localparam LLR_W = `FSL_LLR_W;
  localparam MAG_W = 8;
  localparam PEN_W = `FSL_PEN_W;
  localparam GROUPS = 8;
  localparam GROUP_W = 11;

  function automatic [MAG_W-1:0] mag_of;
    input [LLR_W-1:0] value;
    begin
      mag_of = value[LLR_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  reg [PE*MAG_W-1:0] node_mag;
  reg [PE-1:0] node_h;
  reg [GROUP_W-1:0] red_neg[0:GROUPS-1];
  reg [GROUP_W-1:0] red_pos[0:GROUPS-1];
  reg [8:0] red_min[0:GROUPS-1];
  reg [2:0] red_idx[0:GROUPS-1];
  reg [GROUPS-1:0] red_par;

  // first-level reductions over groups of eight node llrs
  reg [GROUP_W-1:0] group_neg[0:GROUPS-1];
  reg [GROUP_W-1:0] group_pos[0:GROUPS-1];
  reg [8:0] group_min[0:GROUPS-1];
  reg [2:0] group_idx[0:GROUPS-1];
  reg group_par[0:GROUPS-1];

  always @* begin : b_group
    integer group;
    integer lane;
    integer node;
    reg [LLR_W-1:0] value;
    reg [GROUP_W-1:0] tree_neg[1:15];
    reg [GROUP_W-1:0] tree_pos[1:15];
    reg [8:0] tree_min[1:15];
    reg [2:0] tree_idx[1:15];
    reg tree_par[1:15];
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        value = node_llr[(group*8+lane)*LLR_W+:LLR_W];
        tree_neg[8+lane] = {GROUP_W{1'b0}};
        tree_pos[8+lane] = {GROUP_W{1'b0}};
        tree_min[8+lane] = 9'h1ff;
        tree_par[8+lane] = 1'b0;
        if (node_valid[group*8+lane]) begin
          if (value[LLR_W-1]) tree_neg[8+lane] = {{(GROUP_W - MAG_W) {1'b0}}, mag_of(value)};
          else tree_pos[8+lane] = {{(GROUP_W - MAG_W) {1'b0}}, mag_of(value)};
          tree_min[8+lane] = {1'b0, mag_of(value)};
          tree_par[8+lane] = value[LLR_W-1];
        end
        tree_idx[8+lane] = lane[2:0];
      end
      for (node = 7; node >= 1; node = node - 1) begin
        tree_neg[node] = tree_neg[2*node] + tree_neg[2*node+1];
        tree_pos[node] = tree_pos[2*node] + tree_pos[2*node+1];
        tree_par[node] = tree_par[2*node] ^ tree_par[2*node+1];
        if (tree_min[2*node+1] < tree_min[2*node]) begin
          tree_min[node] = tree_min[2*node+1];
          tree_idx[node] = tree_idx[2*node+1];
        end else begin
          tree_min[node] = tree_min[2*node];
          tree_idx[node] = tree_idx[2*node];
        end
      end
      group_neg[group] = tree_neg[1];
      group_pos[group] = tree_pos[1];
      group_min[group] = tree_min[1];
      group_idx[group] = tree_idx[1];
      group_par[group] = tree_par[1];
    end
  end

  // node reductions, second half, as balanced trees with the lower index winning a tie
  reg [5:0] min_pos;

  always @* begin : b_reduce
    integer group;
    integer node;
    reg [PEN_W-1:0] tree_neg[1:2*GROUPS-1];
    reg [PEN_W-1:0] tree_pos[1:2*GROUPS-1];
    reg [8:0] tree_min[1:2*GROUPS-1];
    reg [5:0] tree_pos_min[1:2*GROUPS-1];
    for (group = 0; group < GROUPS; group = group + 1) begin
      tree_neg[GROUPS+group] = {{(PEN_W - GROUP_W) {1'b0}}, red_neg[group]};
      tree_pos[GROUPS+group] = {{(PEN_W - GROUP_W) {1'b0}}, red_pos[group]};
      tree_min[GROUPS+group] = red_min[group];
      tree_pos_min[GROUPS+group] = {group[2:0], red_idx[group]};
    end
    for (node = GROUPS - 1; node >= 1; node = node - 1) begin
      tree_neg[node] = tree_neg[2*node] + tree_neg[2*node+1];
      tree_pos[node] = tree_pos[2*node] + tree_pos[2*node+1];
      if (tree_min[2*node+1] < tree_min[2*node]) begin
        tree_min[node] = tree_min[2*node+1];
        tree_pos_min[node] = tree_pos_min[2*node+1];
      end else begin
        tree_min[node] = tree_min[2*node];
        tree_pos_min[node] = tree_pos_min[2*node];
      end
    end
    sum_neg = tree_neg[1];
    sum_pos = tree_pos[1];
    min_abs = tree_min[1];
    min_pos = tree_pos_min[1];
    parity  = ^red_par;
  end


  // node registers and first-level reduction registers
  always @(posedge clk) begin : b_node
    integer group;
    integer element;
    if (node_load) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        red_neg[group] <= group_neg[group];
        red_pos[group] <= group_pos[group];
        red_min[group] <= group_min[group];
        red_idx[group] <= group_idx[group];
        red_par[group] <= group_par[group];
      end
      for (element = 0; element < PE; element = element + 1) begin
        node_mag[element*MAG_W+:MAG_W] <= mag_of(node_llr[element*LLR_W+:LLR_W]);
        node_h[element] <= node_llr[element*LLR_W+LLR_W-1];
      end
    end else if (sel_valid && ((op == `FSL_OP_R1) || (op == `FSL_OP_SPC))) begin
      node_mag <= node_mag >> MAG_W;
      node_h   <= node_h >> 1;
    end

    if (node_step1) begin
      node_min_abs <= min_abs[MAG_W-1:0];
      node_min_pos <= min_pos;
      node_parity  <= parity;
    end
  end


  assign node_mag_low = node_mag[2*MAG_W-1:0];
  assign node_hard = node_h;

endmodule
