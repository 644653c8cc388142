module fsl_llr_buf_chk #(
    parameter BEAT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic [95:0] s_axis_llr_tdata,
    input logic [15:0] s_axis_llr_tuser,
    input logic s_axis_llr_tlast,
    input logic s_axis_llr_tvalid,
    input logic s_axis_llr_tready,
    input logic port_occasion_reg,
    input logic beat_valid_reg,
    input logic beat_last_reg,
    input logic [15:0] beat_seq_reg,
    input logic [95:0] beat_data_reg,
    input logic llr_rd_en,
    input logic llr_rd_buffer,
    input logic store_request,
    input logic store_request_buffer,
    input logic store_request_odd,
    input logic [3:0] store_bank_write,
    input logic [1:0] held_reg,
    input logic [1:0] draining_reg,
    input logic [1:0] complete_reg,
    input logic [1:0] bad_reg,
    input logic [15:0] seq0,
    input logic [15:0] seq1,
    input logic [BEAT_W:0] length0,
    input logic [BEAT_W:0] length1,
    input logic in_occasion_reg,
    input logic [15:0] occ_watermark,
    input logic occ_watermark_valid,
    input logic [31:0] occ_drops,
    input logic llr_overflow
);

  localparam int BEATS = 1 << BEAT_W;

  // buffers with a beat in the write stage
  wire [1:0] pending = {|store_bank_write[3:2], |store_bank_write[1:0]};
  wire [1:0] request_bank = {store_request_buffer, store_request_odd};
  wire beat = s_axis_llr_tvalid && s_axis_llr_tready;
  wire [1:0] free = ~(held_reg | draining_reg);
  wire one_beat_waiting = beat_valid_reg && beat_last_reg && !in_occasion_reg;

  // stream handshake
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !s_axis_llr_tready);

  a_ready_through_occasion :
  assert property (@(posedge clk) disable iff (rst) port_occasion_reg |-> s_axis_llr_tready);

  // occasion at the port, from the handshakes alone: a gap in tvalid keeps the ready high
  logic port_inside;

  always_ff @(posedge clk) begin
    if (rst) port_inside <= 1'b0;
    else if (beat) port_inside <= !s_axis_llr_tlast;
  end

  a_ready_inside_port_occasion :
  assert property (@(posedge clk) disable iff (rst) port_inside |-> s_axis_llr_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) $past(rst) && !rst |-> s_axis_llr_tready);

  a_no_beat_handled_in_reset :
  assert property (@(posedge clk) rst |-> !store_request);

  // a one-beat occasion still to be judged counts as taking a buffer
  a_ready_between_occasions :
  assert property (@(posedge clk) disable iff (rst) !port_occasion_reg
      |-> s_axis_llr_tready == (one_beat_waiting ? free == 2'b11 : free != 2'b00));

  // edge register: every accepted beat is handled once, on the next cycle, as it was accepted
  a_beat_registered :
  assert property (@(posedge clk) disable iff (rst) beat |=> beat_valid_reg
      && beat_data_reg == $past(
      s_axis_llr_tdata
  ) && beat_seq_reg == $past(
      s_axis_llr_tuser
  ) && beat_last_reg == $past(
      s_axis_llr_tlast
  ));

  a_beat_not_invented :
  assert property (@(posedge clk) disable iff (rst) !beat |=> !beat_valid_reg);

  a_handled_occasion_follows_port :
  assert property (@(posedge clk) disable iff (rst) !rst |=> in_occasion_reg == $past(
      port_occasion_reg
  ));

  a_first_beat_finds_buffer :
  assert property (@(posedge clk) disable iff (rst) beat_valid_reg && !in_occasion_reg
      |-> free != 2'b00);

  a_master_beat_held :
  assert property (@(posedge clk) disable iff (rst) s_axis_llr_tvalid && !s_axis_llr_tready
      |=> s_axis_llr_tvalid && $stable(
      s_axis_llr_tdata
  ) && $stable(
      s_axis_llr_tuser
  ) && $stable(
      s_axis_llr_tlast
  ));

  // buffer states
  a_held_or_draining :
  assert property (@(posedge clk) disable iff (rst) (held_reg & draining_reg) == 2'b00);

  a_draining_only_while_arriving :
  assert property (@(posedge clk) disable iff (rst) draining_reg != 2'b00 |-> in_occasion_reg);

  a_complete_only_held :
  assert property (@(posedge clk) disable iff (rst) (complete_reg & ~held_reg) == 2'b00);

  a_bad_only_held :
  assert property (@(posedge clk) disable iff (rst) (bad_reg & ~held_reg) == 2'b00);

  a_sequence_unique :
  assert property (@(posedge clk) disable iff (rst) held_reg == 2'b11 |-> seq0 != seq1);

  a_length_bound :
  assert property (@(posedge clk) disable iff (rst)
      int'(length0) <= BEATS && int'(length1) <= BEATS);

  a_overflow_marks_bad :
  assert property (@(posedge clk) disable iff (rst) llr_overflow |-> bad_reg != 2'b00);

  // write stage: every stored beat lands in its bank one cycle late, in order
  a_write_one_bank :
  assert property (@(posedge clk) disable iff (rst) $onehot0(store_bank_write));

  a_write_lands_next_cycle :
  assert property (@(posedge clk) disable iff (rst) store_request |=> store_bank_write[$past(
      request_bank
  )]);

  a_write_only_requested :
  assert property (@(posedge clk) disable iff (rst) store_bank_write != 4'd0 |-> $past(
      store_request
  ));

  a_write_stage_empty_after_reset :
  assert property (@(posedge clk) rst |=> store_bank_write == 4'd0);

  // A write in the stage belongs to a buffer held now or on the cycle before, so a buffer
  // released and taken again meets at most the old occasion's last write, which lands first.
  a_write_in_held_buffer :
  assert property (@(posedge clk) disable iff (rst) (pending & (held_reg | $past(
      held_reg
  ))) == pending);

  // a complete buffer can still wait for its last beat only
  a_complete_waits_for_last_beat :
  assert property (@(posedge clk) disable iff (rst) (pending & complete_reg) != 2'b00 |-> $past(
      beat_valid_reg && beat_last_reg
  ));

  // the read port and the write stage never meet in one buffer, so no read is served
  // stale data or loses its bank
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (rst) !(llr_rd_en && pending[llr_rd_buffer]));

  a_read_from_complete :
  assert property (@(posedge clk) disable iff (rst) llr_rd_en
      |-> (llr_rd_buffer ? complete_reg[1] : complete_reg[0]));

  // the watermark only moves forward, and drops count one at a time
  a_watermark_forward :
  assert property (@(posedge clk) disable iff (rst) occ_watermark_valid
      |=> occ_watermark_valid && (occ_watermark == $past(
      occ_watermark
  ) || 16'($past(
      occ_watermark
  ) - occ_watermark) >= 16'h8000));

  a_drops_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> 32'(occ_drops - $past(
      occ_drops
  )) <= 32'd1);

endmodule

bind fsl_llr_buf fsl_llr_buf_chk #(
    .BEAT_W(BEAT_W)
) u_fsl_llr_buf_chk (
    .clk(clk),
    .rst(rst),
    .s_axis_llr_tdata(s_axis_llr_tdata),
    .s_axis_llr_tuser(s_axis_llr_tuser),
    .s_axis_llr_tlast(s_axis_llr_tlast),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .port_occasion_reg(port_occasion_reg),
    .beat_valid_reg(beat_valid_reg),
    .beat_last_reg(beat_last_reg),
    .beat_seq_reg(beat_seq_reg),
    .beat_data_reg(beat_data_reg),
    .llr_rd_en(llr_rd_en),
    .llr_rd_buffer(llr_rd_buffer),
    .store_request(store_first || next_write),
    .store_request_buffer(first_beat ? arrival_buffer : target_reg),
    .store_request_odd(!first_beat && target_length[0]),
    .store_bank_write(u_store.bank_write_reg),
    .held_reg(held_reg),
    .draining_reg(draining_reg),
    .complete_reg(complete_reg),
    .bad_reg(bad_reg),
    .seq0(seq_reg[15:0]),
    .seq1(seq_reg[31:16]),
    .length0(length_reg[BEAT_W:0]),
    .length1(length_reg[2*BEAT_W+1:BEAT_W+1]),
    .in_occasion_reg(in_occasion_reg),
    .occ_watermark(occ_watermark),
    .occ_watermark_valid(occ_watermark_valid),
    .occ_drops(occ_drops),
    .llr_overflow(llr_overflow)
);
