`include "fsl_defs.vh"

module fsl_path_chk #(
    parameter LIST_SIZE = 8
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   dec_init,
    input logic                                   upd_valid,
    input logic [       LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,
    input logic                                   split_valid,
    input logic [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    input logic [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    input logic                                   sel_valid,
    input logic [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input logic [                  LIST_SIZE-1:0] sel_branch,
    input logic [                  LIST_SIZE-1:0] sel_live,
    input logic [                  LIST_SIZE-1:0] live,
    input logic [        LIST_SIZE*`FSL_PM_W-1:0] metric
);

  localparam int PM_W = `FSL_PM_W;
  localparam int PEN_W = `FSL_PEN_W;
  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int CANDS = 2 * LIST_SIZE;

  // split snapshot
  logic [LIST_SIZE-1:0] snap_live;
  logic [LIST_SIZE*PM_W-1:0] snap_metric;
  logic [LIST_SIZE*PEN_W-1:0] snap_pen0;
  logic [LIST_SIZE*PEN_W-1:0] snap_pen1;

  always_ff @(posedge clk) begin
    if (split_valid) begin
      snap_live   <= live;
      snap_metric <= metric;
      snap_pen0   <= split_pen0;
      snap_pen1   <= split_pen1;
    end
  end

  function automatic int cand_metric(int c);
    int sum;
    int pen;
    pen = (c % 2 == 1) ? int'(snap_pen1[(c/2)*PEN_W+:PEN_W]) : int'(snap_pen0[(c/2)*PEN_W+:PEN_W]);
    sum = int'(snap_metric[(c/2)*PM_W+:PM_W]) + pen;
    return (sum > `FSL_PM_MAX) ? `FSL_PM_MAX : sum;
  endfunction

  function automatic bit precedes(int a, int b);
    int ma;
    int mb;
    ma = cand_metric(a);
    mb = cand_metric(b);
    return (ma < mb) || (ma == mb && a < b);
  endfunction

  function automatic int count_ones(logic [LIST_SIZE-1:0] value);
    int n;
    n = 0;
    for (int i = 0; i < LIST_SIZE; i++) n += int'(value[i]);
    return n;
  endfunction

  // chosen candidates are valid, distinct and the smallest in (metric, index) order
  function automatic bit selection_ok();
    bit chosen[CANDS];
    logic [SLOT_W:0] cand;
    logic [SLOT_W-1:0] parent;
    for (int c = 0; c < CANDS; c++) chosen[c] = 1'b0;
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (sel_live[i]) begin
        parent = sel_parent[i*SLOT_W+:SLOT_W];
        cand   = {parent, sel_branch[i]};
        if (!snap_live[parent]) return 1'b0;
        if (chosen[cand]) return 1'b0;
        chosen[cand] = 1'b1;
      end
    end
    for (int a = 0; a < CANDS; a++) begin
      for (int b = 0; b < CANDS; b++) begin
        if (chosen[a] && !chosen[b] && snap_live[b/2] && !precedes(a, b)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // a parent with a surviving child keeps its own slot
  function automatic bit stays_ok();
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (sel_live[i] && int'(sel_parent[i*SLOT_W+:SLOT_W]) != i) begin
        if (!sel_branch[i]) return 1'b0;
        if (!sel_live[sel_parent[i*SLOT_W+:SLOT_W]]) return 1'b0;
        if (sel_parent[sel_parent[i*SLOT_W+:SLOT_W]*SLOT_W+:SLOT_W] != sel_parent[i*SLOT_W+:SLOT_W])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int expected_live_count();
    int doubled;
    doubled = 2 * count_ones(snap_live);
    return (doubled < LIST_SIZE) ? doubled : LIST_SIZE;
  endfunction

  function automatic bit normalized();
    bit zero_seen;
    zero_seen = 1'b0;
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (!live[i] && metric[i*PM_W+:PM_W] != '0) return 1'b0;
      if (live[i] && metric[i*PM_W+:PM_W] == '0) zero_seen = 1'b1;
    end
    return zero_seen || live == '0;
  endfunction

  // kept set: rank in (metric, candidate index) order below L
  function automatic bit kept(int c);
    int ahead;
    if (!snap_live[c/2]) return 1'b0;
    ahead = 0;
    for (int d = 0; d < CANDS; d++) begin
      if (snap_live[d/2] && precedes(d, c)) ahead++;
    end
    return ahead < LIST_SIZE;
  endfunction

  function automatic bit kept_set_ok();
    bit chosen[CANDS];
    for (int c = 0; c < CANDS; c++) chosen[c] = 1'b0;
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (sel_live[i]) chosen[{sel_parent[i*SLOT_W+:SLOT_W], sel_branch[i]}] = 1'b1;
    end
    for (int c = 0; c < CANDS; c++) begin
      if (chosen[c] != kept(c)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // expected slot assignment: a kept branch-0 child stays in its parent's slot, else
  // a kept branch-1 child does; extra children in increasing candidate index take the
  // free slots in increasing slot index
  function automatic bit assignment_ok();
    int want_parent[LIST_SIZE];
    bit want_branch[LIST_SIZE];
    bit want_live  [LIST_SIZE];
    int next_free;
    for (int i = 0; i < LIST_SIZE; i++) begin
      want_parent[i] = i;
      want_branch[i] = 1'b0;
      want_live[i]   = kept(2 * i) || kept(2 * i + 1);
      if (!kept(2 * i) && kept(2 * i + 1)) want_branch[i] = 1'b1;
    end
    next_free = 0;
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (kept(2 * p) && kept(2 * p + 1)) begin
        while (next_free < LIST_SIZE && want_live[next_free]) next_free++;
        if (next_free == LIST_SIZE) return 1'b0;
        want_parent[next_free] = p;
        want_branch[next_free] = 1'b1;
        want_live[next_free]   = 1'b1;
      end
    end
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (sel_live[i] != want_live[i]) return 1'b0;
      if (int'(sel_parent[i*SLOT_W+:SLOT_W]) != want_parent[i]) return 1'b0;
      if (sel_branch[i] != want_branch[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // metrics the list must hold after a selection: the chosen candidate's saturated
  // sum less the smallest kept one
  function automatic int kept_floor();
    int low;
    low = `FSL_PM_MAX;
    for (int c = 0; c < CANDS; c++) begin
      if (kept(c) && cand_metric(c) < low) low = cand_metric(c);
    end
    return low;
  endfunction

  logic sel_done;
  logic [LIST_SIZE-1:0] sel_live_held;
  logic [LIST_SIZE*PM_W-1:0] sel_metric_want;

  always_ff @(posedge clk) begin
    if (rst) begin
      sel_done <= 1'b0;
    end else begin
      sel_done <= sel_valid && !dec_init;
    end
    if (sel_valid) begin
      sel_live_held <= sel_live;
      for (int i = 0; i < LIST_SIZE; i++) begin
        sel_metric_want[i*PM_W+:PM_W] <= sel_live[i] ?
            PM_W'(cand_metric(2 * int'(sel_parent[i*SLOT_W+:SLOT_W]) + int'(sel_branch[i])) -
                  kept_floor()) : '0;
      end
    end
  end

  // metric update snapshot and the list it must give two cycles later
  logic upd_d1;
  logic upd_d2;
  logic [LIST_SIZE-1:0] upd_live;
  logic [LIST_SIZE*PM_W-1:0] upd_metric;
  logic [LIST_SIZE*PEN_W-1:0] upd_snap_delta;

  always_ff @(posedge clk) begin
    if (rst) begin
      upd_d1 <= 1'b0;
      upd_d2 <= 1'b0;
    end else begin
      upd_d1 <= upd_valid;
      upd_d2 <= upd_d1 && !dec_init && !sel_valid;
    end
    if (upd_valid) begin
      upd_live <= live;
      upd_metric <= metric;
      upd_snap_delta <= upd_delta;
    end
  end

  function automatic int upd_sum(int i);
    int sum;
    sum = int'(upd_metric[i*PM_W+:PM_W]) + int'(upd_snap_delta[i*PEN_W+:PEN_W]);
    return (sum > `FSL_PM_MAX) ? `FSL_PM_MAX : sum;
  endfunction

  function automatic bit update_ok();
    int low;
    low = `FSL_PM_MAX;
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (upd_live[i] && upd_sum(i) < low) low = upd_sum(i);
    end
    if (live != upd_live) return 1'b0;
    for (int i = 0; i < LIST_SIZE; i++) begin
      if (int'(metric[i*PM_W+:PM_W]) != (upd_live[i] ? upd_sum(i) - low : 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // strobe spacing
  a_split_spacing :
  assert property (@(posedge clk) disable iff (rst)
      split_valid |=> !split_valid && !upd_valid && !dec_init ##1 !split_valid && !upd_valid && !dec_init);
  a_upd_spacing :
  assert property (@(posedge clk) disable iff (rst)
      upd_valid |=> !split_valid && !upd_valid && !dec_init);
  a_init_alone :
  assert property (@(posedge clk) disable iff (rst) dec_init |-> !split_valid && !upd_valid);

  // selection pipeline
  a_sel_latency :
  assert property (@(posedge clk) disable iff (rst) split_valid |-> ##2 sel_valid);
  a_sel_cause :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> $past(split_valid, 2));
  a_sel_smallest :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> selection_ok());
  a_sel_stays :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> stays_ok());
  a_sel_count :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> count_ones(
      sel_live
  ) == expected_live_count());
  a_sel_dead_self :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> (sel_branch & ~sel_live) == '0);
  a_sel_applied :
  assert property (@(posedge clk) disable iff (rst) sel_valid && !dec_init |=> live == $past(
      sel_live
  ));

  a_sel_kept_set :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> kept_set_ok());
  a_sel_free_order :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> assignment_ok());

  // list values after a selection and after an update
  a_sel_metric :
  assert property (@(posedge clk) disable iff (rst)
      sel_done |-> live == sel_live_held && metric == sel_metric_want)
  else $error("metrics after a selection differ from the saturated, normalized candidates");
  a_upd_metric :
  assert property (@(posedge clk) disable iff (rst) upd_d2 |-> update_ok())
  else $error("metrics after an update differ from the saturated, normalized sums");
  a_list_hold :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      dec_init
  ) && !sel_done && !upd_d2 |-> $stable(
      live
  ) && $stable(
      metric
  ));

  // metric invariants
  a_normalized :
  assert property (@(posedge clk) disable iff (rst) normalized());
  a_never_empty :
  assert property (@(posedge clk) disable iff (rst) $past(
      live != '0
  ) && !$past(
      rst
  ) |-> live != '0);
  a_init_state :
  assert property (@(posedge clk) disable iff (rst)
      dec_init |=> live == {{(LIST_SIZE - 1) {1'b0}}, 1'b1});

  c_full_list :
  cover property (@(posedge clk) sel_valid && sel_live == '1);
  c_saturated :
  cover property (@(posedge clk) sel_valid && kept_floor() == `FSL_PM_MAX);
  c_extra_child :
  cover property (@(posedge clk) sel_valid && sel_parent[SLOT_W-1:0] != '0 && sel_live[0]);

endmodule

bind fsl_path fsl_path_chk #(
    .LIST_SIZE(LIST_SIZE)
) u_fsl_path_chk (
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
