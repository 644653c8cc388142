`include "fsl_defs.vh"

module fsl_construct_dfs #(
    parameter SCH_AW = 10
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    go,
    output reg                     finish,
    input  wire [`FSL_N_LOG_W-1:0] n_log,
    input  wire                    interleave,
    input  wire                    mask_rnti,
    input  wire [             8:0] a_value,
    input  wire [             8:0] masked_first,
    output reg  [             3:0] look_stage,
    output reg  [ `FSL_LEAF_W-1:0] look_leaf,
    input  wire [   `FSL_OP_W-1:0] look_op,
    output wire [ `FSL_CIDX_W-1:0] pi_base,
    input  wire [ `FSL_CIDX_W-1:0] pi_entry,
    output reg                     sch_wr_en,
    output reg  [      SCH_AW-1:0] sch_wr_addr,
    output reg  [`FSL_INSTR_W-1:0] sch_wr_data,
    output reg  [            15:0] t_core,
    output wire [        SCH_AW:0] length
);

  localparam LEAF_W = `FSL_LEAF_W;
  localparam CIDX_W = `FSL_CIDX_W;
  localparam COST_W = 9;
  localparam FOLD_SHIFT = 3;
  localparam PHASE_W = 2;
  localparam PHASE_IDLE = 2'd0;
  localparam PHASE_PRIME = 2'd1;
  localparam PHASE_DESCEND = 2'd2;
  localparam PHASE_ASCEND = 2'd3;

  // walk state: descend emits the node at (stage, leaf), ascend closes it
  // Bit stage of the leaf index tells a left child from a right one, so the walk
  // needs no stack.
  reg  [PHASE_W-1:0] phase_reg;
  reg  [PHASE_W-1:0] phase_next;
  reg  [        3:0] stage_reg;
  reg  [        3:0] stage_next;
  reg  [ LEAF_W-1:0] leaf_reg;
  reg  [ LEAF_W-1:0] leaf_next;
  reg  [ CIDX_W-1:0] ordinal_reg;
  reg  [ CIDX_W-1:0] ordinal_next;
  reg  [   SCH_AW:0] count_reg;
  reg  [ COST_W-1:0] cost_reg;

  wire [ LEAF_W-1:0] stage_bit = {{(LEAF_W - 1) {1'b0}}, 1'b1} << stage_reg;
  wire               right_child = |(leaf_reg & stage_bit);

  // the next node is looked up one cycle ahead, on either outcome of this one
  always @(*) begin
    look_stage = stage_reg;
    look_leaf  = leaf_reg;
    if (phase_reg == PHASE_DESCEND) look_stage = stage_reg - 4'd1;
    else if (phase_reg == PHASE_ASCEND) look_leaf = leaf_reg | stage_bit;
  end

  assign pi_base = ordinal_reg;

  // c index and type of a leaf instruction
  wire [          CIDX_W-1:0] leaf_cidx = interleave ? pi_entry : ordinal_reg;
  reg  [`FSL_LEAF_TYPE_W-1:0] leaf_type;

  always @(*) begin
    if ({1'b0, leaf_cidx} < a_value) leaf_type = `FSL_LEAF_PAYLOAD;
    else if (mask_rnti & ({1'b0, leaf_cidx} >= masked_first)) leaf_type = `FSL_LEAF_CRC_MASKED;
    else leaf_type = `FSL_LEAF_CRC;
  end

  // next state and instruction
  reg                        emit;
  reg                        at_end;
  reg [       `FSL_OP_W-1:0] emit_op;
  reg [                 3:0] emit_stage;
  reg [          LEAF_W-1:0] emit_leaf;
  reg [`FSL_LEAF_TYPE_W-1:0] emit_type;
  reg [          CIDX_W-1:0] emit_cidx;

  always @(*) begin
    phase_next   = phase_reg;
    stage_next   = stage_reg;
    leaf_next    = leaf_reg;
    ordinal_next = ordinal_reg;
    emit         = 1'b0;
    at_end       = 1'b0;
    emit_op      = `FSL_OP_F;
    emit_stage   = stage_reg;
    emit_leaf    = leaf_reg;
    emit_type    = `FSL_LEAF_FROZEN;
    emit_cidx    = {CIDX_W{1'b0}};
    case (phase_reg)
      PHASE_PRIME: phase_next = PHASE_DESCEND;
      PHASE_DESCEND: begin
        emit    = 1'b1;
        emit_op = look_op;
        if (look_op == `FSL_OP_F) begin
          stage_next = stage_reg - 4'd1;
        end else begin
          phase_next   = PHASE_ASCEND;
          ordinal_next = ordinal_reg + data_leaves(look_op, stage_reg);
          if (look_op == `FSL_OP_LEAF) begin
            emit_type = leaf_type;
            emit_cidx = leaf_cidx;
          end else if (look_op == `FSL_OP_PC) begin
            emit_type = `FSL_LEAF_PC;
          end
        end
      end
      PHASE_ASCEND: begin
        emit = 1'b1;
        if (stage_reg == n_log) begin
          emit_op    = `FSL_OP_END;
          emit_stage = 4'd0;
          emit_leaf  = {LEAF_W{1'b0}};
          phase_next = PHASE_IDLE;
          at_end     = 1'b1;
        end else if (~right_child) begin
          emit_op    = `FSL_OP_G;
          emit_stage = stage_reg + 4'd1;
          phase_next = PHASE_DESCEND;
          leaf_next  = leaf_reg | stage_bit;
        end else begin
          emit_op    = `FSL_OP_C;
          emit_stage = stage_reg + 4'd1;
          emit_leaf  = leaf_reg & ~stage_bit;
          stage_next = stage_reg + 4'd1;
          leaf_next  = leaf_reg & ~stage_bit;
        end
      end
      default:     phase_next = PHASE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg   <= PHASE_IDLE;
      stage_reg   <= 4'd0;
      leaf_reg    <= {LEAF_W{1'b0}};
      ordinal_reg <= {CIDX_W{1'b0}};
      count_reg   <= {(SCH_AW + 1) {1'b0}};
      cost_reg    <= {COST_W{1'b0}};
      t_core      <= 16'd0;
      sch_wr_en   <= 1'b0;
      finish      <= 1'b0;
    end else if (go) begin
      phase_reg   <= PHASE_PRIME;
      stage_reg   <= n_log;
      leaf_reg    <= {LEAF_W{1'b0}};
      ordinal_reg <= {CIDX_W{1'b0}};
      count_reg   <= {(SCH_AW + 1) {1'b0}};
      cost_reg    <= {COST_W{1'b0}};
      t_core      <= `FSL_COST_INIT;
      sch_wr_en   <= 1'b0;
      finish      <= 1'b0;
    end else begin
      phase_reg   <= phase_next;
      stage_reg   <= stage_next;
      leaf_reg    <= leaf_next;
      ordinal_reg <= ordinal_next;
      count_reg   <= count_reg + {{SCH_AW{1'b0}}, emit};
      cost_reg    <= emit ? cost(emit_op, emit_stage, n_log) : {COST_W{1'b0}};
      t_core      <= t_core + {{(16 - COST_W) {1'b0}}, cost_reg};
      sch_wr_en   <= emit;
      finish      <= at_end;
    end
    sch_wr_addr <= count_reg[SCH_AW-1:0];
    sch_wr_data <= {3'd0, emit_cidx, emit_type, emit_leaf, emit_stage, emit_op};
  end

  assign length = count_reg;

  function automatic [CIDX_W-1:0] data_leaves;
    input [`FSL_OP_W-1:0] op;
    input [3:0] stage;
    begin
      case (op)
        `FSL_OP_LEAF: data_leaves = 8'd1;
        `FSL_OP_REP:  data_leaves = 8'd1;
        `FSL_OP_R1:   data_leaves = 8'd1 << stage;
        `FSL_OP_SPC:  data_leaves = (8'd1 << stage) - 8'd1;
        default:      data_leaves = 8'd0;
      endcase
    end
  endfunction

  // fixed cycle cost of one instruction
  function automatic [COST_W-1:0] cost;
    input [`FSL_OP_W-1:0] op;
    input [3:0] stage;
    input [`FSL_N_LOG_W-1:0] root;
    reg [COST_W-1:0] beats;
    reg [COST_W-1:0] fold;
    reg [COST_W-1:0] width;
    begin
      beats = (stage >= `FSL_SRAM_STAGE_LOG) ? ({{(COST_W - 1) {1'b0}}, 1'b1} << (stage - `FSL_SRAM_STAGE_LOG))
                                             : {{(COST_W - 1) {1'b0}}, 1'b1};
      width = {{(COST_W - 1) {1'b0}}, 1'b1} << stage;
      fold = `FSL_COST_FOLD_FIXED + ((width + `FSL_FOLD_LEAVES - 1) >> FOLD_SHIFT);
      case (op)
        `FSL_OP_F, `FSL_OP_G: begin
          if (stage == root) cost = `FSL_COST_FG_FIXED + beats;
          else if (stage >= `FSL_SRAM_STAGE_LOG)
            cost = `FSL_COST_FG_FIXED + `FSL_COST_SRAM_BEAT * beats;
          else cost = `FSL_COST_FG_FIXED;
        end
        `FSL_OP_C:    cost = `FSL_COST_C;
        `FSL_OP_R0:   cost = `FSL_COST_R0;
        `FSL_OP_PC:   cost = `FSL_COST_PC;
        `FSL_OP_LEAF: cost = `FSL_COST_LEAF_PRE + `FSL_COST_SPLIT;
        `FSL_OP_REP:  cost = `FSL_COST_REP_PRE + `FSL_COST_SPLIT + fold;
        `FSL_OP_R1:   cost = `FSL_COST_R1_PRE + `FSL_COST_SPLIT * width + fold;
        `FSL_OP_SPC:  cost = `FSL_COST_SPC_PRE + `FSL_COST_SPLIT * (width - 1) + fold;
        default:      cost = {COST_W{1'b0}};
      endcase
    end
  endfunction

endmodule
