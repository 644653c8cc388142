`include "fsl_defs.vh"

// open decode jobs: each is issued at most once, each record closes an open
// job (a refusal one never issued, an engine record one issued to that
// engine), records of one engine leave in issue order, and every open job is
// held in the scheduler's queue, decision, load-start queue, trackers or merge
module fsl_sched_order_chk #(
    parameter int ENGINES = 2,
    parameter int ENGINE_W = 1,
    parameter int ENC_SOURCES = 3,
    parameter int QUEUE_DEPTH = 64,
    parameter int CYCLE_W = 32
) (
    input logic clk,
    input logic rst,
    input logic dec_desc_valid,
    input logic [15:0] desc_tag,
    input logic desc_valid_reg,
    input logic [7:0] queue_tail,
    input logic [7:0] queue_head,
    input logic pop,
    input logic commit,
    input logic [ENGINE_W-1:0] commit_engine,
    input logic [15:0] job_tag_reg,
    input logic [CYCLE_W-1:0] now,
    input logic [CYCLE_W-1:0] commit_load_start,
    input logic [CYCLE_W-1:0] commit_rr_free,
    input logic [CYCLE_W-1:0] commit_dec_start,
    input logic [CYCLE_W-1:0] commit_done,
    input logic [ENGINES-1:0] eng_load_start,
    input logic refusal,
    input logic [7:0] launch_count,
    input logic reserve_push,
    input logic reserve_leave,
    input logic [ENGINES-1:0] track_push,
    input logic [ENGINES-1:0] engine_rec_valid,
    input logic [ENC_SOURCES-1:0] enc_rec_valid,
    input logic [5:0] merge_held,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  localparam logic [7:0] QUEUE_MASK = 8'(2 * QUEUE_DEPTH - 1);

  typedef struct {
    bit issued;
    int unsigned engine;
  } job_t;

  job_t open_job[int unsigned];
  logic [15:0] issued_order[ENGINES][$];
  bit clash[int unsigned];

  wire [3:0] status = dec_rec_data[3:0];
  wire encode_record = dec_rec_data[4];
  wire [1:0] engine = dec_rec_data[9:8];
  wire [ENGINE_W-1:0] engine_index = engine[ENGINE_W-1:0];
  wire engine_known = 32'(engine) < ENGINES;
  wire [15:0] tag = dec_rec_data[31:16];
  wire decode_record = dec_rec_valid && !encode_record;
  wire engine_record = decode_record && (status == `FSL_STATUS_FOUND ||
      status == `FSL_STATUS_NOT_FOUND || status == `FSL_STATUS_INPUT_MISSING ||
      status == `FSL_STATUS_INPUT_ERROR);

  // counts of events, each taking effect on the next cycle
  int unsigned submitted;
  int unsigned recorded;
  int unsigned deciding;
  int unsigned tracked;
  int unsigned enc_merged;
  int unsigned reserved;

  always_ff @(posedge clk) begin
    if (rst) begin
      submitted <= 0;
      recorded <= 0;
      deciding <= 0;
      tracked <= 0;
      enc_merged <= 0;
      reserved <= 0;
    end else begin
      submitted <= submitted + 32'(dec_desc_valid);
      recorded <= recorded + 32'(decode_record);
      deciding <= deciding + 32'(pop) - 32'(commit) - 32'(refusal);
      tracked <= tracked + 32'($countones(track_push)) - 32'($countones(engine_rec_valid));
      enc_merged <= enc_merged + 32'($countones(enc_rec_valid)) -
          32'(dec_rec_valid && encode_record);
      reserved <= reserved + 32'(reserve_push) - 32'(reserve_leave);
    end
  end

  // jobs held by the scheduler's own stores and stages. a reservation of a job
  // refused LATE sits in the load-start queue after the job's record has left
  wire [7:0] queued = (queue_tail - queue_head) & QUEUE_MASK;
  // the merge and its output register hold enc_merged encode records, as the
  // count drops on the cycle after a record leaves
  wire [31:0] held = 32'(desc_valid_reg) + 32'(queued) + deciding + 32'(launch_count) + tracked +
      32'($countones(track_push)) + 32'(merge_held) + 32'(dec_rec_valid) - enc_merged -
      reserved;

  a_open_held :
  assert property (@(posedge clk) disable iff (rst) held == submitted - recorded)
  else $error("open decode jobs %0d, held %0d", submitted - recorded, held);

  // a tag reused while a job with it is open is left unchecked
  wire record_checked = decode_record && open_job.exists(32'(tag)) && !clash.exists(32'(tag));
  wire issue_checked = commit && !clash.exists(32'(job_tag_reg));

  a_record_open :
  assert property (@(posedge clk) disable iff (rst) decode_record |-> open_job.exists(32'(tag)))
  else $error("record of tag %0d belongs to no open job", tag);

  a_issue_open :
  assert property (@(posedge clk) disable iff (rst)
                   issue_checked |-> open_job.exists(32'(job_tag_reg)) &&
                   !open_job[32'(job_tag_reg)].issued)
  else $error("job of tag %0d issued twice or never submitted", job_tag_reg);

  a_refusal_not_issued :
  assert property (@(posedge clk) disable iff (rst)
                   record_checked && !engine_record |-> !open_job[32'(tag)].issued)
  else $error("refusal of tag %0d after its issue", tag);

  a_record_engine :
  assert property (@(posedge clk) disable iff (rst)
                   record_checked && engine_record |-> open_job[32'(tag)].issued &&
                   open_job[32'(tag)].engine == 32'(engine))
  else $error("record of tag %0d from engine %0d it was not issued to", tag, engine);

  a_engine_order :
  assert property (@(posedge clk) disable iff (rst)
                   record_checked && engine_record && engine_known |->
                   issued_order[engine_index].size() != 0 && issued_order[engine_index][0] == tag)
  else $error("engine %0d record of tag %0d out of issue order", engine, tag);

  always_ff @(posedge clk) begin
    if (rst) begin
      open_job.delete();
      clash.delete();
      for (int e = 0; e < ENGINES; e++) issued_order[e].delete();
    end else begin
      if (decode_record) begin
        if (engine_record && engine_known && issued_order[engine_index].size() != 0 &&
            issued_order[engine_index][0] == tag) begin
          void'(issued_order[engine_index].pop_front());
        end
        if (clash.exists(32'(tag))) clash.delete(32'(tag));
        else open_job.delete(32'(tag));
      end
      if (commit && open_job.exists(32'(job_tag_reg)) && !clash.exists(32'(job_tag_reg))) begin
        open_job[32'(job_tag_reg)].issued = 1'b1;
        open_job[32'(job_tag_reg)].engine = 32'(commit_engine);
        issued_order[commit_engine].push_back(job_tag_reg);
      end
      if (dec_desc_valid) begin
        if (open_job.exists(32'(desc_tag))) clash[32'(desc_tag)] = 1'b1;
        else open_job[32'(desc_tag)] = '{issued: 1'b0, engine: 0};
      end
    end
  end

  // the decision's contract with the load-start queue and the trackers: load
  // starts in commit order and in the future, rate recovery for two cycles at
  // least, and on an engine with a job open a load only after that job's
  // decode start and a decode only after its done cycle
  localparam logic [CYCLE_W-1:0] HALF = CYCLE_W'(1) << (CYCLE_W - 1);

  function automatic bit ahead(logic [CYCLE_W-1:0] later, logic [CYCLE_W-1:0] earlier,
                               int unsigned least);
    logic [CYCLE_W-1:0] difference;
    difference = later - earlier;
    return difference >= CYCLE_W'(least) && difference < HALF;
  endfunction

  int unsigned waiting_loads;
  logic [CYCLE_W-1:0] last_load_start;
  logic [CYCLE_W-1:0] engine_dec_start[ENGINES];
  logic [CYCLE_W-1:0] engine_done[ENGINES];

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_loads <= 0;
    end else begin
      waiting_loads <= waiting_loads + 32'(commit) - 32'($countones(eng_load_start));
      if (commit) begin
        last_load_start <= commit_load_start;
        engine_dec_start[commit_engine] <= commit_dec_start;
        engine_done[commit_engine] <= commit_done;
      end
    end
  end

  a_commit_stamps :
  assert property (@(posedge clk) disable iff (rst)
                   commit |-> ahead(commit_load_start, now, 1) &&
                   ahead(commit_rr_free, commit_load_start, 2) &&
                   ahead(commit_dec_start, commit_rr_free, 0) &&
                   ahead(commit_done, commit_dec_start, 1))
  else $error("commit stamps out of order: load %0d rr %0d decode %0d done %0d at %0d",
              commit_load_start, commit_rr_free, commit_dec_start, commit_done, now);

  a_commit_load_order :
  assert property (@(posedge clk) disable iff (rst)
                   commit && waiting_loads != 0 |-> ahead(commit_load_start, last_load_start, 1))
  else $error("load start %0d not after %0d", commit_load_start, last_load_start);

  a_commit_engine :
  assert property (@(posedge clk) disable iff (rst)
                   commit && issued_order[commit_engine].size() != 0 |->
                   ahead(commit_load_start, engine_dec_start[commit_engine], 0) &&
                   ahead(commit_dec_start, engine_done[commit_engine], 0))
  else $error("engine %0d committed before its previous job's decode start or done", commit_engine);

endmodule

bind fsl_sched fsl_sched_order_chk #(
    .ENGINES(ENGINES),
    .ENGINE_W(ENGINE_W),
    .ENC_SOURCES(ENC_SOURCES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CYCLE_W(CYCLE_W)
) u_fsl_sched_order_chk (
    .clk(clk),
    .rst(rst),
    .dec_desc_valid(dec_desc_valid),
    .desc_tag(dec_desc_data[31:16]),
    .desc_valid_reg(desc_valid_reg),
    .queue_tail(8'(u_queue.tail_reg)),
    .queue_head(8'(u_queue.head_reg)),
    .pop(pop),
    .commit(commit),
    .commit_engine(commit_engine),
    .job_tag_reg(job_tag_reg),
    .now(now),
    .commit_load_start(commit_load_start),
    .commit_rr_free(commit_rr_free),
    .commit_dec_start(commit_dec_start),
    .commit_done(commit_done),
    .eng_load_start(eng_load_start),
    .refusal(src_valid[0]),
    .launch_count(8'(u_launch.count_unused)),
    .reserve_push(commit_reserve),
    .reserve_leave(u_launch.fire && u_launch.job_reserve),
    .track_push(track_push),
    .engine_rec_valid(src_valid[ENGINES:1]),
    .enc_rec_valid(enc_rec_valid),
    .merge_held(6'(u_record.held)),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);
