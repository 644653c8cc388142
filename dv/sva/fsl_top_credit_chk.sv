`include "fsl_defs.vh"

// CREDITS.DEC_RESULT against the credit rule of the interface specification, with the
// reserving jobs found by TAG: a credit is taken by a decode descriptor read, returned by a
// discard or by the write response of its job's record, and a job refused LATE that reserved
// time gets it back only on the later of that response and its reservation's leave. Every
// entry of the load-start list then holds a credit.
module fsl_top_credit_chk #(
    parameter int DEC_RESULT = 64
) (
    input logic clk,
    input logic rst,
    input logic dec_reserve,
    input logic dec_discard,
    input logic response,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data,
    input logic list_push,
    input logic list_reserve,
    input logic [15:0] list_tag,
    input logic list_fire,
    input logic list_head_reserve,
    input logic [15:0] list_head_tag,
    input logic [63:0] list_waiting,
    input logic [7:0] dec_result_free
);

  typedef struct {
    logic [15:0] tag;
    bit recorded;
    bit answered;
    bit left;
  } reservation_t;

  typedef struct {
    bit decode;
    bit held;
    logic [15:0] tag;
  } record_t;

  reservation_t open[$];
  record_t in_flight[$];
  int expected_free;
  bit lost_reservation;

  wire [3:0] record_status = dec_rec_data[3:0];
  wire record_decode = !dec_rec_data[`FSL_STATUS_W];
  wire [15:0] record_tag = dec_rec_data[31:16];

  always_ff @(posedge clk) begin
    if (rst) begin
      open.delete();
      in_flight.delete();
      expected_free <= DEC_RESULT;
      lost_reservation <= 1'b0;
    end else begin
      int free;
      bit found;
      record_t record;

      free = expected_free - int'(dec_reserve) + int'(dec_discard);

      if (response && in_flight.size() != 0) begin
        record = in_flight.pop_front();
        if (record.decode && !record.held) free++;
        if (record.held) begin
          found = 1'b0;
          foreach (open[i]) begin
            if (!found && open[i].recorded && !open[i].answered && open[i].tag == record.tag) begin
              open[i].answered = 1'b1;
              found = 1'b1;
            end
          end
        end
      end

      if (list_fire && list_head_reserve) begin
        found = 1'b0;
        foreach (open[i]) begin
          if (!found && !open[i].left && open[i].tag == list_head_tag) begin
            open[i].left = 1'b1;
            found = 1'b1;
          end
        end
        if (!found) lost_reservation <= 1'b1;
      end

      if (dec_rec_valid) begin
        record.decode = record_decode;
        record.held = 1'b0;
        record.tag = record_tag;
        if (record_decode && record_status == `FSL_STATUS_LATE) begin
          foreach (open[i]) begin
            if (!record.held && !open[i].recorded && open[i].tag == record_tag) begin
              open[i].recorded = 1'b1;
              record.held = 1'b1;
            end
          end
        end
        in_flight.push_back(record);
      end

      if (list_push && list_reserve) open.push_back('{list_tag, 1'b0, 1'b0, 1'b0});

      for (int i = open.size() - 1; i >= 0; i--) begin
        if (open[i].answered && open[i].left) begin
          free++;
          open.delete(i);
        end
      end

      expected_free <= free;
    end
  end

  a_reservation_known :
  assert property (@(posedge clk) disable iff (rst) !lost_reservation);

  a_dec_result_exact :
  assert property (@(posedge clk) disable iff (rst) int'(dec_result_free) == expected_free)
  else $error("CREDITS.DEC_RESULT %0d, expected %0d", dec_result_free, expected_free);

  // no entry of the load-start list is without a credit, so the list never overflows
  a_list_holds_credits :
  assert property (@(posedge clk) disable iff (rst)
      DEC_RESULT - int'(dec_result_free) >= $countones(list_waiting));

endmodule

bind fsl_top fsl_top_credit_chk u_fsl_top_credit_chk (
    .clk(clk),
    .rst(regs_rst_reg),
    .dec_reserve(dec_reserve),
    .dec_discard(dec_discard),
    .response(cpl_prod_advance),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data),
    .list_push(u_sched.u_launch.push),
    .list_reserve(u_sched.u_launch.reserve),
    .list_tag(u_sched.u_launch.admit_tag),
    .list_fire(u_sched.u_launch.fire),
    .list_head_reserve(u_sched.u_launch.job_reserve),
    .list_head_tag(u_sched.u_launch.job_tag),
    .list_waiting(u_sched.u_launch.waiting_reg),
    .dec_result_free(u_regs.dec_result_free)
);
