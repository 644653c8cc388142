module fsl_sched_late #(
    parameter CYCLE_W  = 32,
    parameter N_STROBE = 4,
    parameter C_SCH    = 32
) (
    input clk,
    input rst,
    input [CYCLE_W-1:0] cycle,
    input [CYCLE_W-1:0] cycle_plus_sch,

    // kept strobes and the strobe entering them on this cycle
    input strobe_enter,
    input [31:0] strobe_enter_slot,
    input [N_STROBE-1:0] kept_valid,
    input [N_STROBE-1:0] kept_held,
    input [CYCLE_W*N_STROBE-1:0] kept_cycle,
    input [CYCLE_W*N_STROBE-1:0] kept_cycle_adm,
    input [32*N_STROBE-1:0] kept_slot,

    // head job, its fields arriving on head_arrive, and its decision
    input head_arrive,
    input [31:0] head_start,
    input [31:0] start,
    input refuse,
    input decide,

    // decision due on the schedule term c, and for a late job its s_k + D_ADM, tick and
    // whether it can reserve
    output term_due,
    output late,
    output [CYCLE_W-1:0] late_base,
    output [CYCLE_W-1:0] late_tick,
    output late_reserve
);

  localparam [CYCLE_W-1:0] D_ADM = 4;
  localparam [CYCLE_W-1:0] SCH_SPACING = C_SCH;

  wire term_busy;
  wire term_held;
  wire [CYCLE_W-1:0] term_stamp;
  wire scheduled;
  wire strobes_lost;

  // per kept strobe: at or past START, exactly START, and later than the schedule term c
  reg [N_STROBE-1:0] reach_reg;
  reg [N_STROBE-1:0] exact_reg;
  reg [N_STROBE-1:0] after_reg;
  reg [N_STROBE-1:0] reach_next;
  reg [N_STROBE-1:0] exact_next;
  reg [N_STROBE-1:0] after_next;
  wire [N_STROBE-1:0] head_reach;
  wire [N_STROBE-1:0] head_exact;
  wire [N_STROBE-1:0] after_term;
  wire [31:0] enter_head_distance = head_start - strobe_enter_slot;
  wire [31:0] enter_start_distance = start - strobe_enter_slot;
  wire enter_head_reach = enter_head_distance == 32'd0 || enter_head_distance[31];
  wire enter_start_reach = enter_start_distance == 32'd0 || enter_start_distance[31];

  genvar unit;
  generate
    for (unit = 0; unit < N_STROBE; unit = unit + 1) begin : g_kept
      wire [31:0] slot = kept_slot[32*unit+:32];
      wire [31:0] distance = head_start - slot;
      wire later_than_term;
      assign head_reach[unit] = kept_valid[unit] && (distance == 32'd0 || distance[31]);
      assign head_exact[unit] = kept_valid[unit] && (distance == 32'd0);

      // a term that is not held counts as absent, and an entry that is not held is older
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_after (
          .first (kept_cycle[CYCLE_W*unit+:CYCLE_W]),
          .second(term_stamp),
          .later (later_than_term)
      );
      assign after_term[unit] = kept_valid[unit] && (!term_held || (kept_held[unit] && later_than_term));
    end
  endgenerate

  integer k;

  always @(*) begin
    for (k = 0; k < N_STROBE; k = k + 1) begin
      if (head_arrive) begin
        if (!strobe_enter) begin
          reach_next[k] = head_reach[k];
          exact_next[k] = head_exact[k];
        end else if (k == 0) begin
          reach_next[k] = enter_head_reach;
          exact_next[k] = enter_head_distance == 32'd0;
        end else begin
          reach_next[k] = head_reach[k-1];
          exact_next[k] = head_exact[k-1];
        end
      end else if (strobe_enter) begin
        if (k == 0) begin
          reach_next[k] = enter_start_reach;
          exact_next[k] = enter_start_distance == 32'd0;
        end else begin
          reach_next[k] = reach_reg[k-1];
          exact_next[k] = exact_reg[k-1];
        end
      end else begin
        reach_next[k] = reach_reg[k];
        exact_next[k] = exact_reg[k];
      end
      if (!strobe_enter) begin
        after_next[k] = after_term[k];
      end else if (k == 0) begin
        after_next[k] = !term_busy;
      end else begin
        after_next[k] = after_term[k-1];
      end
    end
  end

  // the decision's entry: with m entries after c and j + 1 at or past START, entry min(m, j)
  wire [N_STROBE-1:0] after_seen = kept_valid & (after_reg | {N_STROBE{!term_held}});
  reg [N_STROBE-2:0] pick;
  reg [CYCLE_W-1:0] pick_cycle;
  reg [CYCLE_W-1:0] pick_adm;
  reg pick_held;
  reg pick_exact;
  reg pick_on_term;

  always @(*) begin
    pick_cycle = {CYCLE_W{1'b0}};
    pick_adm = {CYCLE_W{1'b0}};
    pick_held = 1'b0;
    pick_exact = 1'b0;
    pick_on_term = 1'b0;
    for (k = 0; k < N_STROBE - 1; k = k + 1) begin
      if (k == 0) begin
        pick[k] = reach_reg[k] && (after_seen[k] ? !reach_reg[k+1] : 1'b1);
      end else begin
        pick[k] = reach_reg[k] && (after_seen[k] ? !reach_reg[k+1] : after_seen[k-1]);
      end
      pick_cycle = pick_cycle | ({CYCLE_W{pick[k]}} & kept_cycle[CYCLE_W*k+:CYCLE_W]);
      pick_adm = pick_adm | ({CYCLE_W{pick[k]}} & kept_cycle_adm[CYCLE_W*k+:CYCLE_W]);
      pick_held = pick_held | (pick[k] && kept_held[k]);
      pick_exact = pick_exact | (pick[k] && exact_reg[k]);
      pick_on_term = pick_on_term | (pick[k] && !after_seen[k]);
    end
  end

  // strobes no longer kept when N_STROBE - 1 or more lie after s_k

  assign strobes_lost = ~|pick;

  always @(posedge clk) begin
    if (rst) begin
      reach_reg <= {N_STROBE{1'b0}};
      exact_reg <= {N_STROBE{1'b0}};
      after_reg <= {N_STROBE{1'b0}};
    end else begin
      reach_reg <= reach_next;
      exact_reg <= exact_next;
      after_reg <= after_next;
    end
  end

  // d_k = max(r_k, s_k): the job is on schedule when c is still busy or its strobe is new
  assign term_due = !term_busy || (term_stamp == cycle);
  assign scheduled = term_busy || (!refuse && !reach_reg[0]);
  assign late = !refuse && !scheduled;

  // schedule term c: on schedule d_k + C_SCH, after a failed check c + C_SCH while c is held,
  // and for a late job s_k + C_SCH one cycle later
  reg [CYCLE_W-1:0] term_adm_reg;
  reg [CYCLE_W-1:0] term_sch_reg;
  reg late_term_reg;
  reg [CYCLE_W-1:0] late_term_value_reg;
  reg late_term_held_reg;
  wire term_sch_ahead;
  wire late_term_ahead;
  reg term_set;
  reg [CYCLE_W-1:0] term_value;
  reg term_set_busy;
  reg term_set_held;

  fsl_sched_later #(
      .CYCLE_W(CYCLE_W)
  ) u_term_sch_ahead (
      .first (term_sch_reg),
      .second(cycle),
      .later (term_sch_ahead)
  );

  fsl_sched_later #(
      .CYCLE_W(CYCLE_W)
  ) u_late_term_ahead (
      .first (late_term_value_reg),
      .second(cycle),
      .later (late_term_ahead)
  );

  always @(*) begin
    term_set = 1'b0;
    term_value = cycle_plus_sch;
    term_set_busy = 1'b1;
    term_set_held = 1'b1;
    if (late_term_reg) begin
      term_set = 1'b1;
      term_value = late_term_value_reg;
      term_set_busy = late_term_held_reg && late_term_ahead;
      term_set_held = late_term_held_reg;
    end else if (decide && scheduled) begin
      term_set = 1'b1;
    end else if (decide && refuse && term_held) begin
      term_set = 1'b1;
      term_value = term_sch_reg;
      term_set_busy = term_sch_ahead;
    end
  end

  fsl_sched_stamp #(
      .CYCLE_W(CYCLE_W)
  ) u_term (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .set(term_set),
      .set_value(term_value),
      .set_busy(term_set_busy),
      .set_held(term_set_held),
      .busy(term_busy),
      .held(term_held),
      .stamp(term_stamp)
  );

  always @(posedge clk) begin
    if (rst) begin
      late_term_reg <= 1'b0;
    end else begin
      late_term_reg <= decide && late;
    end
    term_adm_reg <= term_stamp + D_ADM;
    term_sch_reg <= term_stamp + SCH_SPACING;
    late_term_value_reg <= strobes_lost ? cycle_plus_sch
        : (pick_on_term ? term_sch_reg : pick_cycle + SCH_SPACING);
    late_term_held_reg <= strobes_lost || pick_on_term || pick_held;
  end

  assign late_base = pick_on_term ? term_adm_reg : pick_adm;
  assign late_tick = pick_cycle;
  assign late_reserve = !strobes_lost && pick_held && pick_exact;

endmodule
