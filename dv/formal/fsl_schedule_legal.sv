`include "fsl_defs.vh"

module fsl_schedule_legal #(
    parameter int SCH_AW = 9
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    dec_start,
    input  logic [             3:0] start_n_log,
    input  logic [            28:0] first_instr,
    input  logic                    sch_rd_en,
    input  logic [      SCH_AW-1:0] sch_rd_addr,
    input  logic [`FSL_INSTR_W-1:0] sch_rdata,
    output logic                    word_valid,
    output logic [`FSL_INSTR_W-1:0] word,
    output logic                    end_now,
    output logic [            15:0] t_core_now,
    output logic                    end_held,
    output logic [            15:0] t_core_held,
    output logic                    fetch_in_order
);

  typedef enum logic [1:0] {
    WANT_NODE = 2'd0,
    WANT_G    = 2'd1,
    WANT_C    = 2'd2,
    WANT_END  = 2'd3
  } want_t;

  `include "fsl_cost.svh"

  want_t want_reg;
  logic [3:0] want_stage_reg;
  logic [9:0] want_leaf_reg;
  logic [3:0] n_reg;
  logic active_reg;
  logic end_reg;
  logic [15:0] t_core_reg;
  logic [SCH_AW-1:0] next_addr_reg;
  logic fetch_d1;

  // each word is free but must continue a depth-first walk of the code tree: at
  // a node either a special node or F, after a left child G of the parent,
  // after a right child C of the parent, after the root END. words past END
  // stay free, and the costs of the words so far are summed as they arrive

  // word under test and the walk state it is judged against
  want_t want;
  logic [3:0] want_stage;
  logic [9:0] want_leaf;
  logic [3:0] n;

  always_comb begin
    if (dec_start) begin
      word_valid = 1'b1;
      word = {3'b000, first_instr};
      want = WANT_NODE;
      want_stage = start_n_log;
      want_leaf = '0;
      n = start_n_log;
    end else begin
      word_valid = active_reg && !end_reg && fetch_d1;
      word = sch_rdata;
      want = want_reg;
      want_stage = want_stage_reg;
      want_leaf = want_leaf_reg;
      n = n_reg;
    end
  end

  // judge the word and find the next walk state
  logic legal;
  logic completes;
  logic is_end;
  want_t next_want;
  logic [3:0] next_stage;
  logic [9:0] next_leaf;

  always_comb begin
    logic [3:0] op;
    logic [3:0] s;
    logic [9:0] b;
    logic [2:0] ltype;
    logic [7:0] cidx;
    logic plain;
    logic here;
    op = word[3:0];
    s = word[7:4];
    b = word[17:8];
    ltype = word[20:18];
    cidx = word[28:21];
    plain = (ltype == 3'd0) && (cidx == 8'd0) && (word[31:29] == 3'b000);
    here = (s == want_stage) && (b == want_leaf);
    legal = 1'b0;
    completes = 1'b0;
    is_end = 1'b0;
    next_want = want;
    next_stage = want_stage;
    next_leaf = want_leaf;
    case (want)
      WANT_NODE: begin
        if (here) begin
          case (op)
            `FSL_OP_F: begin
              legal = plain && (s >= 4'd1);
              next_want = WANT_NODE;
              next_stage = s - 4'd1;
            end
            `FSL_OP_R0: begin
              legal = plain && (s <= 4'd6);
              completes = 1'b1;
            end
            `FSL_OP_REP, `FSL_OP_R1: begin
              legal = plain && (s >= 4'd1) && (s <= 4'd6);
              completes = 1'b1;
            end
            `FSL_OP_SPC: begin
              legal = plain && (s >= 4'd2) && (s <= 4'd6);
              completes = 1'b1;
            end
            `FSL_OP_LEAF: begin
              legal = (s == 4'd0) && (word[31:29] == 3'b000) &&
                  (ltype == `FSL_LEAF_PAYLOAD || ltype == `FSL_LEAF_CRC ||
                   ltype == `FSL_LEAF_CRC_MASKED);
              completes = 1'b1;
            end
            `FSL_OP_PC: begin
              legal = (s == 4'd0) && (ltype == `FSL_LEAF_PC) && (cidx == 8'd0) &&
                  (word[31:29] == 3'b000);
              completes = 1'b1;
            end
            default: legal = 1'b0;
          endcase
        end
      end
      WANT_G: begin
        legal = plain && here && (op == `FSL_OP_G);
        next_want = WANT_NODE;
        next_stage = want_stage - 4'd1;
        next_leaf = want_leaf | (10'd1 << (want_stage - 4'd1));
      end
      WANT_C: begin
        legal = plain && here && (op == `FSL_OP_C);
        completes = 1'b1;
      end
      default: begin
        legal = (word == `FSL_INSTR_W'(`FSL_OP_END));
        is_end = 1'b1;
      end
    endcase
    if (completes) begin
      if (want_stage == n) begin
        next_want = WANT_END;
      end else if (((want_leaf >> want_stage) & 10'd1) == 10'd0) begin
        next_want  = WANT_G;
        next_stage = want_stage + 4'd1;
        next_leaf  = want_leaf;
      end else begin
        next_want  = WANT_C;
        next_stage = want_stage + 4'd1;
        next_leaf  = want_leaf & ~(10'd1 << want_stage);
      end
    end
  end

  // legal words, and a total that fits the 16-bit latency figure with room to
  // spare (a legal schedule at N = 1024 stays below 2,000 cycles)
  always_comb begin
    if (!rst && word_valid) assume (legal);
    if (!rst) assume (t_core_now < 16'h4000);
  end

  // walk state and cost sum
  always_ff @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      end_reg <= 1'b0;
      fetch_d1 <= 1'b0;
      want_reg <= WANT_NODE;
      want_stage_reg <= '0;
      want_leaf_reg <= '0;
      n_reg <= '0;
      t_core_reg <= '0;
      next_addr_reg <= '0;
    end else begin
      fetch_d1 <= sch_rd_en;
      if (dec_start) begin
        active_reg <= 1'b1;
        n_reg <= start_n_log;
      end
      if (word_valid) begin
        want_reg <= next_want;
        want_stage_reg <= next_stage;
        want_leaf_reg <= next_leaf;
        end_reg <= is_end;
      end
      t_core_reg <= t_core_now;
      if (sch_rd_en) begin
        next_addr_reg <= (dec_start ? SCH_AW'(1) : next_addr_reg) + SCH_AW'(1);
      end
    end
  end

  assign end_held = end_reg;
  assign t_core_held = t_core_reg;
  assign end_now = word_valid ? is_end : end_reg;
  assign t_core_now = dec_start ? 16'(`FSL_COST_INIT) + 16'(cost(word, n)) :
      (word_valid ? t_core_reg + 16'(cost(word, n)) : t_core_reg);

  // words are fetched once each, in address order, from word 1 after dec_start
  assign fetch_in_order = !sch_rd_en || (sch_rd_addr == (dec_start ? SCH_AW'(1) : next_addr_reg));

endmodule
