module fsl_dma_slice #(
    parameter WIDTH = 8
) (
    input wire clk,
    input wire rst,

    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,

    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data
);

  // Two entries read in turn. The ready port of the channel reaches only the read
  // pointer and the entry valid flags, and the push side never looks at it, so the
  // logic behind the buffer starts from flops.
  reg [WIDTH-1:0] entry_reg[0:1];
  reg [1:0] valid_reg;
  reg write_ptr_reg;
  reg read_ptr_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = !(valid_reg[0] && valid_reg[1]);
  assign m_valid = valid_reg[0] || valid_reg[1];
  assign m_data  = entry_reg[read_ptr_reg];

  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= s_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 2'b00;
      write_ptr_reg <= 1'b0;
      read_ptr_reg <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= !write_ptr_reg;
      end
      if (pop) begin
        read_ptr_reg <= !read_ptr_reg;
      end
      valid_reg[0] <= (valid_reg[0] && !(pop && !read_ptr_reg)) || (push && !write_ptr_reg);
      valid_reg[1] <= (valid_reg[1] && !(pop && read_ptr_reg)) || (push && write_ptr_reg);
    end
  end

endmodule
