module fsl_regs_credit #(
    parameter DEC_QUEUE  = 64,
    parameter ENC_QUEUE  = 16,
    parameter DEC_RESULT = 64,
    parameter ENC_RESULT = 16
) (
    input wire clk,
    input wire rst,

    input wire dec_reserve,
    input wire enc_reserve,
    input wire dec_discard,
    input wire enc_discard,
    input wire dec_queue_return,
    input wire enc_queue_return,
    input wire dec_result_return,
    input wire enc_result_return,

    input wire dec_record,
    input wire dec_record_hold,
    input wire late_leave,

    input wire cpl_enable,
    input wire [3:0] cpl_size,
    input wire [15:0] cpl_prod,
    input wire [15:0] cpl_cons,
    input wire cpl_advance,

    output wire [7:0] dec_queue_free,
    output wire [7:0] enc_queue_free,
    output wire [7:0] dec_result_free,
    output wire [7:0] enc_result_free,
    output wire [15:0] cpl_free,
    output wire cpl_reserved,
    output wire dec_can_reserve,
    output wire enc_can_reserve
);

  localparam [7:0] DEC_QUEUE_INIT = DEC_QUEUE[7:0];
  localparam [7:0] ENC_QUEUE_INIT = ENC_QUEUE[7:0];
  localparam [7:0] DEC_RESULT_INIT = DEC_RESULT[7:0];
  localparam [7:0] ENC_RESULT_INIT = ENC_RESULT[7:0];

  reg [ 7:0] dec_queue_reg;
  reg [ 7:0] enc_queue_reg;
  reg [ 7:0] dec_result_reg;
  reg [ 7:0] enc_result_reg;
  reg [ 8:0] cpl_pending_reg;
  reg [16:0] cpl_used_reg;

  function automatic [7:0] step;
    input [7:0] count;
    input take;
    input give_first;
    input give_second;
    input give_third;
    begin
      step = count - {7'd0, take} + {7'd0, give_first} + {7'd0, give_second} + {7'd0, give_third};
    end
  endfunction

  // decode records from the scheduler to their write response, in order, each flagged when
  // its job's reservation still holds the credit
  localparam HOLD_W = $clog2(DEC_RESULT) + 1;

  wire hold_valid;
  wire hold_flag;

  // The credits bound the records in flight, so the ready and count are only watched by the
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire hold_ready;
  wire [HOLD_W-1:0] hold_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hold_next_unused;

  fsl_fifo #(
      .WIDTH(1),
      .DEPTH(DEC_RESULT)
  ) u_hold (
      .clk(clk),
      .rst(rst),
      .s_valid(dec_record),
      .s_ready(hold_ready),
      .s_data(dec_record_hold),
      .m_valid(hold_valid),
      .m_ready(dec_result_return),
      .m_data(hold_flag),
      .m_data_next(hold_next_unused),
      .count(hold_count)
  );

  // Reservations leave the list in decision order and their records are answered in the same
  // order, so the k-th answer and the k-th leave belong to one job. One credit goes back when
  // both counts are non-zero, on the cycle of the later event.
  reg [HOLD_W-1:0] held_answered_reg;
  reg [HOLD_W-1:0] held_left_reg;

  wire held_answer = dec_result_return && hold_valid && hold_flag;
  wire plain_return = dec_result_return && !held_answer;
  wire [HOLD_W-1:0] held_answered = held_answered_reg + {{(HOLD_W - 1) {1'b0}}, held_answer};
  wire [HOLD_W-1:0] held_left = held_left_reg + {{(HOLD_W - 1) {1'b0}}, late_leave};
  wire held_return = (held_answered != {HOLD_W{1'b0}}) && (held_left != {HOLD_W{1'b0}});

  // completion slots: written but unconsumed plus reserved but unwritten
  wire reserve = dec_reserve || enc_reserve;
  wire [1:0] cpl_returns = {1'b0, dec_discard} + {1'b0, enc_discard} + {1'b0, cpl_advance};
  wire [8:0] cpl_pending_next = cpl_pending_reg + {8'd0, reserve} - {7'd0, cpl_returns};
  wire [15:0] cpl_written = cpl_prod - cpl_cons;
  wire [15:0] cpl_capacity = 16'd1 << cpl_size;

  // The used count trails the indices by one cycle. A reservation is never issued on two
  // cycles in a row, so the lag cannot hand out a slot twice.
  wire cpl_room = cpl_enable && (cpl_used_reg < {1'b0, cpl_capacity});
  wire [15:0] cpl_left = cpl_capacity - cpl_used_reg[15:0];

  assign cpl_free = cpl_room ? cpl_left : 16'd0;
  assign cpl_reserved = (cpl_pending_reg != 9'd0);

  assign dec_queue_free = dec_queue_reg;
  assign enc_queue_free = enc_queue_reg;
  assign dec_result_free = dec_result_reg;
  assign enc_result_free = enc_result_reg;

  assign dec_can_reserve = cpl_room && (dec_queue_reg != 8'd0) && (dec_result_reg != 8'd0);
  assign enc_can_reserve = cpl_room && (enc_queue_reg != 8'd0) && (enc_result_reg != 8'd0);

  always @(posedge clk) begin
    if (rst) begin
      dec_queue_reg <= DEC_QUEUE_INIT;
      enc_queue_reg <= ENC_QUEUE_INIT;
      dec_result_reg <= DEC_RESULT_INIT;
      enc_result_reg <= ENC_RESULT_INIT;
      cpl_pending_reg <= 9'd0;
      cpl_used_reg <= 17'd0;
      held_answered_reg <= {HOLD_W{1'b0}};
      held_left_reg <= {HOLD_W{1'b0}};
    end else begin
      dec_queue_reg <= step(dec_queue_reg, dec_reserve, dec_queue_return, dec_discard, 1'b0);
      enc_queue_reg <= step(enc_queue_reg, enc_reserve, enc_queue_return, enc_discard, 1'b0);
      dec_result_reg <= step(dec_result_reg, dec_reserve, plain_return, held_return, dec_discard);
      enc_result_reg <= step(enc_result_reg, enc_reserve, enc_result_return, enc_discard, 1'b0);
      held_answered_reg <= held_answered - {{(HOLD_W - 1) {1'b0}}, held_return};
      held_left_reg <= held_left - {{(HOLD_W - 1) {1'b0}}, held_return};
      cpl_pending_reg <= cpl_pending_next;
      cpl_used_reg <= {1'b0, cpl_written} + {8'd0, cpl_pending_reg};
    end
  end

endmodule
