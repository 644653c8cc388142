module fsl_regs_chk (
    input logic clk,
    input logic rst,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq,
    input logic [1:0] irq_status,
    input logic [1:0] irq_enable_reg,
    input logic [5:0] error_reg,
    input logic [5:0] error_new,
    input logic [1:0] halted_reg,
    input logic [1:0] fetch_error,
    input logic dec_reserve,
    input logic enc_reserve,
    input logic dec_can_reserve,
    input logic enc_can_reserve,
    input logic [7:0] dec_queue_free,
    input logic [7:0] enc_queue_free,
    input logic [7:0] dec_result_free,
    input logic [7:0] enc_result_free,
    input logic [15:0] cpl_free
);

  localparam logic [7:0] DEC_QUEUE = 8'd64;
  localparam logic [7:0] ENC_QUEUE = 8'd16;
  localparam logic [7:0] DEC_RESULT = 8'd64;
  localparam logic [7:0] ENC_RESULT = 8'd16;

  // nothing is accepted or answered in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_no_valid_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_bvalid && !s_axil_rvalid);

  // write channel
  a_address_and_data_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready);

  a_write_ready_only_with_both :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid
      && !s_axil_bvalid);

  a_write_taken_when_idle :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid |-> s_axil_awready);

  a_response_after_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && s_axil_awready
      |=> s_axil_bvalid);

  a_response_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_response_legal :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid
      |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && s_axil_awready
      && s_axil_wstrb != 4'hf |=> s_axil_bresp == 2'b10);

  // read channel
  a_read_ready_when_idle :
  assert property (@(posedge clk) disable iff (rst) s_axil_arready == !s_axil_rvalid);

  a_data_after_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && s_axil_arready
      |=> s_axil_rvalid);

  a_data_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && s_axil_rresp != 2'b00
      |-> s_axil_rdata == 32'd0);

  // master side, so a broken bench fails here rather than in the design
  a_master_address_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_awvalid && !s_axil_awready
      |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_master_data_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_wvalid && !s_axil_wready
      |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_master_read_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_arvalid && !s_axil_arready
      |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // interrupt, errors and halts
  a_irq_follows_causes :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> irq == |($past(
      irq_status
  ) & $past(
      irq_enable_reg
  )));

  a_irq_low_after_reset :
  assert property (@(posedge clk) rst |=> !irq);

  a_error_wins :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (error_reg & $past(
      error_new
  )) == $past(
      error_new
  ));

  a_error_sticky :
  assert property (@(posedge clk) disable iff (rst)
      !(s_axil_awvalid && s_axil_awready) |=> (error_reg & $past(
      error_reg
  )) == $past(
      error_reg
  ));

  a_err_cause :
  assert property (@(posedge clk) disable iff (rst) irq_status[1] == (error_reg != 6'd0));

  a_halt_on_fetch_error :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (halted_reg & $past(
      fetch_error
  )) == $past(
      fetch_error
  ));

  // credits never go negative or past their size
  a_reserve_with_credit :
  assert property (@(posedge clk) disable iff (rst)
      (!dec_reserve || dec_can_reserve) && (!enc_reserve || enc_can_reserve));

  a_one_reservation :
  assert property (@(posedge clk) disable iff (rst) !(dec_reserve && enc_reserve));

  a_reservations_spaced :
  assert property (@(posedge clk) disable iff (rst) dec_reserve || enc_reserve
      |=> !dec_reserve && !enc_reserve);

  a_credit_bounds :
  assert property (@(posedge clk) disable iff (rst) dec_queue_free <= DEC_QUEUE
      && enc_queue_free <= ENC_QUEUE && dec_result_free <= DEC_RESULT
      && enc_result_free <= ENC_RESULT);

  a_can_reserve_means_credit :
  assert property (@(posedge clk) disable iff (rst) dec_can_reserve
      |-> dec_queue_free != 0 && dec_result_free != 0 && cpl_free != 0);

  a_enc_can_reserve_means_credit :
  assert property (@(posedge clk) disable iff (rst) enc_can_reserve
      |-> enc_queue_free != 0 && enc_result_free != 0 && cpl_free != 0);

  // the bounds above only see values that are in range, so check the wraps directly
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (rst) dec_queue_free == 0 |-> !dec_reserve);

  a_enc_queue_no_underflow :
  assert property (@(posedge clk) disable iff (rst) enc_queue_free == 0 |-> !enc_reserve);

endmodule

bind fsl_regs fsl_regs_chk u_fsl_regs_chk (
    .clk(clk),
    .rst(rst),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable_reg(irq_enable_reg),
    .error_reg(error_reg),
    .error_new(error_new),
    .halted_reg(halted_reg),
    .fetch_error(fetch_error),
    .dec_reserve(dec_reserve),
    .enc_reserve(enc_reserve),
    .dec_can_reserve(dec_can_reserve),
    .enc_can_reserve(enc_can_reserve),
    .dec_queue_free(dec_queue_free),
    .enc_queue_free(enc_queue_free),
    .dec_result_free(dec_result_free),
    .enc_result_free(enc_result_free),
    .cpl_free(cpl_free)
);

module fsl_regs_credit_chk (
    input logic clk,
    input logic rst,
    input logic dec_reserve,
    input logic enc_reserve,
    input logic dec_discard,
    input logic enc_discard,
    input logic cpl_advance,
    input logic [8:0] cpl_pending_reg,
    input logic dec_record,
    input logic dec_result_return,
    input logic late_leave,
    input logic hold_ready,
    input logic hold_valid,
    input logic [6:0] hold_count,
    input logic held_answer,
    input logic held_return,
    input logic [6:0] held_answered_reg,
    input logic [6:0] held_left_reg
);

  // every written or discarded record had its completion slot reserved
  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      int'(cpl_pending_reg) + int'(dec_reserve || enc_reserve)
      >= int'(dec_discard) + int'(enc_discard) + int'(cpl_advance));

  a_pending_bound :
  assert property (@(posedge clk) disable iff (rst) cpl_pending_reg <= 9'd80);

  // every decode record in flight belongs to a job that holds a credit
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (rst) dec_record |-> hold_ready);

  a_hold_no_underflow :
  assert property (@(posedge clk) disable iff (rst) dec_result_return |-> hold_valid);

  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst) hold_count <= 7'd64);

  a_held_counts :
  assert property (@(posedge clk) disable iff (rst) held_answered_reg <= 7'd64
      && held_left_reg <= 7'd64 && (held_answered_reg == '0 || held_left_reg == '0));

  // The k-th reservation answer and the k-th leave are one job's, so the k-th held credit
  // goes back on the later of the two, never before its reservation has left.
  int unsigned answers;
  int unsigned leaves;
  int unsigned returns;

  always_ff @(posedge clk) begin
    if (rst) begin
      answers <= 0;
      leaves  <= 0;
      returns <= 0;
    end else begin
      answers <= answers + 32'(held_answer);
      leaves  <= leaves + 32'(late_leave);
      returns <= returns + 32'(held_return);
    end
  end

  wire [31:0] answers_now = answers + 32'(held_answer);
  wire [31:0] leaves_now = leaves + 32'(late_leave);
  wire [31:0] returns_now = returns + 32'(held_return);

  a_held_after_leave :
  assert property (@(posedge clk) disable iff (rst) returns_now <= leaves_now);

  a_held_after_answer :
  assert property (@(posedge clk) disable iff (rst) returns_now <= answers_now);

  a_held_on_later :
  assert property (@(posedge clk) disable iff (rst)
      returns_now == ((answers_now < leaves_now) ? answers_now : leaves_now));

endmodule

bind fsl_regs_credit fsl_regs_credit_chk u_fsl_regs_credit_chk (
    .clk(clk),
    .rst(rst),
    .dec_reserve(dec_reserve),
    .enc_reserve(enc_reserve),
    .dec_discard(dec_discard),
    .enc_discard(enc_discard),
    .cpl_advance(cpl_advance),
    .cpl_pending_reg(cpl_pending_reg),
    .dec_record(dec_record),
    .dec_result_return(dec_result_return),
    .late_leave(late_leave),
    .hold_ready(hold_ready),
    .hold_valid(hold_valid),
    .hold_count(hold_count),
    .held_answer(held_answer),
    .held_return(held_return),
    .held_answered_reg(held_answered_reg),
    .held_left_reg(held_left_reg)
);

module fsl_regs_slots_chk (
    input logic clk,
    input logic rst,
    input logic dec_reserve,
    input logic enc_reserve,
    input logic dec_discard,
    input logic enc_discard,
    input logic cpl_advance,
    input logic [8:0] cpl_pending,
    input logic [3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons
);

  // completion slots reserved and not yet returned by a discard or a record's
  // write response, and their room in the ring with the unconsumed records
  int held;

  always @(posedge clk) begin
    if (rst) held <= 0;
    else held <= held + int'(dec_reserve) + int'(enc_reserve) - int'(dec_discard) - int'(enc_discard)
        - int'(cpl_advance);
  end

  a_pending_count :
  assert property (@(posedge clk) disable iff (rst) int'(cpl_pending) == held);

  a_reserved_room :
  assert property (@(posedge clk) disable iff (rst) held != 0
      |-> 17'(16'(cpl_prod - cpl_cons)) + 17'(held) <= (17'd1 << cpl_size));

endmodule

bind fsl_regs_credit fsl_regs_slots_chk u_fsl_regs_slots_chk (
    .clk(clk),
    .rst(rst),
    .dec_reserve(dec_reserve),
    .enc_reserve(enc_reserve),
    .dec_discard(dec_discard),
    .enc_discard(enc_discard),
    .cpl_advance(cpl_advance),
    .cpl_pending(cpl_pending_reg),
    .cpl_size(cpl_size),
    .cpl_prod(cpl_prod),
    .cpl_cons(cpl_cons)
);
