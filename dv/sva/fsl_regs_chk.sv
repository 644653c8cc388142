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
    input logic aw_full_reg,
    input logic w_full_reg,
    input logic ar_full_reg,
    input logic write_cycle,
    input logic read_cycle,
    input logic [9:0] write_word,
    input logic [31:0] write_data,
    input logic [9:0] read_word,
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

  // readies from the holding registers only
  a_aw_ready_from_flop :
  assert property (@(posedge clk) s_axil_awready == (!aw_full_reg && !rst));

  a_w_ready_from_flop :
  assert property (@(posedge clk) s_axil_wready == (!w_full_reg && !rst));

  a_ar_ready_from_flop :
  assert property (@(posedge clk) s_axil_arready == (!ar_full_reg && !rst));

  // shadow of each channel, taken at the port handshake
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [9:0] aw_word_seen;
  logic [31:0] w_data_seen;
  logic w_full_seen;
  logic [9:0] ar_word_seen;
  logic write_answer_due;
  logic read_answer_due;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire r_take = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      write_answer_due <= 1'b0;
      read_answer_due <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held <= 1'b1;
        aw_word_seen <= s_axil_awaddr[11:2];
      end else if (write_cycle) begin
        aw_held <= 1'b0;
      end
      if (w_take) begin
        w_held <= 1'b1;
        w_data_seen <= s_axil_wdata;
        w_full_seen <= s_axil_wstrb == 4'hf;
      end else if (write_cycle) begin
        w_held <= 1'b0;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_word_seen <= s_axil_araddr[11:2];
      end else if (read_cycle) begin
        ar_held <= 1'b0;
      end
      if (write_cycle) write_answer_due <= 1'b1;
      else if (b_take) write_answer_due <= 1'b0;
      if (read_cycle) read_answer_due <= 1'b1;
      else if (r_take) read_answer_due <= 1'b0;
    end
  end

  // no overflow: a request is taken only into an empty holding register
  a_aw_no_overflow :
  assert property (@(posedge clk) disable iff (rst) aw_take |-> !aw_held);

  a_w_no_overflow :
  assert property (@(posedge clk) disable iff (rst) w_take |-> !w_held);

  a_ar_no_overflow :
  assert property (@(posedge clk) disable iff (rst) ar_take |-> !ar_held);

  a_aw_held_matches :
  assert property (@(posedge clk) disable iff (rst) aw_full_reg == aw_held);

  a_w_held_matches :
  assert property (@(posedge clk) disable iff (rst) w_full_reg == w_held);

  a_ar_held_matches :
  assert property (@(posedge clk) disable iff (rst) ar_full_reg == ar_held);

  // no lost or duplicated request: every write and read cycle uses exactly the
  // address and data taken at its handshakes, once
  a_write_has_both :
  assert property (@(posedge clk) disable iff (rst) write_cycle |-> aw_held && w_held);

  a_write_address :
  assert property (@(posedge clk) disable iff (rst) write_cycle |-> write_word == aw_word_seen);

  a_write_data :
  assert property (@(posedge clk) disable iff (rst) write_cycle |-> write_data == w_data_seen);

  a_read_has_address :
  assert property (@(posedge clk) disable iff (rst) read_cycle |-> ar_held);

  a_read_address :
  assert property (@(posedge clk) disable iff (rst) read_cycle |-> read_word == ar_word_seen);

  // the write cycle is the first cycle with both held and no response waiting
  a_write_on_time :
  assert property (@(posedge clk) disable iff (rst)
      aw_held && w_held && !s_axil_bvalid |-> write_cycle);

  a_write_waits :
  assert property (@(posedge clk) disable iff (rst) write_cycle |-> !s_axil_bvalid);

  a_read_on_time :
  assert property (@(posedge clk) disable iff (rst) ar_held && !s_axil_rvalid |-> read_cycle);

  a_read_waits :
  assert property (@(posedge clk) disable iff (rst) read_cycle |-> !s_axil_rvalid);

  // one response per write and per read, on the next cycle
  a_response_after_write :
  assert property (@(posedge clk) disable iff (rst) write_cycle |=> s_axil_bvalid);

  a_response_is_owed :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> write_answer_due);

  a_data_after_read :
  assert property (@(posedge clk) disable iff (rst) read_cycle |=> s_axil_rvalid);

  a_data_is_owed :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> read_answer_due);

  a_response_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_response_legal :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid
      |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (rst) write_cycle && !w_full_seen
      |=> s_axil_bresp == 2'b10);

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
      !write_cycle |=> (error_reg & $past(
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
    .aw_full_reg(aw_full_reg),
    .w_full_reg(w_full_reg),
    .ar_full_reg(ar_full_reg),
    .write_cycle(write_cycle),
    .read_cycle(read_cycle),
    .write_word(write_word),
    .write_data(write_data),
    .read_word(read_word),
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
