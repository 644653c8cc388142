module fsl_slice_chk #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [1:0] count
);

  localparam int ENTRIES = 2;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // entries held, from the pushes and pops alone
  logic [WIDTH-1:0] held[$];

  // the logic behind the slice pushes only into room
  a_slice_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_ready);

  // ready comes from the occupancy alone, in reset too
  a_slice_ready_from_count :
  assert property (@(posedge clk) s_ready == (count != 2'(ENTRIES)));

  a_slice_empty_after_reset :
  assert property (@(posedge clk) $past(rst) && !rst |-> !m_valid && s_ready && count == 2'd0);

  a_slice_bound :
  assert property (@(posedge clk) disable iff (rst) held.size() <= ENTRIES);

  a_slice_valid :
  assert property (@(posedge clk) disable iff (rst) m_valid == (held.size() != 0));

  a_slice_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // every pushed entry leaves once, in push order
  always @(posedge clk) begin
    if (rst) begin
      held.delete();
    end else begin
      a_slice_count :
      assert (held.size() == int'(count))
      else $error("%m holds %0d entries, expected %0d", count, held.size());
      if (pop) begin
        a_slice_not_empty :
        assert (held.size() != 0)
        else $error("%m shows an entry it was not given");
        if (held.size() != 0) begin
          a_slice_order :
          assert (m_data == held[0])
          else $error("%m entry %h, expected %h", m_data, held[0]);
          void'(held.pop_front());
        end
      end
      if (push) held.push_back(s_data);
    end
  end

  c_slice_full :
  cover property (@(posedge clk) disable iff (rst) count == 2'(ENTRIES) && m_ready);

  c_slice_push_while_stalled :
  cover property (@(posedge clk) disable iff (rst) push && m_valid && !m_ready);

endmodule
