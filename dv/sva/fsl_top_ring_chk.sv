// descriptors leave each submission ring in order from its consumer index and
// never from a failed read; every delivered job gets exactly one record, decode
// records in the order their decisions and engines allow and encode records in
// the order the encoder's queue and the in-order payload reads allow; records
// reach the completion ring in production order, each once, at consecutive
// slots from the producer index and never over an unconsumed record; CPL_BUSY
// reads set while any fetched job's record is unanswered
module fsl_top_ring_chk (
    input logic clk,
    input logic rst,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic [31:0] s_axil_rdata,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [127:0] m_axi_rdata,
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
    input logic [57:0] enc_base,
    input logic [3:0] enc_size,
    input logic [15:0] enc_cons,
    input logic [57:0] cpl_base,
    input logic [3:0] cpl_size,
    input logic [15:0] cpl_prod,
    input logic [15:0] cpl_cons,
    input logic dec_desc_valid,
    input logic enc_desc_valid,
    input logic [223:0] enc_desc_data,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data
);

  // reads complete in issue order
  logic [63:0] read_addr[$];
  logic [7:0] read_len[$];
  logic [7:0] read_beat;
  logic read_error;
  logic [63:0] last_addr;
  logic last_error;
  logic [127:0] first_beat;
  logic [127:0] last_first_beat;

  // records handed to the writer, and writes not yet answered
  logic [127:0] produced[$];
  logic [1:0] write_beat;
  int unsigned writes_out;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_first = m_axi_wvalid && m_axi_wready && write_beat == 2'd0;
  wire b_take = m_axi_bvalid && m_axi_bready;

  // the block takes a write response on the cycle after its handshake
  logic b_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_addr.delete();
      read_len.delete();
      read_beat <= '0;
      read_error <= 1'b0;
      last_error <= 1'b1;
      produced.delete();
      write_beat <= '0;
      writes_out <= 0;
      b_taken <= 1'b0;
    end else begin
      if (ar_take) begin
        read_addr.push_back(m_axi_araddr);
        read_len.push_back(m_axi_arlen);
      end
      if (r_take && read_len.size() != 0) begin
        read_beat <= (read_beat == read_len[0]) ? 8'd0 : read_beat + 8'd1;
        read_error <= (read_beat != read_len[0]) && (read_error || m_axi_rresp != 2'b00);
        if (read_beat == 8'd0) first_beat <= m_axi_rdata;
        if (read_beat == read_len[0]) begin
          last_first_beat <= (read_beat == 8'd0) ? m_axi_rdata : first_beat;
          last_addr <= read_addr[0];
          last_error <= read_error || m_axi_rresp != 2'b00;
          void'(read_addr.pop_front());
          void'(read_len.pop_front());
        end
      end
      if (dec_rec_valid) produced.push_back(dec_rec_data[127:0]);
      if (m_axi_wvalid && m_axi_wready) write_beat <= write_beat + 2'd1;
      if (w_first && produced.size() != 0) void'(produced.pop_front());
      writes_out <= writes_out + (aw_take ? 1 : 0) - (b_taken ? 1 : 0);
      // a response with no write outstanding is accepted and ignored (Reset)
      b_taken <= b_take && writes_out != (b_taken ? 1 : 0);
    end
  end

  wire [57:0] ring_slot = 58'(dec_cons) & ((58'd1 << dec_size) - 58'd1);
  wire [57:0] enc_slot = 58'(enc_cons) & ((58'd1 << enc_size) - 58'd1);
  wire [15:0] cpl_index = cpl_prod + 16'(writes_out);
  wire [15:0] cpl_ahead = cpl_index - cpl_cons;
  wire [57:0] cpl_slot = 58'(cpl_index) & ((58'd1 << cpl_size) - 58'd1);
  logic front_matches;

  always_comb front_matches = produced.size() != 0 && produced[0] == m_axi_wdata;

  // jobs from delivery to their record's write response
  localparam logic [11:0] REG_STATUS = 12'h00c;

  int unsigned delivered;
  int unsigned answered;
  logic status_pending;
  logic expect_busy;

  // the read is performed on its read cycle, the first cycle after its address handshake
  // without a read response waiting
  logic ar_held;
  logic ar_held_status;

  wire ar_status = ar_held && ar_held_status && !s_axil_rvalid;
  logic jobs_open;

  always_comb jobs_open = read_addr.size() != 0 || delivered != answered;

  always_ff @(posedge clk) begin
    if (rst) begin
      delivered <= 0;
      answered <= 0;
      status_pending <= 1'b0;
      expect_busy <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
        ar_held_status <= s_axil_araddr[11:2] == REG_STATUS[11:2];
      end else if (ar_held && !s_axil_rvalid) begin
        ar_held <= 1'b0;
      end
      delivered <= delivered + (dec_desc_valid ? 1 : 0) + (enc_desc_valid ? 1 : 0);
      answered  <= answered + (b_taken ? 1 : 0);
      if (ar_status) begin
        status_pending <= 1'b1;
        expect_busy <= jobs_open;
      end else if (s_axil_rvalid && s_axil_rready) begin
        status_pending <= 1'b0;
      end
    end
  end

  a_busy_open :
  assert property (@(posedge clk) disable iff (rst)
                   s_axil_rvalid && status_pending && expect_busy |-> s_axil_rdata[4]);

  a_desc_in_order :
  assert property (@(posedge clk) disable iff (rst)
                   dec_desc_valid |-> last_addr == {dec_base + ring_slot, 6'd0});

  a_desc_good :
  assert property (@(posedge clk) disable iff (rst) dec_desc_valid |-> !last_error);

  a_enc_desc_in_order :
  assert property (@(posedge clk) disable iff (rst)
                   enc_desc_valid |-> last_addr == {enc_base + enc_slot, 6'd0});

  a_enc_desc_good :
  assert property (@(posedge clk) disable iff (rst) enc_desc_valid |-> !last_error);

  // Jobs delivered and still without a record, oldest first, found by TAG.
  // Decisions are made in ring order and a refusal is produced D_ADM after its
  // decision, so a decode refusal never follows a record of a later job, and
  // each engine finishes its jobs in admission order. Encode jobs leave their
  // queue in ring order and their payload reads return in issue order, so only
  // a later job's refusal or BUS_ERROR may pass an earlier job's DONE, and only
  // a later job's refusal may pass an earlier job's BUS_ERROR.
  localparam int STATUS_FOUND = 0;
  localparam int STATUS_NOT_FOUND = 1;
  localparam int STATUS_INPUT_MISSING = 6;
  localparam int STATUS_INPUT_ERROR = 7;
  localparam int STATUS_DONE = 8;
  localparam int STATUS_BUS_ERROR = 9;

  logic [15:0] dec_open[$];
  logic dec_open_admitted[$];
  logic [3:0] dec_open_passed[$];
  logic [15:0] enc_open[$];
  logic enc_open_started[$];
  logic enc_open_no_done[$];
  logic enc_open_no_bus_error[$];

  int dec_match;
  int enc_match;
  logic dec_record_known;
  logic enc_record_known;
  logic dec_order_ok;
  logic enc_order_ok;

  wire dec_record = dec_rec_valid && !dec_rec_data[4];
  wire enc_record = dec_rec_valid && dec_rec_data[4];
  wire [15:0] record_tag = dec_rec_data[31:16];
  wire [3:0] record_status = dec_rec_data[3:0];
  wire [1:0] record_engine = dec_rec_data[9:8];
  wire engine_result = record_status == 4'(STATUS_FOUND) ||
      record_status == 4'(STATUS_NOT_FOUND) || record_status == 4'(STATUS_INPUT_MISSING) ||
      record_status == 4'(STATUS_INPUT_ERROR);
  wire enc_done = record_status == 4'(STATUS_DONE);
  wire enc_bus_error = record_status == 4'(STATUS_BUS_ERROR);

  always_comb begin
    dec_match = -1;
    for (int i = dec_open.size() - 1; i >= 0; i--) begin
      if (dec_open[i] == record_tag) dec_match = i;
    end
    enc_match = -1;
    for (int i = enc_open.size() - 1; i >= 0; i--) begin
      if (enc_open[i] == record_tag) enc_match = i;
    end
    dec_record_known = dec_match >= 0;
    enc_record_known = enc_match >= 0;
    dec_order_ok = 1'b1;
    if (dec_record_known) begin
      if (engine_result) dec_order_ok = !dec_open_passed[dec_match][record_engine];
      else dec_order_ok = !dec_open_admitted[dec_match];
    end
    enc_order_ok = 1'b1;
    if (enc_record_known) begin
      if (enc_done) enc_order_ok = !enc_open_no_done[enc_match];
      else if (enc_bus_error) enc_order_ok = !enc_open_no_bus_error[enc_match];
      else enc_order_ok = !enc_open_started[enc_match];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      dec_open.delete();
      dec_open_admitted.delete();
      dec_open_passed.delete();
      enc_open.delete();
      enc_open_started.delete();
      enc_open_no_done.delete();
      enc_open_no_bus_error.delete();
    end else begin
      if (dec_record && dec_record_known) begin
        for (int i = 0; i < dec_match; i++) begin
          dec_open_admitted[i] = 1'b1;
          if (engine_result) dec_open_passed[i][record_engine] = 1'b1;
        end
        dec_open.delete(dec_match);
        dec_open_admitted.delete(dec_match);
        dec_open_passed.delete(dec_match);
      end
      if (enc_record && enc_record_known) begin
        for (int i = 0; i < enc_match; i++) begin
          enc_open_started[i] = 1'b1;
          if (enc_done || enc_bus_error) enc_open_no_bus_error[i] = 1'b1;
          if (enc_done) enc_open_no_done[i] = 1'b1;
        end
        enc_open.delete(enc_match);
        enc_open_started.delete(enc_match);
        enc_open_no_done.delete(enc_match);
        enc_open_no_bus_error.delete(enc_match);
      end
      if (dec_desc_valid) begin
        dec_open.push_back(last_first_beat[31:16]);
        dec_open_admitted.push_back(1'b0);
        dec_open_passed.push_back(4'd0);
      end
      if (enc_desc_valid) begin
        enc_open.push_back(enc_desc_data[31:16]);
        enc_open_started.push_back(1'b0);
        enc_open_no_done.push_back(1'b0);
        enc_open_no_bus_error.push_back(1'b0);
      end
    end
  end

  a_dec_record_once :
  assert property (@(posedge clk) disable iff (rst) dec_record |-> dec_record_known);

  a_dec_record_order :
  assert property (@(posedge clk) disable iff (rst) dec_record |-> dec_order_ok);

  a_enc_record_once :
  assert property (@(posedge clk) disable iff (rst) enc_record |-> enc_record_known);

  a_enc_record_order :
  assert property (@(posedge clk) disable iff (rst) enc_record |-> enc_order_ok);

  // Called by the bench once every record of a case has been consumed: each
  // delivered job has its record, and every record has been written and answered.
  function automatic int unsigned unfinished_jobs();
    int unsigned count = 0;
    foreach (dec_open[i]) begin
      $display("fsl_top_ring_chk: decode job %h of the decode ring has no record", dec_open[i]);
      count++;
    end
    foreach (enc_open[i]) begin
      $display("fsl_top_ring_chk: encode job %h of the encode ring has no record", enc_open[i]);
      count++;
    end
    if (produced.size() != 0) begin
      $display("fsl_top_ring_chk: %0d records produced but not written", produced.size());
      count += produced.size();
    end
    if (writes_out != 0) begin
      $display("fsl_top_ring_chk: %0d record writes unanswered", writes_out);
      count += writes_out;
    end
    a_every_record :
    assert (count == 0);
    return count;
  endfunction

  a_record_order :
  assert property (@(posedge clk) disable iff (rst) w_first |-> front_matches);

  a_record_slot :
  assert property (@(posedge clk) disable iff (rst)
                   aw_take |-> m_axi_awaddr == {cpl_base + cpl_slot, 6'd0});

  a_record_room :
  assert property (@(posedge clk) disable iff (rst)
                   aw_take |-> 17'(cpl_ahead) < (17'd1 << cpl_size));

endmodule

bind fsl_top fsl_top_ring_chk u_fsl_top_ring_chk (
    .clk(clk),
    .rst(regs_rst_reg),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rdata(m_axi_rdata),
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
    .enc_base(enc_base),
    .enc_size(enc_size),
    .enc_cons(enc_cons),
    .cpl_base(cpl_base),
    .cpl_size(cpl_size),
    .cpl_prod(cpl_prod),
    .cpl_cons(cpl_cons_unused),
    .dec_desc_valid(dec_desc_valid),
    .enc_desc_valid(enc_desc_valid),
    .enc_desc_data(enc_desc_data),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data)
);
