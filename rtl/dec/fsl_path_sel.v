`include "fsl_defs.vh"

module fsl_path_sel #(
    parameter LIST_SIZE = 8
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   split_valid,
    input  wire [                  LIST_SIZE-1:0] live,
    input  wire [        LIST_SIZE*`FSL_PM_W-1:0] metric,
    input  wire [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    input  wire [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    output reg                                    sel_valid,
    output reg  [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    output reg  [                  LIST_SIZE-1:0] sel_branch,
    output reg  [                  LIST_SIZE-1:0] sel_live,
    output reg  [        LIST_SIZE*`FSL_PM_W-1:0] sel_metric
);

  localparam PM_W = `FSL_PM_W;
  localparam PEN_W = `FSL_PEN_W;
  localparam SUM_W = PEN_W + 1;
  localparam CANDS = 2 * LIST_SIZE;
  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam RANK_W = $clog2(CANDS);
  localparam PAIRS = CANDS * (CANDS - 1) / 2;
  localparam [31:0] LIST_COUNT = LIST_SIZE;
  localparam [RANK_W-1:0] KEEP_LIMIT = LIST_COUNT[RANK_W-1:0];
  localparam [PM_W-1:0] PM_MAX = `FSL_PM_MAX;

  integer c;
  integer i;
  integer j;
  integer p;
  integer q;
  integer f;

  // candidate metrics, index 2 * slot + branch
  reg [SUM_W-1:0] cand_sum;
  reg [CANDS*PM_W-1:0] cand_metric;
  reg [CANDS-1:0] cand_valid;

  always @* begin
    cand_metric = {CANDS * PM_W{1'b0}};
    cand_valid = {CANDS{1'b0}};
    cand_sum = {SUM_W{1'b0}};
    for (c = 0; c < CANDS; c = c + 1) begin
      if (c[0]) begin
        cand_sum = {{(SUM_W - PM_W) {1'b0}}, metric[(c>>1)*PM_W+:PM_W]}
            + {1'b0, split_pen1[(c>>1)*PEN_W+:PEN_W]};
      end else begin
        cand_sum = {{(SUM_W - PM_W) {1'b0}}, metric[(c>>1)*PM_W+:PM_W]}
            + {1'b0, split_pen0[(c>>1)*PEN_W+:PEN_W]};
      end
      if (|cand_sum[SUM_W-1:PM_W]) begin
        cand_metric[c*PM_W+:PM_W] = PM_MAX;
      end else begin
        cand_metric[c*PM_W+:PM_W] = cand_sum[PM_W-1:0];
      end
      cand_valid[c] = live[c>>1];
    end
  end

  // pairwise order, bit for (i, j) with i < j set when i precedes j.
  // every pair is compared once here, so stage two only counts predecessors, which is
  // shallower than a sorting network and closes at 480 MHz.
  wire [PAIRS-1:0] precede;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < CANDS; gi = gi + 1) begin : g_row
      for (gj = gi + 1; gj < CANDS; gj = gj + 1) begin : g_col
        localparam integer PAIR = gi * CANDS - (gi * (gi + 1)) / 2 + gj - gi - 1;
        assign precede[PAIR] = ~cand_valid[gj]
            | (cand_valid[gi] & (cand_metric[gi*PM_W+:PM_W] <= cand_metric[gj*PM_W+:PM_W]));
      end
    end
  endgenerate

  // stage one registers
  reg                  stage_valid_reg;
  reg [CANDS*PM_W-1:0] stage_metric_reg;
  reg [     CANDS-1:0] stage_cand_valid_reg;
  reg [     PAIRS-1:0] stage_precede_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= split_valid;
    end
  end

  always @(posedge clk) begin
    if (split_valid) begin
      stage_metric_reg <= cand_metric;
      stage_cand_valid_reg <= cand_valid;
      stage_precede_reg <= precede;
    end
  end

  // full order matrix, bit i * CANDS + j set when i precedes j
  wire [CANDS*CANDS-1:0] order;

  generate
    for (gi = 0; gi < CANDS; gi = gi + 1) begin : g_full_row
      for (gj = 0; gj < CANDS; gj = gj + 1) begin : g_full_col
        localparam integer LOW = (gi < gj) ? gi : gj;
        localparam integer HIGH = (gi < gj) ? gj : gi;
        localparam integer PAIR = LOW * CANDS - (LOW * (LOW + 1)) / 2 + HIGH - LOW - 1;
        if (gi == gj) begin : g_diag
          assign order[gi*CANDS+gj] = 1'b0;
        end else if (gi < gj) begin : g_upper
          assign order[gi*CANDS+gj] = stage_precede_reg[PAIR];
        end else begin : g_lower
          assign order[gi*CANDS+gj] = ~stage_precede_reg[PAIR];
        end
      end
    end
  endgenerate

  // rank by counting predecessors
  reg [CANDS*RANK_W-1:0] rank;
  reg [CANDS-1:0] survive;
  reg [CANDS-1:0] first;

  always @* begin
    for (j = 0; j < CANDS; j = j + 1) begin
      rank[j*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (i = 0; i < CANDS; i = i + 1) begin
        rank[j*RANK_W+:RANK_W] = rank[j*RANK_W+:RANK_W] + {{(RANK_W - 1) {1'b0}}, order[i*CANDS+j]};
      end
      survive[j] = stage_cand_valid_reg[j] & (rank[j*RANK_W+:RANK_W] < KEEP_LIMIT);
      first[j]   = stage_cand_valid_reg[j];
      for (i = 0; i < CANDS; i = i + 1) begin
        if (order[i*CANDS+j]) begin
          first[j] = 1'b0;
        end
      end
    end
  end

  // normalization by the first candidate
  reg [PM_W-1:0] floor_metric;
  reg [CANDS*PM_W-1:0] norm_metric;

  always @* begin
    floor_metric = {PM_W{1'b0}};
    for (j = 0; j < CANDS; j = j + 1) begin
      if (first[j]) begin
        floor_metric = floor_metric | stage_metric_reg[j*PM_W+:PM_W];
      end
    end
    for (j = 0; j < CANDS; j = j + 1) begin
      norm_metric[j*PM_W+:PM_W] = stage_metric_reg[j*PM_W+:PM_W] - floor_metric;
    end
  end

  // slot assignment
  reg [LIST_SIZE-1:0] keep;
  reg [LIST_SIZE-1:0] extra;
  reg [LIST_SIZE*(SLOT_W+1)-1:0] extra_rank;
  reg [LIST_SIZE*(SLOT_W+1)-1:0] free_rank;
  reg [LIST_SIZE-1:0] take;
  reg [LIST_SIZE*SLOT_W-1:0] next_parent;
  reg [LIST_SIZE-1:0] next_branch;
  reg [LIST_SIZE-1:0] next_live;
  reg [LIST_SIZE*PM_W-1:0] next_metric;

  always @* begin
    for (p = 0; p < LIST_SIZE; p = p + 1) begin
      keep[p]  = survive[2*p] | survive[2*p+1];
      extra[p] = survive[2*p] & survive[2*p+1];
    end
    for (p = 0; p < LIST_SIZE; p = p + 1) begin
      extra_rank[p*(SLOT_W+1)+:SLOT_W+1] = {(SLOT_W + 1) {1'b0}};
      free_rank[p*(SLOT_W+1)+:SLOT_W+1]  = {(SLOT_W + 1) {1'b0}};
      for (q = 0; q < p; q = q + 1) begin
        extra_rank[p*(SLOT_W+1)+:SLOT_W+1] = extra_rank[p*(SLOT_W+1)+:SLOT_W+1] + {{SLOT_W{1'b0}}, extra[q]};
        free_rank[p*(SLOT_W+1)+:SLOT_W+1] = free_rank[p*(SLOT_W+1)+:SLOT_W+1] + {{SLOT_W{1'b0}}, ~keep[q]};
      end
    end
    take = {LIST_SIZE{1'b0}};
    next_parent = {LIST_SIZE * SLOT_W{1'b0}};
    next_branch = {LIST_SIZE{1'b0}};
    next_live = {LIST_SIZE{1'b0}};
    next_metric = {LIST_SIZE * PM_W{1'b0}};
    for (f = 0; f < LIST_SIZE; f = f + 1) begin
      if (keep[f]) begin
        next_parent[f*SLOT_W+:SLOT_W] = f[SLOT_W-1:0];
        next_branch[f] = ~survive[2*f];
        next_live[f] = 1'b1;
        if (survive[2*f]) begin
          next_metric[f*PM_W+:PM_W] = norm_metric[(2*f)*PM_W+:PM_W];
        end else begin
          next_metric[f*PM_W+:PM_W] = norm_metric[(2*f+1)*PM_W+:PM_W];
        end
      end else begin
        for (p = 0; p < LIST_SIZE; p = p + 1) begin
          take[p] = extra[p] & (extra_rank[p*(SLOT_W+1)+:SLOT_W+1] == free_rank[f*(SLOT_W+1)+:SLOT_W+1]);
        end
        next_parent[f*SLOT_W+:SLOT_W] = f[SLOT_W-1:0];
        for (p = 0; p < LIST_SIZE; p = p + 1) begin
          if (take[p]) begin
            next_parent[f*SLOT_W+:SLOT_W] = p[SLOT_W-1:0];
            next_branch[f] = 1'b1;
            next_live[f] = 1'b1;
            next_metric[f*PM_W+:PM_W] = norm_metric[(2*p+1)*PM_W+:PM_W];
          end
        end
      end
    end
  end

  // stage two registers
  always @(posedge clk) begin
    if (rst) begin
      sel_valid  <= 1'b0;
      sel_parent <= {LIST_SIZE * SLOT_W{1'b0}};
      sel_branch <= {LIST_SIZE{1'b0}};
      sel_live   <= {LIST_SIZE{1'b0}};
      sel_metric <= {LIST_SIZE * PM_W{1'b0}};
    end else begin
      sel_valid <= stage_valid_reg;
      if (stage_valid_reg) begin
        sel_parent <= next_parent;
        sel_branch <= next_branch;
        sel_live   <= next_live;
        sel_metric <= next_metric;
      end
    end
  end

endmodule
