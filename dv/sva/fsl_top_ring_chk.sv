// descriptors leave the decode ring in order from the consumer index and never
// from a failed read; records reach the completion ring in production order,
// each once, at consecutive slots from the producer index and never over an
// unconsumed record
module fsl_top_ring_chk (
    input logic clk,
    input logic rst,
    input logic [63:0] m_axi_araddr,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [63:0] m_axi_awaddr,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [57:0] dec_base,
    input logic [3:0] dec_size,
    input logic [15:0] dec_cons,
    input logic [57:0] cpl_base,
    input logic [3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons,
    input logic dec_desc_valid,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  // reads complete in issue order, descriptor reads of four beats and payload reads of two
  logic [63:0] read_addr[$];
  logic read_error;
  logic [63:0] last_addr;
  logic last_error;

  // records handed to the writer, and writes not yet answered
  logic [127:0] produced[$];
  logic [1:0] write_beat;
  int unsigned writes_out;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_first = m_axi_wvalid && m_axi_wready && write_beat == 2'd0;
  wire b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_addr.delete();
      read_error <= 1'b0;
      last_error <= 1'b1;
      produced.delete();
      write_beat <= '0;
      writes_out <= 0;
    end else begin
      if (ar_take) read_addr.push_back(m_axi_araddr);
      if (r_take) begin
        read_error <= !m_axi_rlast && (read_error || m_axi_rresp != 2'b00);
        if (m_axi_rlast && read_addr.size() != 0) begin
          last_addr <= read_addr[0];
          last_error <= read_error || m_axi_rresp != 2'b00;
          void'(read_addr.pop_front());
        end
      end
      if (dec_rec_valid) produced.push_back(dec_rec_data[127:0]);
      if (m_axi_wvalid && m_axi_wready) write_beat <= write_beat + 2'd1;
      if (w_first && produced.size() != 0) void'(produced.pop_front());
      writes_out <= writes_out + (aw_take ? 1 : 0) - (b_take ? 1 : 0);
    end
  end

  wire [57:0] ring_slot = 58'(dec_cons) & ((58'd1 << dec_size) - 58'd1);
  wire [15:0] cpl_index = cpl_prod + 16'(writes_out);
  wire [57:0] cpl_slot = 58'(cpl_index) & ((58'd1 << cpl_size) - 58'd1);
  logic front_matches;

  always_comb front_matches = produced.size() != 0 && produced[0] == m_axi_wdata;

  a_desc_in_order :
  assert property (@(posedge clk) disable iff (rst)
                   dec_desc_valid |-> last_addr == {dec_base + ring_slot, 6'd0});

  a_desc_good :
  assert property (@(posedge clk) disable iff (rst) dec_desc_valid |-> !last_error);

  a_record_order :
  assert property (@(posedge clk) disable iff (rst) w_first |-> front_matches);

  a_record_slot :
  assert property (@(posedge clk) disable iff (rst)
                   aw_take |-> m_axi_awaddr == {cpl_base + cpl_slot, 6'd0});

  a_record_room :
  assert property (@(posedge clk) disable iff (rst)
                   aw_take |-> 17'(cpl_index - cpl_cons) < (17'd1 << cpl_size));

endmodule

bind fsl_top fsl_top_ring_chk u_fsl_top_ring_chk (
    .clk(clk),
    .rst(rst),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .dec_base(dec_base),
    .dec_size(dec_size),
    .dec_cons(dec_cons),
    .cpl_base(cpl_base),
    .cpl_size(cpl_size),
    .cpl_prod(cpl_prod),
    .cpl_cons(cpl_cons_unused),
    .dec_desc_valid(dec_desc_valid),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);
