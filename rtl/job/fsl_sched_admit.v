`include "fsl_defs.vh"

module fsl_sched_admit #(
    parameter ENGINES  = 2,
    parameter ENGINE_W = 1,
    parameter CYCLE_W  = 32,
    parameter N_STROBE = 4,
    parameter C_SCH    = 32
) (
    input clk,
    input rst,

    // time
    input [CYCLE_W-1:0] cycle,
    input [CYCLE_W-1:0] cycle_plus_adm,
    input [CYCLE_W-1:0] cycle_plus_sch,
    input latest_seen,
    input [CYCLE_W-1:0] latest_cycle,
    input [31:0] latest_slot,

    // kept strobes and the strobe entering them on this cycle
    input strobe_enter,
    input [31:0] strobe_enter_slot,
    input [N_STROBE-1:0] kept_valid,
    input [N_STROBE-1:0] kept_held,
    input [CYCLE_W*N_STROBE-1:0] kept_cycle,
    input [CYCLE_W*N_STROBE-1:0] kept_cycle_adm,
    input [32*N_STROBE-1:0] kept_slot,

    // queue head
    input head_available,
    output head_re,
    output pop,
    input [31:0] head_start,
    input [29:0] head_budget,
    input head_refuse,
    input [`FSL_STATUS_W-1:0] head_status,
    input [15:0] head_t_rr,
    input [15:0] head_t_load,
    input [15:0] head_t_exec,
    input [15:0] head_t_sum,

    // outcome, valid on cycle d_k + D_ADM
    output reg out_valid,
    output reg out_admit,
    output reg [`FSL_STATUS_W-1:0] out_status,
    output reg [ENGINE_W-1:0] out_engine,
    output reg [CYCLE_W-1:0] out_tick,
    output reg [CYCLE_W-1:0] out_done,

    // admission or reservation taking effect at the end of cycle d_k + 3
    output commit,
    output commit_reserve,
    output [ENGINE_W-1:0] commit_engine,
    output [CYCLE_W-1:0] commit_load_start,
    output [CYCLE_W-1:0] commit_rr_free,
    output [CYCLE_W-1:0] commit_dec_start,
    output [CYCLE_W-1:0] commit_done,
    output [CYCLE_W-1:0] commit_tick
);

  localparam [1:0] CLASS_REFUSE = 2'd0;
  localparam [1:0] CLASS_LATE = 2'd1;
  localparam [1:0] CLASS_RUN = 2'd2;
  localparam [1:0] CLASS_RESERVE = 2'd3;

  // head registers, loaded one cycle after the queue read
  reg loading_reg;
  reg loaded_reg;
  reg [31:0] start_reg;
  reg [29:0] budget_reg;
  reg refuse_reg;
  reg [`FSL_STATUS_W-1:0] status_reg;
  reg [15:0] t_rr_reg;
  reg [15:0] t_load_reg;
  reg [15:0] t_exec_reg;
  reg [15:0] t_sum_reg;

  wire [CYCLE_W-1:0] prev_stamp;
  wire prev_busy;
  wire prev_held_unused;
  wire rr_busy;
  wire rr_held;
  wire [ENGINES-1:0] shadow_busy;
  wire [ENGINES-1:0] shadow_held;
  wire [ENGINES-1:0] engine_busy;
  wire [ENGINES-1:0] engine_held;
  wire decide;

  assign head_re = head_available && !loaded_reg && !loading_reg;
  assign pop = decide;

  // start reached, counting a strobe on this cycle
  wire [31:0] reach_distance = start_reg - latest_slot;
  wire start_reached = latest_seen && (reach_distance == 32'd0 || reach_distance[31]);

  // schedule term, kept strobes and the pick of a late job's strobe
  wire term_due;
  wire late;
  wire [CYCLE_W-1:0] late_base;
  wire [CYCLE_W-1:0] late_tick;
  wire late_reserve;

  fsl_sched_late #(
      .CYCLE_W (CYCLE_W),
      .N_STROBE(N_STROBE),
      .C_SCH   (C_SCH)
  ) u_late (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .cycle_plus_sch(cycle_plus_sch),
      .strobe_enter(strobe_enter),
      .strobe_enter_slot(strobe_enter_slot),
      .kept_valid(kept_valid),
      .kept_held(kept_held),
      .kept_cycle(kept_cycle),
      .kept_cycle_adm(kept_cycle_adm),
      .kept_slot(kept_slot),
      .head_arrive(loading_reg),
      .head_start(head_start),
      .start(start_reg),
      .refuse(refuse_reg),
      .decide(decide),
      .term_due(term_due),
      .late(late),
      .late_base(late_base),
      .late_tick(late_tick),
      .late_reserve(late_reserve)
  );

  // r_k is the first loaded cycle at or after d_(k-1) + C_ADM
  wire spacing_due = !prev_busy || (prev_stamp == cycle);
  wire ready = loaded_reg && spacing_due;

  // d_k = max(r_k, s_k)
  assign decide = ready && term_due && (refuse_reg || start_reached);

  reg [1:0] class_now;
  wire refused_late;

  always @(*) begin
    if (refuse_reg) begin
      class_now = CLASS_REFUSE;
    end else if (late) begin
      class_now = late_reserve ? CLASS_RESERVE : CLASS_LATE;
    end else if (latest_slot != start_reg) begin
      class_now = CLASS_LATE;
    end else begin
      class_now = CLASS_RUN;
    end
  end

  assign refused_late = (class_now == CLASS_LATE) || (class_now == CLASS_RESERVE);

  always @(posedge clk) begin
    if (rst) begin
      loading_reg <= 1'b0;
      loaded_reg <= 1'b0;
      start_reg <= 32'd0;
      budget_reg <= 30'd0;
      refuse_reg <= 1'b0;
      status_reg <= `FSL_STATUS_FOUND;
      t_rr_reg <= 16'd0;
      t_load_reg <= 16'd0;
      t_exec_reg <= 16'd0;
      t_sum_reg <= 16'd0;
    end else begin
      loading_reg <= head_re;
      if (loading_reg) begin
        loaded_reg <= 1'b1;
        start_reg  <= head_start;
        budget_reg <= head_budget;
        refuse_reg <= head_refuse;
        status_reg <= head_status;
        t_rr_reg   <= head_t_rr;
        t_load_reg <= head_t_load;
        t_exec_reg <= head_t_exec;
        t_sum_reg  <= head_t_sum;
      end else if (decide) begin
        loaded_reg <= 1'b0;
      end
    end
  end

  // a late job is placed on s_k + D_ADM against every held free-time
  wire [CYCLE_W-1:0] base = late ? late_base : cycle_plus_adm;
  wire [CYCLE_W-1:0] tick = late ? late_tick : latest_cycle;
  wire rr_present = late ? rr_held : rr_busy;
  wire [ENGINES-1:0] shadow_present = late ? shadow_held : shadow_busy;
  wire [ENGINES-1:0] engine_present = late ? engine_held : engine_busy;

  // free times, each a busy flag, a held flag and a stamp
  wire stamp_set;
  wire [ENGINES-1:0] engine_set;
  wire rr_set_busy;
  wire shadow_set_busy;
  wire engine_set_busy;
  reg [CYCLE_W-1:0] rr_next;
  reg [CYCLE_W-1:0] shadow_next;
  reg [CYCLE_W-1:0] engine_next;
  wire [CYCLE_W-1:0] rr_stamp;
  wire [CYCLE_W*ENGINES-1:0] shadow_stamp;
  wire [CYCLE_W*ENGINES-1:0] engine_stamp;

  fsl_sched_stamp #(
      .CYCLE_W(CYCLE_W)
  ) u_prev (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .set(decide),
      .set_value(cycle_plus_adm),
      .set_busy(1'b1),
      .set_held(1'b1),
      .busy(prev_busy),
      .held(prev_held_unused),
      .stamp(prev_stamp)
  );

  fsl_sched_stamp #(
      .CYCLE_W(CYCLE_W)
  ) u_rr (
      .clk(clk),
      .rst(rst),
      .cycle(cycle),
      .set(stamp_set),
      .set_value(rr_next),
      .set_busy(rr_set_busy),
      .set_held(1'b1),
      .busy(rr_busy),
      .held(rr_held),
      .stamp(rr_stamp)
  );

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_free
      fsl_sched_stamp #(
          .CYCLE_W(CYCLE_W)
      ) u_shadow (
          .clk(clk),
          .rst(rst),
          .cycle(cycle),
          .set(engine_set[unit]),
          .set_value(shadow_next),
          .set_busy(shadow_set_busy),
          .set_held(1'b1),
          .busy(shadow_busy[unit]),
          .held(shadow_held[unit]),
          .stamp(shadow_stamp[CYCLE_W*unit+:CYCLE_W])
      );
      fsl_sched_stamp #(
          .CYCLE_W(CYCLE_W)
      ) u_engine (
          .clk(clk),
          .rst(rst),
          .cycle(cycle),
          .set(engine_set[unit]),
          .set_value(engine_next),
          .set_busy(engine_set_busy),
          .set_held(1'b1),
          .busy(engine_busy[unit]),
          .held(engine_held[unit]),
          .stamp(engine_stamp[CYCLE_W*unit+:CYCLE_W])
      );
    end
  endgenerate

  // stage 0 on d_k: order of the base times and every sum the choice can need
  wire rr_after_base;
  wire [ENGINES-1:0] shadow_after_base;
  wire [ENGINES-1:0] shadow_after_rr;

  fsl_sched_later #(
      .CYCLE_W(CYCLE_W)
  ) u_rr_after_base (
      .first (rr_stamp),
      .second(base),
      .later (rr_after_base)
  );

  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_order
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_after_base (
          .first (shadow_stamp[CYCLE_W*unit+:CYCLE_W]),
          .second(base),
          .later (shadow_after_base[unit])
      );
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_after_rr (
          .first (shadow_stamp[CYCLE_W*unit+:CYCLE_W]),
          .second(rr_stamp),
          .later (shadow_after_rr[unit])
      );
    end
  endgenerate

  reg s1_valid;
  reg [1:0] s1_class;
  reg [`FSL_STATUS_W-1:0] s1_status;
  reg [CYCLE_W-1:0] s1_tick;
  reg [CYCLE_W-1:0] s1_deadline;
  reg s1_rr_later;
  reg [ENGINES-1:0] s1_shadow_later;
  reg [ENGINES-1:0] s1_shadow_over_rr;
  reg [CYCLE_W-1:0] s1_base_start;
  reg [CYCLE_W-1:0] s1_base_end;
  reg [CYCLE_W-1:0] s1_base_rr;
  reg [CYCLE_W-1:0] s1_base_done;
  reg [CYCLE_W-1:0] s1_rr_start;
  reg [CYCLE_W-1:0] s1_rr_end;
  reg [CYCLE_W-1:0] s1_rr_rr;
  reg [CYCLE_W-1:0] s1_rr_done;
  reg [CYCLE_W-1:0] s1_shadow_start[0:ENGINES-1];
  reg [CYCLE_W-1:0] s1_shadow_end[0:ENGINES-1];
  reg [CYCLE_W-1:0] s1_shadow_rr[0:ENGINES-1];
  reg [CYCLE_W-1:0] s1_shadow_done[0:ENGINES-1];
  reg [ENGINES-1:0] s1_engine_busy;
  reg [CYCLE_W-1:0] s1_engine_free[0:ENGINES-1];
  reg [CYCLE_W-1:0] s1_engine_done[0:ENGINES-1];
  integer e;

  // durations in counter width, the budget cut to it when the counter is narrowed
  wire [CYCLE_W-1:0] t_rr_wide = {{(CYCLE_W - 16) {1'b0}}, t_rr_reg};
  wire [CYCLE_W-1:0] t_load_wide = {{(CYCLE_W - 16) {1'b0}}, t_load_reg};
  wire [CYCLE_W-1:0] t_exec_wide = {{(CYCLE_W - 16) {1'b0}}, t_exec_reg};
  wire [CYCLE_W-1:0] t_sum_wide = {{(CYCLE_W - 16) {1'b0}}, t_sum_reg};
  wire [CYCLE_W-1:0] budget_wide;

  generate
    if (CYCLE_W < 30) begin : g_budget_cut
      wire [29-CYCLE_W:0] budget_high_unused = budget_reg[29:CYCLE_W];
      assign budget_wide = budget_reg[CYCLE_W-1:0];
    end else begin : g_budget
      assign budget_wide = {{(CYCLE_W - 30) {1'b0}}, budget_reg};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= decide;
    end
    s1_class <= class_now;
    s1_status <= refused_late ? `FSL_STATUS_LATE : status_reg;
    s1_tick <= tick;
    s1_deadline <= tick + budget_wide;
    s1_rr_later <= rr_present && rr_after_base;
    s1_base_start <= base;
    s1_base_end <= base + t_load_wide;
    s1_base_rr <= base + t_rr_wide;
    s1_base_done <= base + t_sum_wide;
    s1_rr_start <= rr_stamp;
    s1_rr_end <= rr_stamp + t_load_wide;
    s1_rr_rr <= rr_stamp + t_rr_wide;
    s1_rr_done <= rr_stamp + t_sum_wide;
    for (e = 0; e < ENGINES; e = e + 1) begin
      s1_shadow_later[e] <= shadow_present[e] && shadow_after_base[e];
      s1_shadow_over_rr[e] <= shadow_after_rr[e];
      s1_shadow_start[e] <= shadow_stamp[CYCLE_W*e+:CYCLE_W];
      s1_shadow_end[e] <= shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_load_wide;
      s1_shadow_rr[e] <= shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_rr_wide;
      s1_shadow_done[e] <= shadow_stamp[CYCLE_W*e+:CYCLE_W] + t_sum_wide;
      s1_engine_busy[e] <= engine_present[e];
      s1_engine_free[e] <= engine_stamp[CYCLE_W*e+:CYCLE_W];
      s1_engine_done[e] <= engine_stamp[CYCLE_W*e+:CYCLE_W] + t_exec_wide;
    end
  end

  // stage 1: load_start = max(d_k + D_ADM, rr_free, shadow_free[e]) and its sums
  reg s2_valid;
  reg [1:0] s2_class;
  reg [`FSL_STATUS_W-1:0] s2_status;
  reg [CYCLE_W-1:0] s2_tick;
  reg [CYCLE_W-1:0] s2_deadline;
  reg [CYCLE_W-1:0] s2_start[0:ENGINES-1];
  reg [CYCLE_W-1:0] s2_end[0:ENGINES-1];
  reg [CYCLE_W-1:0] s2_rr[0:ENGINES-1];
  reg [CYCLE_W-1:0] s2_done[0:ENGINES-1];
  reg [ENGINES-1:0] s2_engine_busy;
  reg [CYCLE_W-1:0] s2_engine_free[0:ENGINES-1];
  reg [CYCLE_W-1:0] s2_engine_done[0:ENGINES-1];
  reg [ENGINES-1:0] take_shadow;

  always @(*) begin
    for (e = 0; e < ENGINES; e = e + 1) begin
      take_shadow[e] = s1_rr_later ? s1_shadow_over_rr[e] && s1_shadow_later[e] : s1_shadow_later[e];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_class <= s1_class;
    s2_status <= s1_status;
    s2_tick <= s1_tick;
    s2_deadline <= s1_deadline;
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (take_shadow[e]) begin
        s2_start[e] <= s1_shadow_start[e];
        s2_end[e] <= s1_shadow_end[e];
        s2_rr[e] <= s1_shadow_rr[e];
        s2_done[e] <= s1_shadow_done[e];
      end else if (s1_rr_later) begin
        s2_start[e] <= s1_rr_start;
        s2_end[e] <= s1_rr_end;
        s2_rr[e] <= s1_rr_rr;
        s2_done[e] <= s1_rr_done;
      end else begin
        s2_start[e] <= s1_base_start;
        s2_end[e] <= s1_base_end;
        s2_rr[e] <= s1_base_rr;
        s2_done[e] <= s1_base_done;
      end
      s2_engine_busy[e] <= s1_engine_busy[e];
      s2_engine_free[e] <= s1_engine_free[e];
      s2_engine_done[e] <= s1_engine_done[e];
    end
  end

  // stage 2: dec_start = max(load_end, engine_free[e]), done = dec_start + T_core + T_out
  reg s3_valid;
  reg [1:0] s3_class;
  reg [`FSL_STATUS_W-1:0] s3_status;
  reg [CYCLE_W-1:0] s3_tick;
  reg [CYCLE_W-1:0] s3_deadline;
  reg [CYCLE_W-1:0] s3_start[0:ENGINES-1];
  reg [CYCLE_W-1:0] s3_rr[0:ENGINES-1];
  reg [CYCLE_W-1:0] s3_dec[0:ENGINES-1];
  reg [CYCLE_W-1:0] s3_done[0:ENGINES-1];
  wire [ENGINES-1:0] engine_after_end;
  wire [ENGINES-1:0] take_engine = s2_engine_busy & engine_after_end;

  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_engine_order
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_after_end (
          .first (s2_engine_free[unit]),
          .second(s2_end[unit]),
          .later (engine_after_end[unit])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_class <= s2_class;
    s3_status <= s2_status;
    s3_tick <= s2_tick;
    s3_deadline <= s2_deadline;
    for (e = 0; e < ENGINES; e = e + 1) begin
      s3_start[e] <= s2_start[e];
      s3_rr[e] <= s2_rr[e];
      s3_dec[e] <= take_engine[e] ? s2_engine_free[e] : s2_end[e];
      s3_done[e] <= take_engine[e] ? s2_engine_done[e] : s2_done[e];
    end
  end

  // stage 3: earliest done, lower index on a tie, then the budget, compared for every engine
  // in parallel so that only one subtraction sits before the free-time registers
  wire [ENGINE_W*ENGINES-1:0] chain_best;
  wire [CYCLE_W*ENGINES-1:0] chain_done;
  wire [ENGINES-1:0] chain_past;
  wire [ENGINES-1:0] past_budget;
  wire [ENGINE_W-1:0] best = chain_best[ENGINE_W*(ENGINES-1)+:ENGINE_W];
  wire within_budget = !chain_past[ENGINES-1];
  wire admit = s3_valid && (s3_class == CLASS_RUN) && within_budget;
  wire reserve = s3_valid && (s3_class == CLASS_RESERVE) && within_budget;

  // a reserved free-time sets its busy flag only when it is still ahead of this cycle
  wire [ENGINES-1:0] rr_ahead;
  wire [ENGINES-1:0] dec_ahead;
  wire [ENGINES-1:0] done_ahead;

  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_ahead
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_rr_ahead (
          .first (s3_rr[unit]),
          .second(cycle),
          .later (rr_ahead[unit])
      );
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_dec_ahead (
          .first (s3_dec[unit]),
          .second(cycle),
          .later (dec_ahead[unit])
      );
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_done_ahead (
          .first (s3_done[unit]),
          .second(cycle),
          .later (done_ahead[unit])
      );
    end
  endgenerate

  assign chain_best[0+:ENGINE_W] = {ENGINE_W{1'b0}};
  assign chain_done[0+:CYCLE_W] = s3_done[0];
  assign chain_past[0] = past_budget[0];

  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_deadline
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_budget (
          .first (s3_done[unit]),
          .second(s3_deadline),
          .later (past_budget[unit])
      );
    end
    for (unit = 1; unit < ENGINES; unit = unit + 1) begin : g_choice
      localparam [ENGINE_W-1:0] UNIT_INDEX = unit;
      wire better;
      fsl_sched_later #(
          .CYCLE_W(CYCLE_W)
      ) u_better (
          .first (chain_done[CYCLE_W*(unit-1)+:CYCLE_W]),
          .second(s3_done[unit]),
          .later (better)
      );
      assign chain_best[ENGINE_W*unit+:ENGINE_W] = better ? UNIT_INDEX
          : chain_best[ENGINE_W*(unit-1)+:ENGINE_W];
      assign chain_done[CYCLE_W*unit+:CYCLE_W] = better ? s3_done[unit]
          : chain_done[CYCLE_W*(unit-1)+:CYCLE_W];
      assign chain_past[unit] = better ? past_budget[unit] : chain_past[unit-1];
    end
  endgenerate

  always @(*) begin
    rr_next = s3_rr[best];
    shadow_next = s3_dec[best];
    engine_next = chain_done[CYCLE_W*(ENGINES-1)+:CYCLE_W];
  end

  assign stamp_set = admit || reserve;
  assign rr_set_busy = admit || rr_ahead[best];
  assign shadow_set_busy = admit || dec_ahead[best];
  assign engine_set_busy = admit || done_ahead[best];
  assign commit = admit;
  assign commit_reserve = reserve;
  assign commit_engine = best;
  assign commit_load_start = s3_start[best];
  assign commit_rr_free = s3_rr[best];
  assign commit_dec_start = s3_dec[best];
  assign commit_done = s3_done[best];
  assign commit_tick = s3_tick;

  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_set
      localparam [ENGINE_W-1:0] UNIT_INDEX = unit;
      assign engine_set[unit] = stamp_set && (best == UNIT_INDEX);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      out_valid  <= 1'b0;
      out_admit  <= 1'b0;
      out_status <= `FSL_STATUS_FOUND;
      out_engine <= {ENGINE_W{1'b0}};
      out_tick   <= {CYCLE_W{1'b0}};
      out_done   <= {CYCLE_W{1'b0}};
    end else begin
      out_valid <= s3_valid;
      out_admit <= admit;
      if (s3_valid) begin
        out_status <= (s3_class != CLASS_RUN) ? s3_status
                    : (within_budget ? `FSL_STATUS_FOUND : `FSL_STATUS_DEADLINE);
        out_engine <= (s3_class == CLASS_RUN) ? best : {ENGINE_W{1'b0}};
        out_tick <= s3_tick;
        out_done <= s3_done[best];
      end
    end
  end

endmodule
