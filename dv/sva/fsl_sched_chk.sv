`include "fsl_defs.vh"

// job order, completion on the predicted cycle and record contents
module fsl_sched_chk (
    input logic clk,
    input logic rst,
    input logic desc_valid_reg,
    input logic [15:0] parsed_tag,
    input logic pop,
    input logic [15:0] hold_tag_reg,
    input logic err_timing,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  logic [15:0] queued[$];
  int unsigned depth;

  always_ff @(posedge clk) begin
    if (rst) begin
      queued.delete();
    end else begin
      if (pop) begin
        a_pop_order :
        assert (queued.size() != 0 && queued[0] == hold_tag_reg)
        else $error("job left the queue out of ring order");
        if (queued.size() != 0) void'(queued.pop_front());
      end
      if (desc_valid_reg) queued.push_back(parsed_tag);
    end
  end

  always_comb depth = queued.size();

  // the result credits bound the queue
  a_queue_depth :
  assert property (@(posedge clk) disable iff (rst) depth <= 64);

  a_no_timing_error :
  assert property (@(posedge clk) disable iff (rst) !err_timing);

  // an engine record completes on its predicted cycle
  wire [3:0] record_status = dec_rec_data[3:0];
  wire engine_record = (record_status == `FSL_STATUS_FOUND) || (record_status == `FSL_STATUS_NOT_FOUND)
      || (record_status == `FSL_STATUS_INPUT_MISSING) || (record_status == `FSL_STATUS_INPUT_ERROR);

  a_observed_predicted :
  assert property (@(posedge clk) disable iff (rst)
                   dec_rec_valid && engine_record |-> dec_rec_data[159:128] == dec_rec_data[127:96]);

  a_refusal_unobserved :
  assert property (@(posedge clk) disable iff (rst) dec_rec_valid && !engine_record
      && (record_status != `FSL_STATUS_DONE) |-> dec_rec_data[159:128] == 32'd0);

  // encode records carry KIND and only the encoder's status codes
  wire encoder_status = (record_status == `FSL_STATUS_DONE) || (record_status == `FSL_STATUS_BUS_ERROR)
      || (record_status == `FSL_STATUS_LATE) || (record_status == `FSL_STATUS_BAD_DESCRIPTOR);

  a_record_kind :
  assert property (@(posedge clk) disable iff (rst)
                   dec_rec_valid && dec_rec_data[4] |-> encoder_status && !engine_record);

  a_decode_kind :
  assert property (@(posedge clk) disable iff (rst) dec_rec_valid && !dec_rec_data[4]
      |-> (record_status != `FSL_STATUS_DONE) && (record_status != `FSL_STATUS_BUS_ERROR));

endmodule

// decision cadence and the free-time flags
module fsl_sched_admit_chk #(
    parameter int ENGINES = 2,
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [CYCLE_W-1:0] cycle,
    input logic decide,
    input logic prev_busy,
    input logic [CYCLE_W-1:0] prev_stamp,
    input logic rr_busy,
    input logic [CYCLE_W-1:0] rr_stamp,
    input logic [ENGINES-1:0] shadow_busy,
    input logic [CYCLE_W*ENGINES-1:0] shadow_stamp,
    input logic [ENGINES-1:0] engine_busy,
    input logic [CYCLE_W*ENGINES-1:0] engine_stamp,
    input logic admit,
    input logic loaded,
    input logic refuse,
    input logic [31:0] start,
    input logic latest_seen,
    input logic [31:0] latest_slot,
    input logic chain_busy,
    input logic [CYCLE_W-1:0] chain_stamp,
    input logic out_valid,
    input logic [`FSL_STATUS_W-1:0] out_status
);

  function automatic bit ahead(logic [CYCLE_W-1:0] stamp, logic [CYCLE_W-1:0] now);
    logic [CYCLE_W-1:0] distance;
    distance = stamp - now;
    return !distance[CYCLE_W-1];
  endfunction

  function automatic bit reaches(logic [31:0] slot, logic [31:0] target);
    logic [31:0] distance;
    distance = target - slot;
    return distance == 32'd0 || distance[31];
  endfunction

  // the decision rule, kept apart from the design: spacing d_(k-1) + C_ADM, chain s_(k-1) + C_ADM
  // and the strobe held before this cycle
  logic ref_spacing_busy;
  logic [CYCLE_W-1:0] ref_spacing;
  logic ref_chain_busy;
  logic [CYCLE_W-1:0] ref_chain;
  logic ref_held_seen;
  logic [31:0] ref_held_slot;
  logic ref_waiting;
  logic ref_scheduled_reg;

  wire ref_spacing_due = !ref_spacing_busy || ref_spacing == cycle;
  wire ref_chain_due = !ref_chain_busy || ref_chain == cycle;
  wire ref_ready = loaded && ref_spacing_due;
  wire ref_first = ref_ready && !ref_waiting;
  wire ref_reached = latest_seen && reaches(latest_slot, start);
  wire ref_arrived = ref_held_seen && reaches(ref_held_slot, start);
  wire ref_scheduled_now = ref_chain_busy || (!refuse && !ref_arrived);
  wire ref_scheduled = ref_first ? ref_scheduled_now : ref_scheduled_reg;
  wire ref_decide = ref_ready && ref_chain_due && (refuse || ref_reached);
  wire ref_late = !refuse && (!ref_scheduled || latest_slot != start);

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_spacing_busy <= 1'b0;
      ref_spacing <= '0;
      ref_chain_busy <= 1'b0;
      ref_chain <= '0;
      ref_held_seen <= 1'b0;
      ref_held_slot <= 32'd0;
      ref_waiting <= 1'b0;
      ref_scheduled_reg <= 1'b0;
    end else begin
      ref_held_seen <= latest_seen;
      ref_held_slot <= latest_slot;
      if (decide) begin
        ref_spacing_busy <= 1'b1;
        ref_spacing <= cycle + CYCLE_W'(4);
      end else if (ref_spacing_busy && ref_spacing == cycle) begin
        ref_spacing_busy <= 1'b0;
      end
      if (decide && ref_scheduled) begin
        ref_chain_busy <= 1'b1;
        ref_chain <= cycle + CYCLE_W'(4);
      end else if (ref_chain_busy && ref_chain == cycle) begin
        ref_chain_busy <= 1'b0;
      end
      if (decide) begin
        ref_waiting <= 1'b0;
      end else if (ref_first) begin
        ref_waiting <= 1'b1;
        ref_scheduled_reg <= ref_scheduled_now;
      end
    end
  end

  // d_k = max(r_k, s_k), on exactly that cycle
  a_decide_rule :
  assert property (@(posedge clk) disable iff (rst) decide == ref_decide);

  // a job past its s_k is decided on r_k itself
  a_late_on_ready :
  assert property (@(posedge clk) disable iff (rst) ref_first && !ref_scheduled_now |-> decide);

  a_chain_matches :
  assert property (@(posedge clk) disable iff (rst)
                   chain_busy == ref_chain_busy && (!chain_busy || chain_stamp == ref_chain));

  a_late_status :
  assert property (@(posedge clk) disable iff (rst)
                   decide && ref_late |-> ##4 out_valid && out_status == `FSL_STATUS_LATE);

  a_on_time_status :
  assert property (@(posedge clk) disable iff (rst)
                   decide && !refuse && !ref_late |-> ##4 out_valid && out_status != `FSL_STATUS_LATE);

  // the head refills no sooner than three cycles after a pop, so a job decided past its s_k
  // leaves a chain term that no later job can reach
  a_head_refill :
  assert property (@(posedge clk) disable iff (rst) decide |=> !loaded [* 2]);

  // one decision per C_ADM cycles at most
  a_cadence :
  assert property (@(posedge clk) disable iff (rst) decide |=> !decide [* 3]);

  a_decide_on_stamp :
  assert property (@(posedge clk) disable iff (rst) decide |-> !prev_busy || prev_stamp == cycle);

  // a set flag means a stamp at or after the counter, never one behind it
  a_prev_ahead :
  assert property (@(posedge clk) disable iff (rst) prev_busy |-> ahead(prev_stamp, cycle));

  a_rr_ahead :
  assert property (@(posedge clk) disable iff (rst) rr_busy |-> ahead(rr_stamp, cycle));

  // the flag drops exactly after the cycle that reaches the stamp
  a_rr_clears :
  assert property (@(posedge clk) disable iff (rst) rr_busy && rr_stamp == cycle && !admit |=> !rr_busy);

  a_rr_holds :
  assert property (@(posedge clk) disable iff (rst) rr_busy && rr_stamp != cycle |=> rr_busy);

  genvar e;
  generate
    for (e = 0; e < ENGINES; e++) begin : g_engine
      wire [CYCLE_W-1:0] shadow = shadow_stamp[CYCLE_W*e+:CYCLE_W];
      wire [CYCLE_W-1:0] engine = engine_stamp[CYCLE_W*e+:CYCLE_W];

      a_shadow_ahead :
      assert property (@(posedge clk) disable iff (rst) shadow_busy[e] |-> ahead(shadow, cycle));

      a_engine_ahead :
      assert property (@(posedge clk) disable iff (rst) engine_busy[e] |-> ahead(engine, cycle));

      // decode start never after completion, so the engine flag outlives the shadow flag
      a_shadow_before_engine :
      assert property (@(posedge clk) disable iff (rst) shadow_busy[e] |-> engine_busy[e] && ahead(
          engine, shadow
      ));

      a_engine_clears :
      assert property (@(posedge clk) disable iff (rst)
                       engine_busy[e] && engine == cycle && !admit |=> !engine_busy[e]);
    end
  endgenerate

endmodule

// load starts on their committed cycles
module fsl_sched_launch_chk #(
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [CYCLE_W-1:0] cycle,
    input logic admit,
    input logic entry_valid,
    input logic [CYCLE_W-1:0] job_load_start,
    input logic fire,
    input logic [5:0] write_ptr_reg,
    input logic [5:0] read_ptr_reg,
    input logic [63:0] waiting_reg
);

  logic [CYCLE_W-1:0] distance;
  assign distance = job_load_start - cycle;

  // the head's load start is never behind the counter, so no load start is missed
  a_load_not_missed :
  assert property (@(posedge clk) disable iff (rst) entry_valid |-> !distance[CYCLE_W-1]);

  a_fire_head :
  assert property (@(posedge clk) disable iff (rst) fire |-> entry_valid);

  // a full list would overwrite a waiting job
  a_pending_room :
  assert property (@(posedge clk) disable iff (rst) admit |-> !waiting_reg[write_ptr_reg]);

  a_fire_waiting :
  assert property (@(posedge clk) disable iff (rst) fire |-> waiting_reg[read_ptr_reg]);

endmodule

bind fsl_sched fsl_sched_chk u_fsl_sched_chk (
    .clk(clk),
    .rst(rst),
    .desc_valid_reg(desc_valid_reg),
    .parsed_tag(parsed_tag),
    .pop(pop),
    .hold_tag_reg(hold_tag_reg),
    .err_timing(err_timing),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);

bind fsl_sched_admit fsl_sched_admit_chk #(
    .ENGINES(ENGINES),
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_admit_chk (
    .clk(clk),
    .rst(rst),
    .cycle(cycle),
    .decide(decide),
    .prev_busy(prev_busy),
    .prev_stamp(prev_stamp),
    .rr_busy(rr_busy),
    .rr_stamp(rr_stamp),
    .shadow_busy(shadow_busy),
    .shadow_stamp(shadow_stamp),
    .engine_busy(engine_busy),
    .engine_stamp(engine_stamp),
    .admit(admit),
    .loaded(loaded_reg),
    .refuse(refuse_reg),
    .start(start_reg),
    .latest_seen(latest_seen),
    .latest_slot(latest_slot),
    .chain_busy(chain_busy),
    .chain_stamp(prev_stamp),
    .out_valid(out_valid),
    .out_status(out_status)
);

bind fsl_sched_launch fsl_sched_launch_chk #(
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_launch_chk (
    .clk(clk),
    .rst(rst),
    .cycle(cycle),
    .admit(admit),
    .entry_valid(entry_valid),
    .job_load_start(job_load_start),
    .fire(fire),
    .write_ptr_reg(write_ptr_reg),
    .read_ptr_reg(read_ptr_reg),
    .waiting_reg(waiting_reg)
);

// record merger and engine trackers never overflow
module fsl_sched_record_chk (
    input logic clk,
    input logic rst,
    input logic [4:0] held
);

  a_record_room :
  assert property (@(posedge clk) disable iff (rst) held <= 5'd16);

endmodule

module fsl_sched_engine_chk #(
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic [2:0] write_ptr_reg,
    input logic [2:0] done_ptr_reg,
    input logic done,
    input logic rec_valid
);

  wire [2:0] jobs = write_ptr_reg - done_ptr_reg;

  // finishing, decoding and loading at most
  a_tracked_jobs :
  assert property (@(posedge clk) disable iff (rst) jobs <= 3'd3);

  // every engine completion belongs to a committed job
  a_done_committed :
  assert property (@(posedge clk) disable iff (rst) done |-> rec_valid);

endmodule

bind fsl_sched_record fsl_sched_record_chk u_fsl_sched_record_chk (
    .clk (clk),
    .rst (rst),
    .held(held)
);

bind fsl_sched_engine fsl_sched_engine_chk #(
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_engine_chk (
    .clk(clk),
    .rst(rst),
    .write_ptr_reg(write_ptr_reg),
    .done_ptr_reg(done_ptr_reg),
    .done(done),
    .rec_valid(rec_valid)
);
