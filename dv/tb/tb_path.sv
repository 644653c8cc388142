`include "fsl_defs.vh"

module tb_path #(
    parameter int LIST_SIZE = 8,
    parameter int SEED = 1,
    parameter int OPS = 20000
);

  localparam int PM_W = `FSL_PM_W;
  localparam int PEN_W = `FSL_PEN_W;
  localparam int PM_MAX = `FSL_PM_MAX;
  localparam int SLOT_W = $clog2(LIST_SIZE);
  localparam int CANDS = 2 * LIST_SIZE;

  logic clk;
  logic rst = 1'b1;
  logic dec_init = 1'b0;
  logic upd_valid = 1'b0;
  logic [LIST_SIZE*PEN_W-1:0] upd_delta = '0;
  logic split_valid = 1'b0;
  logic [LIST_SIZE*PEN_W-1:0] split_pen0 = '0;
  logic [LIST_SIZE*PEN_W-1:0] split_pen1 = '0;
  wire sel_valid;
  wire [LIST_SIZE*SLOT_W-1:0] sel_parent;
  wire [LIST_SIZE-1:0] sel_branch;
  wire [LIST_SIZE-1:0] sel_live;
  wire [LIST_SIZE-1:0] live;
  wire [LIST_SIZE*PM_W-1:0] metric;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference list state
  bit model_live[LIST_SIZE];
  int model_pm[LIST_SIZE];

  // expected selection
  int exp_parent[LIST_SIZE];
  bit exp_branch[LIST_SIZE];
  bit exp_live[LIST_SIZE];

  int seed;
  int errors = 0;
  int splits = 0;
  int updates = 0;
  int boundary_ties = 0;
  int saturations = 0;
  int full_splits = 0;
  int moved_children = 0;
  int resets_in_flight = 0;

  // state checks are enabled only while no operation is in flight
  bit quiet = 1'b0;
  bit sel_expected = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0t: %s", $time, what);
  endtask

  function automatic int sat(int value);
    return (value > PM_MAX) ? PM_MAX : value;
  endfunction

  // normalization over live slots, dead slots read zero
  function automatic void model_normalize();
    int low;
    bit any;
    any = 1'b0;
    low = 0;
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (model_live[l] && (!any || model_pm[l] < low)) begin
        low = model_pm[l];
        any = 1'b1;
      end
    end
    for (int l = 0; l < LIST_SIZE; l++) model_pm[l] = model_live[l] ? model_pm[l] - low : 0;
  endfunction

  function automatic void model_init();
    for (int l = 0; l < LIST_SIZE; l++) begin
      model_live[l] = (l == 0);
      model_pm[l]   = 0;
    end
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < LIST_SIZE; l++) begin
      model_live[l] = 1'b0;
      model_pm[l]   = 0;
    end
  endfunction

  function automatic void model_update(int delta[LIST_SIZE]);
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (model_live[l]) model_pm[l] = sat(model_pm[l] + delta[l]);
    end
    model_normalize();
  endfunction

  // split: sort the valid candidates by (metric, index), keep min(L, valid), then
  // place branch-0 children in their parent's slot and extra children in free slots
  function automatic void model_split(int pen0[LIST_SIZE], int pen1[LIST_SIZE]);
    int order[$];
    int cm[CANDS];
    bit survive[CANDS];
    bit taken[LIST_SIZE];
    int free_slots[$];
    int new_pm[LIST_SIZE];
    int keep;
    int tmp;
    int slot;
    for (int c = 0; c < CANDS; c++) begin
      cm[c] = sat(model_pm[c/2] + ((c % 2 == 1) ? pen1[c/2] : pen0[c/2]));
      survive[c] = 1'b0;
      if (model_live[c/2]) order.push_back(c);
      if (model_live[c/2] && model_pm[c/2] + ((c % 2 == 1) ? pen1[c/2] : pen0[c/2]) > PM_MAX)
        saturations++;
    end
    for (int a = 0; a < order.size(); a++) begin
      for (int b = a + 1; b < order.size(); b++) begin
        if (cm[order[b]] < cm[order[a]] || (cm[order[b]] == cm[order[a]] && order[b] < order[a])) begin
          tmp = order[a];
          order[a] = order[b];
          order[b] = tmp;
        end
      end
    end
    keep = (order.size() < LIST_SIZE) ? order.size() : LIST_SIZE;
    for (int k = 0; k < keep; k++) survive[order[k]] = 1'b1;
    if (keep < order.size() && cm[order[keep]] == cm[order[keep-1]]) boundary_ties++;
    if (keep == LIST_SIZE && order.size() == CANDS) full_splits++;
    for (int l = 0; l < LIST_SIZE; l++) begin
      taken[l] = 1'b0;
      exp_parent[l] = l;
      exp_branch[l] = 1'b0;
      exp_live[l] = 1'b0;
      new_pm[l] = 0;
    end
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (survive[2*p] || survive[2*p+1]) begin
        taken[p] = 1'b1;
        exp_parent[p] = p;
        exp_branch[p] = !survive[2*p];
        exp_live[p] = 1'b1;
        new_pm[p] = survive[2*p] ? cm[2*p] : cm[2*p+1];
      end
    end
    for (int l = 0; l < LIST_SIZE; l++) if (!taken[l]) free_slots.push_back(l);
    for (int c = 0; c < CANDS; c++) begin
      if (c % 2 == 1 && survive[c] && survive[c-1]) begin
        slot = free_slots.pop_front();
        exp_parent[slot] = c / 2;
        exp_branch[slot] = 1'b1;
        exp_live[slot] = 1'b1;
        new_pm[slot] = cm[c];
        moved_children++;
      end
    end
    for (int l = 0; l < LIST_SIZE; l++) begin
      model_live[l] = exp_live[l];
      model_pm[l]   = new_pm[l];
    end
    model_normalize();
  endfunction

  // penalty mix: ties, mid-range, saturating
  function automatic int random_pen(int style);
    case (style)
      0: return $urandom_range(0, 3);
      1: return $urandom_range(0, 200);
      2: return $urandom_range(0, (1 << PEN_W) - 1);
      default:
      return ($urandom_range(0, 1) == 1) ? $urandom_range(3900, 4200) : $urandom_range(0, 2);
    endcase
  endfunction

  task automatic check_state(string where);
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (live[l] !== model_live[l])
        fail($sformatf("%s: live[%0d] = %0b, expected %0b", where, l, live[l], model_live[l]));
      if (int'(metric[l*PM_W+:PM_W]) !== model_pm[l])
        fail($sformatf(
             "%s: metric[%0d] = %0d, expected %0d", where, l, metric[l*PM_W+:PM_W], model_pm[l]));
    end
  endtask

  task automatic check_selection();
    if (sel_valid !== 1'b1) fail("sel_valid missing two cycles after split_valid");
    for (int l = 0; l < LIST_SIZE; l++) begin
      if (sel_live[l] !== exp_live[l])
        fail($sformatf("sel_live[%0d] = %0b, expected %0b", l, sel_live[l], exp_live[l]));
      if (int'(sel_parent[l*SLOT_W+:SLOT_W]) !== exp_parent[l])
        fail($sformatf(
             "sel_parent[%0d] = %0d, expected %0d", l, sel_parent[l*SLOT_W+:SLOT_W], exp_parent[l]
             ));
      if (sel_branch[l] !== exp_branch[l])
        fail($sformatf("sel_branch[%0d] = %0b, expected %0b", l, sel_branch[l], exp_branch[l]));
    end
  endtask

  // continuous checks
  always @(negedge clk) begin
    if (!rst) begin
      if (!sel_expected && sel_valid !== 1'b0) fail("unexpected sel_valid");
      if (quiet) check_state("idle");
    end
  end

  task automatic do_split(int style, bit reset_midway);
    int pen0[LIST_SIZE];
    int pen1[LIST_SIZE];
    for (int l = 0; l < LIST_SIZE; l++) begin
      pen0[l] = random_pen(style);
      pen1[l] = random_pen(style);
      split_pen0[l*PEN_W+:PEN_W] = PEN_W'(pen0[l]);
      split_pen1[l*PEN_W+:PEN_W] = PEN_W'(pen1[l]);
    end
    quiet = 1'b0;
    split_valid = 1'b1;
    model_split(pen0, pen1);
    splits++;
    @(negedge clk);
    split_valid = 1'b0;
    split_pen0  = {LIST_SIZE * PEN_W{1'b1}};
    split_pen1  = {LIST_SIZE * PEN_W{1'b1}};
    if (reset_midway) begin
      rst = 1'b1;
      model_reset();
      resets_in_flight++;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst = 1'b0;
      // dec_init may come in the first cycle after reset
      repeat ($urandom_range(
          0, 3
      )) begin
        if (sel_valid !== 1'b0) fail("selection survived reset");
        check_state("after reset");
        @(negedge clk);
      end
      if (sel_valid !== 1'b0) fail("selection survived reset");
      dec_init = 1'b1;
      model_init();
      @(negedge clk);
      dec_init = 1'b0;
      quiet = 1'b1;
      return;
    end
    @(negedge clk);
    sel_expected = 1'b1;
    check_selection();
    @(negedge clk);
    sel_expected = 1'b0;
    check_state("after split");
    quiet = 1'b1;
  endtask

  task automatic do_update();
    int delta[LIST_SIZE];
    for (int l = 0; l < LIST_SIZE; l++) begin
      case ($urandom_range(
          0, 3
      ))
        0: delta[l] = 0;
        1: delta[l] = $urandom_range(0, 40);
        2: delta[l] = $urandom_range(0, 1000);
        default: delta[l] = $urandom_range(0, (1 << PEN_W) - 1);
      endcase
      upd_delta[l*PEN_W+:PEN_W] = PEN_W'(delta[l]);
    end
    quiet = 1'b0;
    upd_valid = 1'b1;
    model_update(delta);
    updates++;
    @(negedge clk);
    upd_valid = 1'b0;
    upd_delta = {LIST_SIZE * PEN_W{1'b1}};
    @(negedge clk);
    check_state("after update");
    quiet = 1'b1;
  endtask

  initial begin
    int choice;
    int style;
    bit last_split;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    model_reset();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    check_state("out of reset");
    dec_init = 1'b1;
    model_init();
    @(negedge clk);
    dec_init = 1'b0;
    quiet = 1'b1;
    style = 0;
    last_split = 1'b0;
    for (int op = 0; op < OPS; op++) begin
      if (op % 97 == 0) style = $urandom_range(0, 3);
      choice = $urandom_range(0, 99);
      if (choice < 60) begin
        // a split right after a split needs one more cycle
        if (last_split) @(negedge clk);
        repeat ($urandom_range(0, 1) * $urandom_range(0, 3)) @(negedge clk);
        do_split(style, $urandom_range(0, 499) == 0);
        last_split = 1'b1;
      end else if (choice < 90) begin
        repeat ($urandom_range(0, 1) * $urandom_range(0, 3)) @(negedge clk);
        do_update();
        last_split = 1'b0;
      end else begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        quiet = 1'b0;
        dec_init = 1'b1;
        model_init();
        @(negedge clk);
        dec_init = 1'b0;
        quiet = 1'b1;
        last_split = 1'b0;
      end
    end
    repeat (4) @(negedge clk);
    $display(
        "tb_path L=%0d seed=%0d: %0d splits, %0d updates, %0d full, %0d boundary ties, %0d saturating candidates, %0d moved children, %0d resets in flight",
        LIST_SIZE, seed, splits, updates, full_splits, boundary_ties, saturations, moved_children,
        resets_in_flight);
    if (boundary_ties == 0) fail("no tie at the selection boundary was exercised");
    if (saturations == 0) fail("no saturating candidate was exercised");
    if (moved_children == 0) fail("no extra child moved to a free slot");
    if (resets_in_flight == 0) fail("no reset during a split");
    if (errors == 0) begin
      $display("PASS tb_path L=%0d seed=%0d", LIST_SIZE, seed);
      $finish;
    end else begin
      $display("FAIL tb_path L=%0d seed=%0d: %0d errors", LIST_SIZE, seed, errors);
      $fatal(1);
    end
  end

  initial begin
    #(64'd200 * OPS * 10);
    $display("FAIL tb_path: time-out");
    $fatal(1);
  end

endmodule
