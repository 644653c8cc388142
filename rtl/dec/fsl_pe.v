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

    output reg split_valid,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    output reg upd_valid,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,

    output reg [LIST_SIZE*6-1:0] split_pos,
    output reg [LIST_SIZE-1:0] split_hard,
    output reg [LIST_SIZE*6-1:0] split_min_pos,
    output [LIST_SIZE*`FSL_PE_COUNT-1:0] node_hard,
    output [LIST_SIZE-1:0] node_parity,
    output [LIST_SIZE*6-1:0] node_min_pos
);

  localparam L = LIST_SIZE;
  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam PE = `FSL_PE_COUNT;
  localparam LLR_W = `FSL_LLR_W;
  localparam VEC_W = PE * LLR_W;
  localparam MAG_W = 8;
  localparam REG_LLRS = 127;
  localparam PEN_W = `FSL_PEN_W;
  localparam SRAM_DEPTH = (DEC_N_MAX >= 256) ? DEC_N_MAX / 64 - 2 : 0;
  localparam PTR_W = N_LOG_MAX * SLOT_W;
  localparam GROUPS = 8;
  localparam GROUP_W = 11;
  localparam K_W = 7;
  localparam READ_STAGES = `FSL_NODE_LOG_MAX;
  localparam WRITE_PARTS = (N_LOG_MAX > `FSL_NODE_LOG_MAX) ? N_LOG_MAX : `FSL_NODE_LOG_MAX + 1;

  function automatic [MAG_W-1:0] mag_of;
    input [LLR_W-1:0] value;
    begin
      mag_of = value[LLR_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // min-sum f, magnitude capped at the llr maximum
  function automatic [LLR_W-1:0] f_op;
    input [LLR_W-1:0] a;
    input [LLR_W-1:0] b;
    reg [MAG_W-1:0] mag_a;
    reg [MAG_W-1:0] mag_b;
    reg [MAG_W-1:0] low;
    begin
      mag_a = mag_of(a);
      mag_b = mag_of(b);
      low   = (mag_a < mag_b) ? mag_a : mag_b;
      if (low > `FSL_LLR_MAX) low = `FSL_LLR_MAX;
      f_op = (a[LLR_W-1] ^ b[LLR_W-1]) ? (~low + 1'b1) : low;
    end
  endfunction

  function automatic [LLR_W-1:0] g_op;
    input [LLR_W-1:0] a;
    input [LLR_W-1:0] b;
    input bit_u;
    reg signed [LLR_W+1:0] wide_a;
    reg signed [LLR_W+1:0] wide_b;
    reg signed [LLR_W+1:0] sum;
    begin
      wide_a = {{2{a[LLR_W-1]}}, a};
      wide_b = {{2{b[LLR_W-1]}}, b};
      sum = bit_u ? (wide_b - wide_a) : (wide_b + wide_a);
      if (sum > $signed(10'sd127)) g_op = 8'sd127;
      else if (sum < $signed(-10'sd127)) g_op = -8'sd127;
      else g_op = sum[LLR_W-1:0];
    end
  endfunction

  // per-slot state
  // packed, so that synthesis never takes the stage registers for a memory
  reg [L*REG_LLRS*LLR_W-1:0] stage_llr;
  reg [PTR_W-1:0] ptr_row[0:L-1];
  reg [VEC_W-1:0] operand_upper[0:L-1];
  reg [VEC_W-1:0] operand_lower[0:L-1];
  reg [VEC_W-1:0] node_llr[0:L-1];
  reg [PE-1:0] node_valid_reg;
  reg [PE*MAG_W-1:0] node_mag[0:L-1];
  reg [PE-1:0] node_h[0:L-1];
  reg [MAG_W-1:0] node_min_abs_reg[0:L-1];
  reg [5:0] node_min_pos_reg[0:L-1];
  reg node_par_reg[0:L-1];
  reg [SLOT_W-1:0] node_ptr[0:L-1];
  reg parity_flag[0:L-1];
  reg [GROUP_W-1:0] red_neg[0:L-1][0:GROUPS-1];
  reg [GROUP_W-1:0] red_pos[0:L-1][0:GROUPS-1];
  reg [8:0] red_min[0:L-1][0:GROUPS-1];
  reg [2:0] red_idx[0:L-1][0:GROUPS-1];
  reg [GROUPS-1:0] red_par[0:L-1];
  reg [K_W-1:0] split_count_reg;
  reg node_step1_reg;

  wire [L*VEC_W-1:0] sram_rdata;

  // read selects, registered one cycle ahead of the read. A register-source F or G
  // reads on its first step, so its selects are predicted from the instruction before:
  // after F or G at stage s the next reader is F(s - 1) on the slot's own bank, and after
  // any other instruction it is G(s + 1) through the pointer rows, which no selection
  // changes on the last step of an instruction. A source in the stage banks is read from
  // the second step on, with the selects of the running stage.
  wire is_fg_op = (op == `FSL_OP_F) || (op == `FSL_OP_G);

  reg [L-1:0] read_bank_reg[0:L-1];
  reg [READ_STAGES-1:0] read_stage_reg[0:L-1];
  reg [WRITE_PARTS-1:0] write_stage_reg[0:L-1];

  always @(posedge clk) begin : b_select
    integer slot;
    integer part;
    reg [SLOT_W-1:0] bank;
    reg [3:0] read_stage_next;
    for (slot = 0; slot < L; slot = slot + 1) begin
      bank = slot[SLOT_W-1:0];
      read_stage_next = !is_fg_op ? stage + 4'd1 : (fg_done[slot] ? stage - 4'd1 : stage);
      if (!(is_fg_op && fg_done[slot])) begin
        for (part = 0; part < N_LOG_MAX; part = part + 1) begin
          if ({28'd0, read_stage_next} == part) bank = ptr_row[slot][part*SLOT_W+:SLOT_W];
        end
      end
      for (part = 0; part < L; part = part + 1) begin
        read_bank_reg[slot][part] <= (bank == part[SLOT_W-1:0]);
      end
      for (part = 0; part < READ_STAGES; part = part + 1) begin
        read_stage_reg[slot][part] <= ({28'd0, read_stage_next} == part + 1);
      end
      for (part = 0; part < WRITE_PARTS; part = part + 1) begin
        write_stage_reg[slot][part] <= ({28'd0, stage} == part + 1);
      end
    end
  end

  // upper and lower halves of the source stage in each bank
  reg [VEC_W-1:0] view_upper[0:L-1];
  reg [VEC_W-1:0] view_lower[0:L-1];

  always @* begin : b_view
    integer bank;
    integer view_stage;
    integer element;
    integer half;
    for (bank = 0; bank < L; bank = bank + 1) begin
      view_upper[bank] = {VEC_W{1'b0}};
      view_lower[bank] = {VEC_W{1'b0}};
      for (view_stage = 1; view_stage <= READ_STAGES; view_stage = view_stage + 1) begin
        half = 1 << (view_stage - 1);
        for (element = 0; element < half; element = element + 1) begin
          view_upper[bank][element*LLR_W+:LLR_W] = view_upper[bank][element*LLR_W+:LLR_W] |
              ({LLR_W{read_stage_reg[bank][view_stage-1]}} &
               stage_llr[(bank*REG_LLRS+(1<<view_stage)-1+element)*LLR_W+:LLR_W]);
          view_lower[bank][element*LLR_W+:LLR_W] = view_lower[bank][element*LLR_W+:LLR_W] |
              ({LLR_W{read_stage_reg[bank][view_stage-1]}} &
               stage_llr[(bank*REG_LLRS+(1<<view_stage)-1+half+element)*LLR_W+:LLR_W]);
        end
      end
    end
  end

  // read crossbar
  reg [VEC_W-1:0] xbar_upper[0:L-1];
  reg [VEC_W-1:0] xbar_lower[0:L-1];
  reg [VEC_W-1:0] xbar_sram [0:L-1];

  always @* begin : b_xbar
    integer slot;
    integer bank;
    for (slot = 0; slot < L; slot = slot + 1) begin
      xbar_upper[slot] = {VEC_W{1'b0}};
      xbar_lower[slot] = {VEC_W{1'b0}};
      xbar_sram[slot]  = {VEC_W{1'b0}};
      for (bank = 0; bank < L; bank = bank + 1) begin
        xbar_upper[slot] = xbar_upper[slot] | ({VEC_W{read_bank_reg[slot][bank]}} & view_upper[bank]);
        xbar_lower[slot] = xbar_lower[slot] | ({VEC_W{read_bank_reg[slot][bank]}} & view_lower[bank]);
        xbar_sram[slot] = xbar_sram[slot] |
            ({VEC_W{read_bank_reg[slot][bank]}} & sram_rdata[bank*VEC_W+:VEC_W]);
      end
    end
  end

  // node registers: a node takes the llrs that the f or g just before it wrote into
  // its own bank, so those results are kept here as well. The root is never a node.
  wire dest_reg = (stage <= 4'd7);
  wire [PE-1:0] dest_valid = (stage >= 4'd7) ? {PE{1'b1}} :
      ~({PE{1'b1}} << (7'd1 << (stage - 4'd1)));
  reg [VEC_W-1:0] node_in[0:L-1];
  wire [PE-1:0] node_valid = node_valid_reg;

  always @* begin : b_node_in
    integer slot;
    for (slot = 0; slot < L; slot = slot + 1) begin
      node_in[slot] = node_llr[slot];
    end
  end

  // node reductions, second half, as balanced trees with the lower index winning a tie
  reg [PEN_W-1:0] sum_neg[0:L-1];
  reg [PEN_W-1:0] sum_pos[0:L-1];
  reg [8:0] min_abs[0:L-1];
  reg [5:0] min_pos[0:L-1];
  reg parity[0:L-1];

  always @* begin : b_reduce
    integer slot;
    integer group;
    integer node;
    reg [PEN_W-1:0] tree_neg[1:2*GROUPS-1];
    reg [PEN_W-1:0] tree_pos[1:2*GROUPS-1];
    reg [8:0] tree_min[1:2*GROUPS-1];
    reg [5:0] tree_pos_min[1:2*GROUPS-1];
    for (slot = 0; slot < L; slot = slot + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        tree_neg[GROUPS+group] = {{(PEN_W - GROUP_W) {1'b0}}, red_neg[slot][group]};
        tree_pos[GROUPS+group] = {{(PEN_W - GROUP_W) {1'b0}}, red_pos[slot][group]};
        tree_min[GROUPS+group] = red_min[slot][group];
        tree_pos_min[GROUPS+group] = {group[2:0], red_idx[slot][group]};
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
      sum_neg[slot] = tree_neg[1];
      sum_pos[slot] = tree_pos[1];
      min_abs[slot] = tree_min[1];
      min_pos[slot] = tree_pos_min[1];
      parity[slot]  = ^red_par[slot];
    end
  end

  // penalties of the current split
  reg [MAG_W-1:0] pen_mag[0:L-1];
  reg pen_h[0:L-1];
  reg [5:0] pen_pos[0:L-1];
  reg [5:0] pen_min_pos[0:L-1];
  reg [PEN_W-1:0] pen_flip[0:L-1];
  reg [PEN_W-1:0] pen_zero[0:L-1];
  reg [PEN_W-1:0] pen_one[0:L-1];
  reg [PEN_W-1:0] delta[0:L-1];

  always @* begin : b_pen
    integer slot;
    reg [SLOT_W-1:0] src;
    reg second;
    for (slot = 0; slot < L; slot = slot + 1) begin
      src = node_ptr[slot];
      second = (op == `FSL_OP_SPC) && ({1'b0, split_count_reg} >= {2'b0, node_min_pos_reg[src]});
      if (node_load) begin
        pen_mag[slot] = mag_of(node_in[slot][LLR_W-1:0]);
        pen_h[slot]   = node_in[slot][LLR_W-1];
      end else if (second) begin
        pen_mag[slot] = node_mag[src][MAG_W+:MAG_W];
        pen_h[slot]   = node_h[src][1];
      end else begin
        pen_mag[slot] = node_mag[src][0+:MAG_W];
        pen_h[slot]   = node_h[src][0];
      end
      pen_pos[slot] = node_load ? 6'd0 : split_count_reg[5:0] + {5'd0, second};
      pen_min_pos[slot] = node_min_pos_reg[src];
      pen_flip[slot] = {{(PEN_W - MAG_W) {1'b0}}, pen_mag[slot]};
      if (op == `FSL_OP_SPC) begin
        if (parity_flag[slot]) begin
          pen_flip[slot] = pen_flip[slot] + {{(PEN_W - MAG_W) {1'b0}}, node_min_abs_reg[src]};
        end else begin
          pen_flip[slot] = pen_flip[slot] - {{(PEN_W - MAG_W) {1'b0}}, node_min_abs_reg[src]};
        end
      end
      if (op == `FSL_OP_REP) begin
        pen_zero[slot] = sum_neg[slot];
        pen_one[slot]  = sum_pos[slot];
      end else begin
        pen_zero[slot] = pen_h[slot] ? pen_flip[slot] : {PEN_W{1'b0}};
        pen_one[slot]  = pen_h[slot] ? {PEN_W{1'b0}} : pen_flip[slot];
      end

      case (op)
        `FSL_OP_R0: delta[slot] = sum_neg[slot];
        `FSL_OP_SPC:
        delta[slot] = parity[slot] ? {{(PEN_W - 9) {1'b0}}, min_abs[slot]} : {PEN_W{1'b0}};
        default: begin
          delta[slot] = (pc_value[slot] != node_h[slot][0]) ?
              {{(PEN_W - MAG_W) {1'b0}}, node_mag[slot][0+:MAG_W]} : {PEN_W{1'b0}};
        end
      endcase
    end
  end

  // processing elements
  reg [VEC_W-1:0] pe_out[0:L-1];

  always @* begin : b_pe
    integer slot;
    integer element;
    reg [LLR_W-1:0] in_a;
    reg [LLR_W-1:0] in_b;
    for (slot = 0; slot < L; slot = slot + 1) begin
      for (element = 0; element < PE; element = element + 1) begin
        in_a = fg_use_chan[slot] ? ch_upper[element*LLR_W+:LLR_W] :
            operand_upper[slot][element*LLR_W+:LLR_W];
        in_b = fg_use_chan[slot] ? ch_lower[element*LLR_W+:LLR_W] :
            operand_lower[slot][element*LLR_W+:LLR_W];
        if (op == `FSL_OP_G) begin
          pe_out[slot][element*LLR_W+:LLR_W] = g_op(in_a, in_b, beta[slot*PE+element]);
        end else begin
          pe_out[slot][element*LLR_W+:LLR_W] = f_op(in_a, in_b);
        end
      end
    end
  end

  // operands, stage registers, node registers and results
  always @(posedge clk) begin : b_stage_write
    integer slot;
    integer element;
    integer write_stage;
    for (slot = 0; slot < L; slot = slot + 1) begin
      if (fg_load_reg[slot]) begin
        operand_upper[slot] <= xbar_upper[slot];
        operand_lower[slot] <= xbar_lower[slot];
      end else if (fg_load_upper[slot]) begin
        operand_upper[slot] <= xbar_sram[slot];
      end else if (fg_load_lower[slot]) begin
        operand_lower[slot] <= xbar_sram[slot];
      end

      // a compute never falls on the first step, so the write stage is already registered
      if (fg_compute[slot]) begin
        for (write_stage = 0; write_stage <= `FSL_NODE_LOG_MAX; write_stage = write_stage + 1) begin
          if (write_stage_reg[slot][write_stage]) begin
            for (element = 0; element < (1 << write_stage); element = element + 1) begin
              stage_llr[(slot*REG_LLRS+(1<<write_stage)-1+element)*LLR_W+:LLR_W] <=
                  pe_out[slot][element*LLR_W+:LLR_W];
            end
          end
        end
      end

      if (fg_compute[slot] && dest_reg) begin
        node_llr[slot] <= pe_out[slot];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      node_valid_reg <= {PE{1'b0}};
    end else if (fg_compute[0] && dest_reg) begin
      node_valid_reg <= dest_valid;
    end
  end

  // per-path stage banks for stages of 128 llrs and more
  genvar path;
  generate
    if (SRAM_DEPTH > 0) begin : g_banks
      for (path = 0; path < L; path = path + 1) begin : g_bank
        reg [VEC_W-1:0] result;

        always @(posedge clk) begin
          if (fg_compute[path] && !dest_reg) begin
            result <= pe_out[path];
          end
        end

        fsl_ram_sp #(
            .WIDTH(VEC_W),
            .DEPTH(SRAM_DEPTH)
        ) u_bank (
            .clk(clk),
            .ce(sram_ce[path]),
            .we(sram_we[path]),
            .addr(sram_addr[path*SRAM_AW+:$clog2(SRAM_DEPTH)]),
            .wdata(result),
            .rdata(sram_rdata[path*VEC_W+:VEC_W])
        );
      end
    end else begin : g_no_banks
      wire unused_sram = (^sram_ce) ^ (^sram_we) ^ (^sram_addr);

      assign sram_rdata = {L * VEC_W{1'b0}};
    end
  endgenerate

  // first-level reductions over groups of eight node llrs
  reg [GROUP_W-1:0] group_neg[0:L-1][0:GROUPS-1];
  reg [GROUP_W-1:0] group_pos[0:L-1][0:GROUPS-1];
  reg [8:0] group_min[0:L-1][0:GROUPS-1];
  reg [2:0] group_idx[0:L-1][0:GROUPS-1];
  reg group_par[0:L-1][0:GROUPS-1];

  always @* begin : b_group
    integer slot;
    integer group;
    integer lane;
    integer node;
    reg [LLR_W-1:0] value;
    reg [GROUP_W-1:0] tree_neg[1:15];
    reg [GROUP_W-1:0] tree_pos[1:15];
    reg [8:0] tree_min[1:15];
    reg [2:0] tree_idx[1:15];
    reg tree_par[1:15];
    for (slot = 0; slot < L; slot = slot + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        for (lane = 0; lane < 8; lane = lane + 1) begin
          value = node_in[slot][(group*8+lane)*LLR_W+:LLR_W];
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
        group_neg[slot][group] = tree_neg[1];
        group_pos[slot][group] = tree_pos[1];
        group_min[slot][group] = tree_min[1];
        group_idx[slot][group] = tree_idx[1];
        group_par[slot][group] = tree_par[1];
      end
    end
  end

  // node registers and first-level reduction registers
  always @(posedge clk) begin : b_node
    integer slot;
    integer group;
    integer element;
    for (slot = 0; slot < L; slot = slot + 1) begin
      if (node_load) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          red_neg[slot][group] <= group_neg[slot][group];
          red_pos[slot][group] <= group_pos[slot][group];
          red_min[slot][group] <= group_min[slot][group];
          red_idx[slot][group] <= group_idx[slot][group];
          red_par[slot][group] <= group_par[slot][group];
        end
        for (element = 0; element < PE; element = element + 1) begin
          node_mag[slot][element*MAG_W+:MAG_W] <= mag_of(node_in[slot][element*LLR_W+:LLR_W]);
          node_h[slot][element] <= node_in[slot][element*LLR_W+LLR_W-1];
        end
      end else if (sel_valid && ((op == `FSL_OP_R1) || (op == `FSL_OP_SPC))) begin
        node_mag[slot] <= node_mag[slot] >> MAG_W;
        node_h[slot]   <= node_h[slot] >> 1;
      end

      if (node_step1_reg) begin
        node_min_abs_reg[slot] <= min_abs[slot][MAG_W-1:0];
        node_min_pos_reg[slot] <= min_pos[slot];
        node_par_reg[slot] <= parity[slot];
      end
    end
  end

  // control state: pointer tables, node pointers, split counter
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

  always @(posedge clk) begin : b_control
    integer slot;
    integer part;
    reg [SLOT_W-1:0] parent;
    if (rst) begin
      for (slot = 0; slot < L; slot = slot + 1) begin
        ptr_row[slot] <= ptr_identity[slot];
        node_ptr[slot] <= slot[SLOT_W-1:0];
        parity_flag[slot] <= 1'b0;
      end
      split_count_reg <= {K_W{1'b0}};
      node_step1_reg <= 1'b0;
      split_valid <= 1'b0;
      upd_valid <= 1'b0;
    end else begin
      node_step1_reg <= node_load;
      split_valid <= pen_issue;
      upd_valid <= upd_issue;

      if (node_load) begin
        split_count_reg <= {K_W{1'b0}};
      end else if (sel_valid) begin
        split_count_reg <= split_count_reg + 1'b1;
      end

      for (slot = 0; slot < L; slot = slot + 1) begin
        parent = sel_parent[slot*SLOT_W+:SLOT_W];
        if (dec_init) begin
          ptr_row[slot] <= ptr_identity[slot];
        end else if (sel_valid) begin
          ptr_row[slot] <= ptr_row[parent];
        end else if (fg_done[slot]) begin
          for (part = 0; part < N_LOG_MAX; part = part + 1) begin
            if (write_stage_reg[slot][part]) ptr_row[slot][part*SLOT_W+:SLOT_W] <= slot[SLOT_W-1:0];
          end
        end

        if (node_load || dec_init) begin
          node_ptr[slot] <= slot[SLOT_W-1:0];
        end else if (sel_valid) begin
          node_ptr[slot] <= node_ptr[parent];
        end

        if (x_init_node) begin
          parity_flag[slot] <= !node_par_reg[slot];
        end else if (sel_valid) begin
          parity_flag[slot] <= parity_flag[parent] ^ (sel_branch[slot] != split_hard[parent]);
        end
      end
    end
  end

  // split and update outputs
  always @(posedge clk) begin : b_outputs
    integer slot;
    for (slot = 0; slot < L; slot = slot + 1) begin
      if (pen_issue) begin
        split_pen0[slot*PEN_W+:PEN_W] <= pen_zero[slot];
        split_pen1[slot*PEN_W+:PEN_W] <= pen_one[slot];
        split_pos[slot*6+:6] <= pen_pos[slot];
        split_hard[slot] <= pen_h[slot];
        split_min_pos[slot*6+:6] <= pen_min_pos[slot];
      end
      if (upd_issue) begin
        upd_delta[slot*PEN_W+:PEN_W] <= delta[slot];
      end
    end
  end

  genvar out_slot;
  generate
    for (out_slot = 0; out_slot < L; out_slot = out_slot + 1) begin : g_node_out
      assign node_hard[out_slot*PE+:PE] = node_h[out_slot];
      assign node_parity[out_slot] = node_par_reg[out_slot];
      assign node_min_pos[out_slot*6+:6] = node_min_pos_reg[out_slot];
    end
  endgenerate

endmodule
