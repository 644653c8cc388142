`include "fsl_defs.vh"

module fsl_dma_chk (
    input logic clk,
    input logic rst,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic dec_reserve,
    input logic enc_reserve,
    input logic dec_can_reserve,
    input logic enc_can_reserve,
    input logic dec_cons_advance,
    input logic dec_desc_valid,
    input logic enc_cons_advance,
    input logic enc_desc_valid,
    input logic dec_rec_valid,
    input logic [511:0] dec_rec_data,
    input logic pay_valid,
    input logic pay_issue,
    input logic pay_beat,
    input logic cpl_prod_advance
);

  localparam int READS = 8;
  localparam int WRITES = 4;

  // nothing valid and nothing accepted in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_rready && !m_axi_bready);

  a_always_ready :
  assert property (@(posedge clk) !rst |-> m_axi_rready && m_axi_bready);

  // request channels hold until taken
  a_read_address_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready
      |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));

  a_write_address_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready
      |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_write_data_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready
      |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // 64-byte and 32-byte reads at aligned addresses never cross 4 KB
  a_read_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid
      |-> (m_axi_araddr[5:0] == 6'd0 && m_axi_arlen == 8'd3)
      || (m_axi_araddr[4:0] == 5'd0 && m_axi_arlen == 8'd1));

  // a payload read goes only where the encoder asked, ahead of any descriptor read
  a_payload_requested :
  assert property (@(posedge clk) disable iff (rst) pay_issue |-> pay_valid);

  a_payload_first :
  assert property (@(posedge clk) disable iff (rst) pay_valid |-> !dec_reserve && !enc_reserve);

  // a descriptor read goes only into an empty read address buffer, so it is presented on
  // the next cycle and only payload reads wait behind another address
  a_descriptor_into_empty :
  assert property (@(posedge clk) disable iff (rst) dec_reserve || enc_reserve |-> !m_axi_arvalid);

  a_descriptor_presented_next :
  assert property (@(posedge clk) disable iff (rst) dec_reserve || enc_reserve
      |=> m_axi_arvalid && m_axi_arlen == ($past(enc_reserve) ? 8'd1 : 8'd3));

  a_write_aligned :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid
      |-> m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen == 8'd3);

  // credits are held before a read is issued
  a_reserve_with_credit :
  assert property (@(posedge clk) disable iff (rst)
      (!dec_reserve || dec_can_reserve) && (!enc_reserve || enc_can_reserve));

  a_delivery_advances :
  assert property (@(posedge clk) disable iff (rst)
      dec_desc_valid == dec_cons_advance && enc_desc_valid == enc_cons_advance);

  // outstanding counts, read beats and write bursts
  int reads_open;
  int read_beat;
  int writes_open;
  int write_addresses;
  int write_bursts;
  int write_beat;
  int descriptors_open;
  logic [127:0] expected_beats[$];
  int burst_beats[$];
  // kind of each read from its issue: 0 decode descriptor, 1 encode descriptor, 2 payload
  int issued_kind[$];
  bit burst_payload[$];

  wire read_address = m_axi_arvalid && m_axi_arready;
  wire read_data = m_axi_rvalid && m_axi_rready && reads_open != 0;
  wire read_last = read_data && burst_beats.size() != 0 && read_beat == burst_beats[0] - 1;
  wire write_address = m_axi_awvalid && m_axi_awready;
  wire write_data = m_axi_wvalid && m_axi_wready;
  wire write_response = m_axi_bvalid && m_axi_bready && writes_open != 0;

  // beats and responses reach the logic from the edge registers a cycle later
  logic payload_beat_due;
  logic response_due;

  always @(posedge clk) begin
    if (rst) begin
      reads_open <= 0;
      read_beat <= 0;
      writes_open <= 0;
      write_addresses <= 0;
      write_bursts <= 0;
      write_beat <= 0;
      descriptors_open <= 0;
      expected_beats.delete();
      burst_beats.delete();
      issued_kind.delete();
      burst_payload.delete();
      payload_beat_due <= 1'b0;
      response_due <= 1'b0;
    end else begin
      // payload beats are handed to the encoder on the cycle after their handshake
      a_payload_beat :
      assert (pay_beat == payload_beat_due)
      else $error("fsl_dma payload beat routing differs from the burst in flight");
      payload_beat_due <= read_data && burst_payload.size() != 0 && burst_payload[0];

      // a write response advances the completion producer on the cycle after it
      a_response_registered :
      assert (cpl_prod_advance == response_due)
      else $error("fsl_dma write response not taken on the cycle after its handshake");
      response_due <= write_response;
      reads_open <= reads_open + int'(read_address) - int'(read_last);
      if (pay_issue) issued_kind.push_back(2);
      else if (enc_reserve) issued_kind.push_back(1);
      else if (dec_reserve) issued_kind.push_back(0);

      // four beats a decode descriptor, two an encode descriptor or a payload
      if (read_address) begin
        a_read_issued :
        assert (issued_kind.size() != 0)
        else $error("fsl_dma read address with no read issued");
        if (issued_kind.size() != 0) begin
          a_read_length :
          assert (m_axi_arlen == (issued_kind[0] == 0 ? 8'd3 : 8'd1))
          else $error("fsl_dma read length %0d for a read of kind %0d", m_axi_arlen, issued_kind[0]);
          burst_payload.push_back(issued_kind[0] == 2);
          void'(issued_kind.pop_front());
        end
        burst_beats.push_back(int'(m_axi_arlen) + 1);
      end
      if (read_data) read_beat <= read_last ? 0 : read_beat + 1;
      if (read_last) begin
        void'(burst_beats.pop_front());
        if (burst_payload.size() != 0) void'(burst_payload.pop_front());
      end
      writes_open <= writes_open + int'(write_address) - int'(write_response);
      write_addresses <= write_addresses + int'(write_address);
      if (write_data) begin
        write_beat <= (write_beat + 1) % 4;
        if (write_beat == 3) write_bursts <= write_bursts + 1;
      end
      descriptors_open <= descriptors_open + int'(dec_reserve) + int'(enc_reserve)
          - int'(dec_desc_valid) - int'(enc_desc_valid);

      // records leave in the order they arrived, zero bytes included
      if (dec_rec_valid) begin
        expected_beats.push_back(dec_rec_data[127:0]);
        expected_beats.push_back({32'd0, dec_rec_data[223:128]});
        expected_beats.push_back(dec_rec_data[383:256]);
        expected_beats.push_back({64'd0, dec_rec_data[447:384]});
      end
      if (write_data) begin
        a_record_beat_expected :
        assert (expected_beats.size() != 0)
        else $error("fsl_dma writes a record beat that no record asked for");
        if (expected_beats.size() != 0) begin
          a_record_in_order :
          assert (m_axi_wdata == expected_beats[0])
          else $error("fsl_dma record beat %h, expected %h", m_axi_wdata, expected_beats[0]);
          void'(expected_beats.pop_front());
        end
      end
    end
  end

  a_reads_bound :
  assert property (@(posedge clk) disable iff (rst) reads_open <= READS);

  a_read_last :
  assert property (@(posedge clk) disable iff (rst) read_data |-> m_axi_rlast == read_last);

  a_writes_bound :
  assert property (@(posedge clk) disable iff (rst) writes_open <= WRITES);

  a_data_after_address :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> write_addresses > write_bursts);

  a_write_last :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> m_axi_wlast == (write_beat == 3));

  a_deliveries_bound :
  assert property (@(posedge clk) disable iff (rst) descriptors_open >= 0);

endmodule

module fsl_dma_slice_chk (
    input logic clk,
    input logic rst,
    input logic m_valid,
    input logic m_ready,
    input logic [1:0] valid,
    input logic read_ptr
);

  a_slice_head_valid :
  assert property (@(posedge clk) disable iff (rst) m_valid == valid[read_ptr]);

  // the shared covers pool every slice, so a DMA buffer shows its own fill
  c_dma_slice_full :
  cover property (@(posedge clk) disable iff (rst) valid == 2'b11 && m_ready);

endmodule

// occupancy from the entry flags
bind fsl_dma_slice fsl_slice_chk #(
    .WIDTH(WIDTH)
) u_fsl_slice_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count({1'b0, valid_reg[0]} + {1'b0, valid_reg[1]})
);

bind fsl_dma_slice fsl_dma_slice_chk u_fsl_dma_slice_chk (
    .clk(clk),
    .rst(rst),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .valid(valid_reg),
    .read_ptr(read_ptr_reg)
);

module fsl_dma_record_chk (
    input logic clk,
    input logic rst,
    input logic rec_valid,
    input logic queue_ready
);

  // the result credits keep the queue from filling
  a_queue_never_full :
  assert property (@(posedge clk) disable iff (rst) rec_valid |-> queue_ready);

endmodule

bind fsl_dma fsl_dma_chk u_fsl_dma_chk (
    .clk(clk),
    .rst(rst),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .dec_reserve(dec_reserve),
    .enc_reserve(enc_reserve),
    .dec_can_reserve(dec_can_reserve),
    .enc_can_reserve(enc_can_reserve),
    .dec_cons_advance(dec_cons_advance),
    .dec_desc_valid(dec_desc_valid),
    .enc_cons_advance(enc_cons_advance),
    .enc_desc_valid(enc_desc_valid),
    .dec_rec_valid(dec_rec_valid),
    .dec_rec_data(dec_rec_data),
    .pay_valid(pay_valid),
    .pay_issue(pay_issue),
    .pay_beat(pay_beat),
    .cpl_prod_advance(cpl_prod_advance)
);

bind fsl_dma_record fsl_dma_record_chk u_fsl_dma_record_chk (
    .clk(clk),
    .rst(rst),
    .rec_valid(staged_valid_reg),
    .queue_ready(queue_ready)
);

module fsl_dma_fetch_chk #(
    parameter int COUNT_W = 4,
    parameter int PTR_W = 3,
    parameter int OUTSTANDING = 8
) (
    input logic clk,
    input logic rst,
    input logic [COUNT_W-1:0] dec_issued,
    input logic [COUNT_W-1:0] enc_issued,
    input logic [COUNT_W-1:0] dec_doomed,
    input logic [COUNT_W-1:0] enc_doomed,
    input logic [COUNT_W-1:0] payload,
    input logic [COUNT_W-1:0] total,
    input logic [COUNT_W-1:0] order_count,
    input logic [PTR_W-1:0] order_head,
    input logic [PTR_W-1:0] order_tail,
    input logic retire,
    input logic [1:0] beat
);

  // the issue counts add up to the order queue and the read being retired
  a_fetch_total :
  assert property (@(posedge clk) disable iff (rst) total == dec_issued + enc_issued + payload);

  a_fetch_order_count :
  assert property (@(posedge clk) disable iff (rst)
      dec_issued + enc_issued + payload == order_count + COUNT_W'(retire));

  a_fetch_order_pointers :
  assert property (@(posedge clk) disable iff (rst) order_count <= COUNT_W'(OUTSTANDING)
      && PTR_W'(order_tail - order_head) == PTR_W'(order_count));

  a_fetch_doomed :
  assert property (@(posedge clk) disable iff (rst) dec_doomed <= dec_issued
      && enc_doomed <= enc_issued);

  a_fetch_retire_beat :
  assert property (@(posedge clk) disable iff (rst) retire |-> beat == 2'd0);

endmodule

module fsl_dma_record_state_chk #(
    parameter int WRITES = 4,
    parameter int WRITE_W = 3,
    parameter int PTR_W = 2,
    parameter int COUNT_W = 8,
    parameter int QUEUE_PTR_W = 7
) (
    input logic clk,
    input logic rst,
    input logic [WRITE_W-1:0] pending,
    input logic [PTR_W-1:0] kind_head,
    input logic [PTR_W-1:0] kind_tail,
    input logic address_staged,
    input logic address_valid,
    input logic address_done,
    input logic data_staged,
    input logic hand_over,
    input logic [1:0] beat,
    input logic [COUNT_W-1:0] queue_count,
    input logic [1:0] buffer_count,
    input logic in_flight,
    input logic [COUNT_W-1:0] ram_count,
    input logic buffer_read,
    input logic buffer_write,
    input logic [QUEUE_PTR_W-1:0] ram_read,
    input logic [QUEUE_PTR_W-1:0] ram_write
);

  // writes started and unanswered, with the kind of each
  a_writer_pending :
  assert property (@(posedge clk) disable iff (rst) pending <= WRITE_W'(WRITES)
      && PTR_W'(kind_tail - kind_head) == PTR_W'(pending));

  // a record's address is sent before its data, one record per stage
  a_writer_stages :
  assert property (@(posedge clk) disable iff (rst) (!address_valid || (address_staged && !address_done))
      && (!address_done || address_staged) && (data_staged || beat == 2'd0));

  // a record's beats go to the write data buffer only after its own address handshake
  a_hand_over_after_address :
  assert property (@(posedge clk) disable iff (rst) hand_over |-> address_done && !address_valid
      && !data_staged);

  // the result queue's words are in its output buffer, its RAM read and its RAM,
  // and the buffer is full whenever the RAM holds a word
  a_queue_parts :
  assert property (@(posedge clk) disable iff (rst)
      queue_count == COUNT_W'(buffer_count) + COUNT_W'(in_flight) + ram_count
      && 3'(buffer_count) + 3'(in_flight) <= 3'd2
      && (ram_count == '0 || 3'(buffer_count) + 3'(in_flight) == 3'd2)
      && buffer_write == (buffer_read ^ buffer_count[0])
      && QUEUE_PTR_W'(ram_write - ram_read) == QUEUE_PTR_W'(ram_count));

endmodule

bind fsl_dma_fetch fsl_dma_fetch_chk #(
    .COUNT_W(COUNT_W),
    .PTR_W(PTR_W),
    .OUTSTANDING(OUTSTANDING)
) u_fsl_dma_fetch_chk (
    .clk(clk),
    .rst(rst),
    .dec_issued(issued_reg[0]),
    .enc_issued(issued_reg[1]),
    .dec_doomed(doomed_reg[0]),
    .enc_doomed(doomed_reg[1]),
    .payload(payload_reg),
    .total(total_reg),
    .order_count(order_count_reg),
    .order_head(order_head_reg),
    .order_tail(order_tail_reg),
    .retire(retire_reg),
    .beat(beat_reg)
);

bind fsl_dma_record fsl_dma_record_state_chk #(
    .WRITES(WRITES),
    .WRITE_W(WRITE_W),
    .PTR_W(PTR_W),
    .COUNT_W(COUNT_W),
    .QUEUE_PTR_W($clog2(QUEUE_DEPTH))
) u_fsl_dma_record_state_chk (
    .clk(clk),
    .rst(rst),
    .pending(pending_reg),
    .kind_head(kind_head_reg),
    .kind_tail(kind_tail_reg),
    .address_staged(address_staged_reg),
    .address_valid(address_valid_reg),
    .address_done(address_done_reg),
    .data_staged(data_staged_reg),
    .hand_over(hand_over),
    .beat(beat_reg),
    .queue_count(queue_count),
    .buffer_count(u_queue.g_ram.buffer_count_reg),
    .in_flight(u_queue.g_ram.in_flight_reg),
    .ram_count(u_queue.g_ram.ram_count_reg),
    .buffer_read(u_queue.g_ram.buffer_read_ptr_reg),
    .buffer_write(u_queue.g_ram.buffer_write_ptr_reg),
    .ram_read(u_queue.g_ram.ram_read_ptr_reg),
    .ram_write(u_queue.g_ram.ram_write_ptr_reg)
);

module fsl_dma_encode_order_chk (
    input logic clk,
    input logic rst,
    input logic enc_desc_valid,
    input logic [15:0] enc_desc_tag,
    input logic rec_valid,
    input logic [31:0] rec_word
);

  // encode jobs in ring order with their tag and, once it is produced, their
  // record's class: 0 refusal, 1 BUS_ERROR, 2 DONE. a record of job k may pass
  // the record of an earlier job j only if k's class is below j's
  typedef struct {
    logic [15:0] tag;
    bit recorded;
    int record_class;
  } job_t;

  job_t jobs[$];

  wire rec_encode = rec_valid && rec_word[4];
  wire [3:0] rec_status = rec_word[3:0];
  wire [15:0] rec_tag = rec_word[31:16];
  wire [1:0] rec_class = (rec_status == `FSL_STATUS_DONE) ? 2'd2 :
      (rec_status == `FSL_STATUS_BUS_ERROR) ? 2'd1 : 2'd0;

  always @(posedge clk) begin
    if (rst) begin
      jobs.delete();
    end else begin
      if (rec_encode) begin
        int k;
        k = -1;
        for (int i = 0; i < jobs.size(); i++) begin
          if (k < 0 && !jobs[i].recorded && jobs[i].tag == rec_tag) k = i;
        end
        a_encode_record_job :
        assert (k >= 0)
        else $error("fsl_dma encode record with tag %h has no delivered job without a record", rec_tag);
        if (k >= 0) begin
          for (int i = k + 1; i < jobs.size(); i++) begin
            a_encode_record_order :
            assert (!jobs[i].recorded || jobs[i].record_class < int'(rec_class))
            else $error("fsl_dma encode record of tag %h class %0d passed by tag %h class %0d",
                        rec_tag, rec_class, jobs[i].tag, jobs[i].record_class);
          end
          jobs[k].recorded = 1'b1;
          jobs[k].record_class = int'(rec_class);
        end
        while (jobs.size() != 0 && jobs[0].recorded) void'(jobs.pop_front());
      end
      if (enc_desc_valid) jobs.push_back('{tag: enc_desc_tag, recorded: 1'b0, record_class: 0});
    end
  end

endmodule

bind fsl_dma fsl_dma_encode_order_chk u_fsl_dma_encode_order_chk (
    .clk(clk),
    .rst(rst),
    .enc_desc_valid(enc_desc_valid),
    .enc_desc_tag(enc_desc_data[31:16]),
    .rec_valid(dec_rec_valid),
    .rec_word(dec_rec_data[31:0])
);
