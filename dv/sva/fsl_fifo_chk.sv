module fsl_fifo_chk #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [WIDTH-1:0] m_data_next,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;
  logic [WIDTH-1:0] expected[$];
  logic stalled = 1'b0;
  logic [WIDTH-1:0] stalled_data;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  initial begin
    a_depth_power_of_two :
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("fsl_fifo DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  // reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_valid && count == '0);

  // occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (rst) count == DEPTH |-> !s_ready);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (rst) count < DEPTH |-> s_ready);

  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (rst) count == '0 |-> !m_valid);

  a_valid_when_filled :
  assert property (@(posedge clk) disable iff (rst) count != '0 |-> m_valid);

  // output held while stalled
  always @(posedge clk) begin
    stalled <= !rst && m_valid && !m_ready;
    stalled_data <= m_data;
  end

  a_output_held :
  assert property (@(posedge clk) disable iff (rst) stalled |-> m_valid && m_data == stalled_data);

  // the look-ahead output is the next cycle's head, with or without a word there
  logic [WIDTH-1:0] data_next_reg;

  always @(posedge clk) data_next_reg <= m_data_next;

  a_data_next :
  assert property (@(posedge clk) disable iff (rst) m_data == data_next_reg);

  // order and count against a scoreboard
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      a_count_matches :
      assert (int'(count) == expected.size())
      else $error("fsl_fifo count %0d, scoreboard holds %0d", count, expected.size());

      if (pop) begin
        a_pop_not_empty :
        assert (expected.size() != 0)
        else $error("fsl_fifo pop with nothing pushed");

        if (expected.size() != 0) begin
          a_data_order :
          assert (m_data == expected[0])
          else $error("fsl_fifo m_data %h, expected %h", m_data, expected[0]);
          void'(expected.pop_front());
        end
      end

      if (push) begin
        expected.push_back(s_data);
      end
    end
  end

endmodule

bind fsl_fifo fsl_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fsl_fifo_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .m_data_next(m_data_next),
    .count(count)
);
