`include "fsl_defs.vh"

module fsl_pe_cross #(
    parameter LIST_SIZE = 8,
    parameter DEC_N_MAX = 512
) (
    input clk,
    input rst,
    input dec_init,

    input [`FSL_OP_W-1:0] op,
    input [3:0] stage,

    // f and g
    input fg_compute,
    input [LIST_SIZE-1:0] fg_done,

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

    // from the paths
    input [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] view_upper,
    input [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] view_lower,
    input [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] sram_rdata,
    input [LIST_SIZE*$clog2(DEC_N_MAX)-1:0] write_stage,
    input [LIST_SIZE*`FSL_LLR_W-1:0] node_first_llr,

    // from the node modules
    input [LIST_SIZE*2*`FSL_LLR_W-1:0] node_mag_low,
    input [LIST_SIZE*2-1:0] node_hard_low,
    input [LIST_SIZE*`FSL_PEN_W-1:0] sum_neg,
    input [LIST_SIZE*`FSL_PEN_W-1:0] sum_pos,
    input [LIST_SIZE*9-1:0] min_abs,
    input [LIST_SIZE-1:0] parity,
    input [LIST_SIZE*`FSL_LLR_W-1:0] node_min_abs,
    input [LIST_SIZE*6-1:0] node_min_pos,
    input [LIST_SIZE-1:0] node_parity,

    // to the paths and node modules
    output reg [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_upper,
    output reg [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_lower,
    output reg [LIST_SIZE*`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_sram,
    output [`FSL_PE_COUNT-1:0] node_valid,
    output node_step1,

    // split and update
    output reg split_valid,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    output reg upd_valid,
    output reg [LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,
    output reg [LIST_SIZE*6-1:0] split_pos,
    output reg [LIST_SIZE-1:0] split_hard,
    output reg [LIST_SIZE*6-1:0] split_min_pos
);

  localparam L = LIST_SIZE;
  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam PE = `FSL_PE_COUNT;
  localparam LLR_W = `FSL_LLR_W;
  localparam VEC_W = PE * LLR_W;
  localparam MAG_W = 8;
  localparam PEN_W = `FSL_PEN_W;
  localparam PTR_W = N_LOG_MAX * SLOT_W;
  localparam K_W = 7;

  function automatic [MAG_W-1:0] mag_of;
    input [LLR_W-1:0] value;
    begin
      mag_of = value[LLR_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // cross-path state
  reg [PTR_W-1:0] ptr_row[0:L-1];
  reg [PE-1:0] node_valid_reg;
  reg [SLOT_W-1:0] node_ptr[0:L-1];
  reg parity_flag[0:L-1];
  reg [K_W-1:0] split_count_reg;
  reg node_step1_reg;

  assign node_valid = node_valid_reg;
  assign node_step1 = node_step1_reg;

  // per-slot views of the path and node outputs
  wire [MAG_W-1:0] first_mag[0:L-1];
  wire first_h[0:L-1];
  wire [2*MAG_W-1:0] node_mag[0:L-1];
  wire [1:0] node_h[0:L-1];
  wire [PEN_W-1:0] slot_sum_neg[0:L-1];
  wire [PEN_W-1:0] slot_sum_pos[0:L-1];
  wire [8:0] slot_min_abs[0:L-1];
  wire [MAG_W-1:0] stored_min_abs[0:L-1];
  wire [5:0] stored_min_pos[0:L-1];

  genvar view_slot;
  generate
    for (view_slot = 0; view_slot < L; view_slot = view_slot + 1) begin : g_view
      assign first_mag[view_slot] = mag_of(node_first_llr[view_slot*LLR_W+:LLR_W]);
      assign first_h[view_slot] = node_first_llr[view_slot*LLR_W+LLR_W-1];
      assign node_mag[view_slot] = node_mag_low[view_slot*2*MAG_W+:2*MAG_W];
      assign node_h[view_slot] = node_hard_low[view_slot*2+:2];
      assign slot_sum_neg[view_slot] = sum_neg[view_slot*PEN_W+:PEN_W];
      assign slot_sum_pos[view_slot] = sum_pos[view_slot*PEN_W+:PEN_W];
      assign slot_min_abs[view_slot] = min_abs[view_slot*9+:9];
      assign stored_min_abs[view_slot] = node_min_abs[view_slot*MAG_W+:MAG_W];
      assign stored_min_pos[view_slot] = node_min_pos[view_slot*6+:6];
    end
  endgenerate

  // read selects, registered one cycle ahead of the read. A register-source F or G
  // reads on its first step, so its selects are predicted from the instruction before:
  // after F or G at stage s the next reader is F(s - 1) on the slot's own bank, and after
  // any other instruction it is G(s + 1) through the pointer rows, which no selection
  // changes on the last step of an instruction. A source in the stage banks is read from
  // the second step on, with the selects of the running stage. Each path registers its
  // own stage selects from the same rule.
  wire is_fg_op = (op == `FSL_OP_F) || (op == `FSL_OP_G);

  reg [L-1:0] read_bank_reg[0:L-1];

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
    end
  end

  // read crossbar
  always @* begin : b_xbar
    integer slot;
    integer bank;
    for (slot = 0; slot < L; slot = slot + 1) begin
      xbar_upper[slot*VEC_W+:VEC_W] = {VEC_W{1'b0}};
      xbar_lower[slot*VEC_W+:VEC_W] = {VEC_W{1'b0}};
      xbar_sram[slot*VEC_W+:VEC_W]  = {VEC_W{1'b0}};
      for (bank = 0; bank < L; bank = bank + 1) begin
        xbar_upper[slot*VEC_W+:VEC_W] = xbar_upper[slot*VEC_W+:VEC_W] |
            ({VEC_W{read_bank_reg[slot][bank]}} & view_upper[bank*VEC_W+:VEC_W]);
        xbar_lower[slot*VEC_W+:VEC_W] = xbar_lower[slot*VEC_W+:VEC_W] |
            ({VEC_W{read_bank_reg[slot][bank]}} & view_lower[bank*VEC_W+:VEC_W]);
        xbar_sram[slot*VEC_W+:VEC_W] = xbar_sram[slot*VEC_W+:VEC_W] |
            ({VEC_W{read_bank_reg[slot][bank]}} & sram_rdata[bank*VEC_W+:VEC_W]);
      end
    end
  end

  // lanes that the next node reads, taken from the f or g that fills the node registers
  wire dest_reg = (stage <= 4'd7);
  wire [PE-1:0] dest_valid = (stage >= 4'd7) ? {PE{1'b1}} :
      ~({PE{1'b1}} << (7'd1 << (stage - 4'd1)));

  always @(posedge clk) begin
    if (rst) begin
      node_valid_reg <= {PE{1'b0}};
    end else if (fg_compute && dest_reg) begin
      node_valid_reg <= dest_valid;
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
      second = (op == `FSL_OP_SPC) && ({1'b0, split_count_reg} >= {2'b0, stored_min_pos[src]});
      if (node_load) begin
        pen_mag[slot] = first_mag[slot];
        pen_h[slot]   = first_h[slot];
      end else if (second) begin
        pen_mag[slot] = node_mag[src][MAG_W+:MAG_W];
        pen_h[slot]   = node_h[src][1];
      end else begin
        pen_mag[slot] = node_mag[src][0+:MAG_W];
        pen_h[slot]   = node_h[src][0];
      end
      pen_pos[slot] = node_load ? 6'd0 : split_count_reg[5:0] + {5'd0, second};
      pen_min_pos[slot] = stored_min_pos[src];
      pen_flip[slot] = {{(PEN_W - MAG_W) {1'b0}}, pen_mag[slot]};
      if (op == `FSL_OP_SPC) begin
        if (parity_flag[slot]) begin
          pen_flip[slot] = pen_flip[slot] + {{(PEN_W - MAG_W) {1'b0}}, stored_min_abs[src]};
        end else begin
          pen_flip[slot] = pen_flip[slot] - {{(PEN_W - MAG_W) {1'b0}}, stored_min_abs[src]};
        end
      end
      if (op == `FSL_OP_REP) begin
        pen_zero[slot] = slot_sum_neg[slot];
        pen_one[slot]  = slot_sum_pos[slot];
      end else begin
        pen_zero[slot] = pen_h[slot] ? pen_flip[slot] : {PEN_W{1'b0}};
        pen_one[slot]  = pen_h[slot] ? {PEN_W{1'b0}} : pen_flip[slot];
      end

      case (op)
        `FSL_OP_R0: delta[slot] = slot_sum_neg[slot];
        `FSL_OP_SPC:
        delta[slot] = parity[slot] ? {{(PEN_W - 9) {1'b0}}, slot_min_abs[slot]} : {PEN_W{1'b0}};
        default: begin
          delta[slot] = (pc_value[slot] != node_h[slot][0]) ?
              {{(PEN_W - MAG_W) {1'b0}}, node_mag[slot][0+:MAG_W]} : {PEN_W{1'b0}};
        end
      endcase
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
            if (write_stage[slot*N_LOG_MAX+part]) begin
              ptr_row[slot][part*SLOT_W+:SLOT_W] <= slot[SLOT_W-1:0];
            end
          end
        end

        if (node_load || dec_init) begin
          node_ptr[slot] <= slot[SLOT_W-1:0];
        end else if (sel_valid) begin
          node_ptr[slot] <= node_ptr[parent];
        end

        if (x_init_node) begin
          parity_flag[slot] <= !node_parity[slot];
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

endmodule
