`include "fsl_defs.vh"

module fsl_path_formal #(
    parameter int LIST_SIZE = 2
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          dec_init,
    input logic                          upd_valid,
    input logic [LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,
    input logic                          split_valid,
    input logic [LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    input logic [LIST_SIZE*`FSL_PEN_W-1:0] split_pen1
);

  localparam int L = LIST_SIZE;
  localparam int PM_W = `FSL_PM_W;
  localparam int PEN_W = `FSL_PEN_W;
  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int CANDS = 2 * LIST_SIZE;
  localparam int WIDE_W = PEN_W + 2;
  localparam logic [WIDE_W-1:0] PM_MAX = WIDE_W'(`FSL_PM_MAX);

  logic                  sel_valid;
  logic [L*SLOT_W-1:0]   sel_parent;
  logic [L-1:0]          sel_branch;
  logic [L-1:0]          sel_live;
  logic [L-1:0]          live;
  logic [L*PM_W-1:0]     metric;

  fsl_path #(
      .LIST_SIZE(LIST_SIZE)
  ) dut (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_init),
      .upd_valid(upd_valid),
      .upd_delta(upd_delta),
      .split_valid(split_valid),
      .split_pen0(split_pen0),
      .split_pen1(split_pen1),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .sel_live(sel_live),
      .live(live),
      .metric(metric)
  );

  // strobe history, cleared by reset like the pipeline it shadows
  logic started = 1'b0;
  logic split_d1;
  logic split_d2;
  logic split_d3;
  logic upd_d1;
  logic upd_d2;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      split_d1 <= 1'b0;
      split_d2 <= 1'b0;
      split_d3 <= 1'b0;
      upd_d1   <= 1'b0;
      upd_d2   <= 1'b0;
    end else begin
      split_d1 <= split_valid;
      split_d2 <= split_d1;
      split_d3 <= split_d2;
      upd_d1   <= upd_valid;
      upd_d2   <= upd_d1;
    end
  end

  // interface spacing: after a split at c nothing at c+1 and c+2, after an
  // update at c nothing at c+1, dec_init alone
  always_comb begin
    if (!started) assume (rst);
    if (split_d1 || split_d2) assume (!split_valid && !upd_valid && !dec_init);
    if (upd_d1) assume (!split_valid && !upd_valid && !dec_init);
    if (dec_init) assume (!split_valid && !upd_valid);
  end

  // snapshots of the list and the inputs at the strobe
  logic [L-1:0]       snap_live;
  logic [L*PM_W-1:0]  snap_metric;
  logic [L*PEN_W-1:0] snap_pen0;
  logic [L*PEN_W-1:0] snap_pen1;
  logic [L*PEN_W-1:0] snap_delta;

  always_ff @(posedge clk) begin
    if (split_valid || upd_valid) begin
      snap_live   <= live;
      snap_metric <= metric;
    end
    if (split_valid) begin
      snap_pen0 <= split_pen0;
      snap_pen1 <= split_pen1;
    end
    if (upd_valid) begin
      snap_delta <= upd_delta;
    end
  end

  // reference selection in the total order (metric, candidate index)
  logic [WIDE_W-1:0] cand_metric[CANDS];
  logic [CANDS-1:0]  cand_valid;
  logic [CANDS-1:0]  cand_keep;
  logic [WIDE_W-1:0] keep_floor;

  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      logic [WIDE_W-1:0] sum;
      sum = WIDE_W'(snap_metric[(c/2)*PM_W+:PM_W]) +
          WIDE_W'((c % 2 == 1) ? snap_pen1[(c/2)*PEN_W+:PEN_W] : snap_pen0[(c/2)*PEN_W+:PEN_W]);
      cand_metric[c] = (sum > PM_MAX) ? PM_MAX : sum;
      cand_valid[c]  = snap_live[c/2];
    end
    for (int c = 0; c < CANDS; c++) begin
      int ahead;
      ahead = 0;
      for (int d = 0; d < CANDS; d++) begin
        if (cand_valid[d] && (cand_metric[d] < cand_metric[c] ||
                              (cand_metric[d] == cand_metric[c] && d < c))) begin
          ahead = ahead + 1;
        end
      end
      cand_keep[c] = cand_valid[c] && ahead < L;
    end
    keep_floor = PM_MAX;
    for (int c = 0; c < CANDS; c++) begin
      if (cand_keep[c] && cand_metric[c] < keep_floor) keep_floor = cand_metric[c];
    end
  end

  // what the selection chose, read from its slot outputs
  logic [CANDS-1:0] chosen;
  logic [CANDS-1:0] chosen_twice;
  logic [SLOT_W:0]  chosen_cand[L];
  int               live_before;
  int               live_after;

  always_comb begin
    chosen = '0;
    chosen_twice = '0;
    for (int i = 0; i < L; i++) begin
      chosen_cand[i] = {sel_parent[i*SLOT_W+:SLOT_W], sel_branch[i]};
      if (sel_live[i]) begin
        if (chosen[chosen_cand[i]]) chosen_twice[chosen_cand[i]] = 1'b1;
        chosen[chosen_cand[i]] = 1'b1;
      end
    end
    live_before = 0;
    live_after  = 0;
    for (int i = 0; i < L; i++) begin
      live_before = live_before + int'(snap_live[i]);
      live_after  = live_after + int'(sel_live[i]);
    end
  end

  // slot assignment: a kept parent holds its own slot, extra children fill the
  // other slots in ascending order
  logic assign_ok;

  always_comb begin
    assign_ok = 1'b1;
    for (int i = 0; i < L; i++) begin
      logic [SLOT_W-1:0] parent;
      parent = sel_parent[i*SLOT_W+:SLOT_W];
      if (!sel_live[i] && (int'(parent) != i || sel_branch[i])) assign_ok = 1'b0;
      if (cand_keep[2*i] && !(sel_live[i] && int'(parent) == i && !sel_branch[i])) assign_ok = 1'b0;
      if (!cand_keep[2*i] && cand_keep[2*i+1] && !(sel_live[i] && int'(parent) == i && sel_branch[i]))
        assign_ok = 1'b0;
      if (sel_live[i] && int'(parent) != i) begin
        if (!sel_branch[i] || !cand_keep[2*parent]) assign_ok = 1'b0;
        for (int j = 0; j < L; j++) begin
          if (j > i && sel_live[j] && sel_parent[j*SLOT_W+:SLOT_W] != SLOT_W'(j) &&
              sel_parent[j*SLOT_W+:SLOT_W] <= parent)
            assign_ok = 1'b0;
          if (j < i && !cand_keep[2*j] && !cand_keep[2*j+1] && !sel_live[j]) assign_ok = 1'b0;
        end
      end
    end
  end

  // expected list after the selection, visible the cycle after sel_valid
  logic [L-1:0]       exp_sel_live;
  logic [L*PM_W-1:0]  exp_sel_metric;

  always_comb begin
    for (int i = 0; i < L; i++) begin
      exp_sel_live[i] = sel_live[i];
      exp_sel_metric[i*PM_W+:PM_W] = sel_live[i] ?
          PM_W'(cand_metric[chosen_cand[i]] - keep_floor) : '0;
    end
  end

  logic              sel_d1;
  logic [L-1:0]      sel_live_d1;
  logic [L*PM_W-1:0] sel_metric_d1;

  always_ff @(posedge clk) begin
    if (rst) begin
      sel_d1 <= 1'b0;
    end else begin
      sel_d1 <= sel_valid;
    end
    sel_live_d1   <= exp_sel_live;
    sel_metric_d1 <= exp_sel_metric;
  end

  // expected list after a metric update
  logic [WIDE_W-1:0] upd_sum[L];
  logic [WIDE_W-1:0] upd_floor;
  logic [L*PM_W-1:0] exp_upd_metric;

  always_comb begin
    upd_floor = PM_MAX;
    for (int i = 0; i < L; i++) begin
      logic [WIDE_W-1:0] sum;
      sum = WIDE_W'(snap_metric[i*PM_W+:PM_W]) + WIDE_W'(snap_delta[i*PEN_W+:PEN_W]);
      upd_sum[i] = (sum > PM_MAX) ? PM_MAX : sum;
      if (snap_live[i] && upd_sum[i] < upd_floor) upd_floor = upd_sum[i];
    end
    for (int i = 0; i < L; i++) begin
      exp_upd_metric[i*PM_W+:PM_W] = snap_live[i] ? PM_W'(upd_sum[i] - upd_floor) : '0;
    end
  end

  // normalization
  logic zero_seen;
  logic dead_zero;

  always_comb begin
    zero_seen = 1'b0;
    dead_zero = 1'b1;
    for (int i = 0; i < L; i++) begin
      if (live[i] && metric[i*PM_W+:PM_W] == '0) zero_seen = 1'b1;
      if (!live[i] && metric[i*PM_W+:PM_W] != '0) dead_zero = 1'b0;
    end
  end

  wire checking = started && !rst;

  // selection keeps the L smallest candidates
  a_sel_timing : assert property (@(posedge clk) !checking || sel_valid == split_d2);
  a_sel_set : assert property (@(posedge clk) !checking || !sel_valid || chosen == cand_keep);
  a_sel_distinct : assert property (@(posedge clk) !checking || !sel_valid || chosen_twice == '0);
  a_sel_count : assert property (@(posedge clk)
      !checking || !sel_valid || live_after == ((2 * live_before < L) ? 2 * live_before : L));
  a_sel_assign : assert property (@(posedge clk) !checking || !sel_valid || assign_ok);

  // every new live slot's parent was live
  logic parents_live;

  always_comb begin
    parents_live = 1'b1;
    for (int i = 0; i < L; i++) begin
      if (sel_live[i] && !snap_live[sel_parent[i*SLOT_W+:SLOT_W]]) parents_live = 1'b0;
    end
  end

  a_parent_live : assert property (@(posedge clk) !checking || !sel_valid || parents_live);

  // list state after a selection and after an update, saturated and normalized
  a_sel_applied : assert property (@(posedge clk)
      !checking || !sel_d1 || (live == sel_live_d1 && metric == sel_metric_d1));
  a_upd_applied : assert property (@(posedge clk)
      !checking || !upd_d2 || (live == snap_live && metric == exp_upd_metric));
  a_init_applied : assert property (@(posedge clk)
      !checking || !$past(dec_init) || $past(rst) || (live == L'(1) && metric == '0));
  a_hold : assert property (@(posedge clk)
      !checking || $past(rst) || $past(dec_init) || sel_d1 || upd_d2 ||
      (live == $past(live) && metric == $past(metric)));
  a_min_zero : assert property (@(posedge clk) !checking || live == '0 || zero_seen);
  a_dead_zero : assert property (@(posedge clk) !checking || dead_zero);

  // reachability
  always_comb begin
    if (checking) begin
      c_full : cover (sel_valid && sel_live == '1 && snap_live != '1);
      c_saturated : cover (sel_valid && keep_floor == PM_MAX);
      c_tie : cover (sel_valid && cand_valid == '1 && cand_metric[0] == cand_metric[CANDS-1] &&
                     cand_keep[0] && !cand_keep[CANDS-1]);
      c_extra_moved : cover (sel_valid && sel_live[0] && sel_parent[SLOT_W-1:0] != '0);
    end
  end

endmodule
