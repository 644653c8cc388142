  // records: each carries its production number as its tag, in source order
  // within a cycle, and an encoder record carries its class in STATUS. every
  // record's kind and class, and whether it is the marked encode job's or a
  // later job's, are kept by production number, and the other record fields
  // are tied to zero. tags count modulo 16: the
  // completion ring has at most four slots, so at most four records are
  // between the merge and their write response (a_reserved_count), and a
  // lost, repeated or reordered record still carries a wrong tag
  localparam int TAG_W = 4;
  localparam int WINDOW = 8;
  localparam logic [3:0] CLASS_STATUS[3] = '{`FSL_STATUS_LATE, `FSL_STATUS_BUS_ERROR, `FSL_STATUS_DONE};

  logic [15:0] made_count;
  logic [15:0] dec_made_count;
  logic [15:0] enc_made_count;
  logic [SOURCES-1:0] all_valid;
  logic [SOURCES*`FSL_STATUS_W-1:0] all_status;
  logic [SOURCES*16-1:0] src_number;
  logic [SOURCES*16-1:0] src_tag;
  logic [SOURCES*2-1:0] src_engine;
  logic [4:0] made_now;
  logic [4:0] dec_made_now;
  logic [1:0] pick[3];
  logic [SLOTS-1:0] slot_valid;

  // encode job picked by enc_mark at its pop, and its record once made
  logic [1:0] marked_state;
  logic [1:0] marked_class;
  logic marked_made;
  logic [15:0] marked_index;

  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_OPEN = 2'd1;

  wire mark_opening = ENC_RULE && marked_state == MARK_NONE && enc_queue_pop && enc_mark;

  // encoder stand-in slots: class, the slots of earlier jobs, a job popped
  // after the marked one, the marked job
  logic [SLOTS-1:0] slot_older[SLOTS];
  logic [SLOTS-1:0] slot_after;
  logic [SLOTS-1:0] slot_marked;
  logic [1:0] slot_class[SLOTS];

  always_comb begin
    made_now = '0;
    for (int s = 0; s < SOURCES; s++) begin
      all_valid[s] = (s < DEC_SOURCES) ? src_valid[s] : enc_src_valid[s-DEC_SOURCES];
      src_number[16*s+:16] = made_count + 16'(made_now);
      src_tag[16*s+:16] = 16'(src_number[16*s+:TAG_W]);
      src_engine[2*s+:2] = (s == 0 || s >= DEC_SOURCES) ? 2'd0 : 2'(s - 1);
      all_status[4*s+:4] = (s < DEC_SOURCES) ? 4'd0 : CLASS_STATUS[s-DEC_SOURCES];
      made_now = made_now + 5'(all_valid[s]);
    end
    dec_made_now = '0;
    for (int s = 0; s < DEC_SOURCES; s++) dec_made_now = dec_made_now + 5'(src_valid[s]);
    for (int t = 0; t < 3; t++) pick[t] = enc_pick[2*t+:2];
  end

  fsl_sched_record #(
      .ENGINES(ENGINES),
      .ENC_SOURCES(ENC_SOURCES)
  ) u_record (
      .clk(clk),
      .rst(rst),
      .src_valid(all_valid),
      .src_status(all_status),
      .src_crc_ok('0),
      .src_rnti_index('0),
      .src_engine(src_engine),
      .src_tag(src_tag),
      .src_metric('0),
      .src_tick_slot('0),
      .src_predicted('0),
      .src_observed('0),
      .src_done_slot('0),
      .src_start_offset('0),
      .src_payload('0),
      .src_hold('0),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .rec_hold()
  );

  logic shadow_kind[WINDOW];
  logic shadow_after[WINDOW];
  logic shadow_marked[WINDOW];
  logic [1:0] shadow_class[WINDOW];

  always_ff @(posedge clk) begin
    if (mark_opening) begin
      for (int i = 0; i < WINDOW; i++) shadow_after[i] <= 1'b0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (all_valid[s]) begin
        shadow_kind[3'(src_number[16*s+:16])] <= s >= DEC_SOURCES;
        shadow_class[3'(src_number[16*s+:16])] <= 2'(s - DEC_SOURCES);
        shadow_after[3'(src_number[16*s+:16])] <= s >= DEC_SOURCES && ENC_RULE && marked_state == MARK_OPEN &&
            slot_after[pick[s-DEC_SOURCES]];
        shadow_marked[3'(src_number[16*s+:16])] <= s >= DEC_SOURCES && ENC_RULE && marked_state == MARK_OPEN &&
            slot_marked[pick[s-DEC_SOURCES]];
      end
    end
  end

  // register master: the write channel holds its request until taken, ring
  // sizes stay small. every other ring register is free to firmware at any
  // time, and the block decides which writes it takes
  always_ff @(posedge clk) begin
    if (started && !$past(rst)) begin
      if ($past(s_axil_awvalid && !s_axil_awready)) begin
        assume (s_axil_awvalid && s_axil_awaddr == $past(s_axil_awaddr));
      end
      if ($past(s_axil_wvalid && !s_axil_wready)) begin
        assume (s_axil_wvalid && s_axil_wdata == $past(s_axil_wdata) &&
                s_axil_wstrb == $past(s_axil_wstrb));
      end
    end
  end

  // address and data are taken separately, so the size bound is put on the
  // write that the slave performs from its holding registers
  wire [9:0] write_word = u_regs.write_word;

  always_comb begin
    if (!started) assume (rst);
    if (u_regs.write_cycle && (write_word == 10'h012 || write_word == 10'h01a ||
                               write_word == 10'h022)) begin
      assume (u_regs.write_data[3:0] <= 4'(SIZE_MAX));
    end
  end

  // write bursts: the response comes after the address and all four beats
  logic [3:0] aw_count;
  logic [3:0] w_done_count;
  logic [1:0] write_beat;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  // the writer takes a response on the cycle after its handshake
  logic b_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= '0;
      w_done_count <= '0;
      write_beat <= '0;
      b_taken <= 1'b0;
    end else begin
      b_taken <= b_take;
      aw_count <= aw_count + 4'(aw_take) - 4'(b_take);
      w_done_count <= w_done_count + 4'(w_take && write_beat == 2'd3) - 4'(b_take);
      if (w_take) write_beat <= write_beat + 2'd1;
    end
  end

  always_comb begin
    if (m_axi_bvalid) assume (aw_count != 4'd0 && w_done_count != 4'd0);
  end

  // decode job layer: a pop takes a delivered descriptor from the queue, and
  // every record finishes a popped job
  logic [15:0] delivered_count;
  logic [15:0] popped_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      delivered_count <= '0;
      popped_count <= '0;
      made_count <= '0;
      dec_made_count <= '0;
    end else begin
      delivered_count <= delivered_count + 16'(dec_desc_valid);
      popped_count <= popped_count + 16'(dec_queue_pop);
      made_count <= made_count + 16'(made_now);
      dec_made_count <= dec_made_count + 16'(dec_made_now);
    end
  end

  always_comb begin
    if (dec_queue_pop) assume (popped_count != delivered_count);
    assume (16'(dec_made_now) <= popped_count - dec_made_count);
  end

  wire [57:0] cpl_mask = (58'd1 << cpl_size) - 58'd1;

  // records whose first beat is written, and records whose response the writer
  // has taken
  logic [15:0] written_count;
  logic [15:0] answered_count;

  wire w_first = w_take && write_beat == 2'd0;
  wire w_encode = m_axi_wdata[`FSL_STATUS_W];
  wire [15:0] slot_index = cpl_prod + 16'(aw_count) + 16'(b_taken);
  wire [15:0] slot_ahead = slot_index - cpl_cons;
  wire [63:0] slot_address = {cpl_base + (58'(slot_index) & cpl_mask), 6'd0};
  wire answered_kind = shadow_kind[3'(answered_count)];

  always_ff @(posedge clk) begin
    if (rst) begin
      written_count <= '0;
      answered_count <= '0;
    end else begin
      if (w_first) written_count <= written_count + 16'd1;
      answered_count <= answered_count + 16'(b_taken);
    end
  end

  // encoder stand-in: a pop takes a delivered encode descriptor and gives the
  // job a class and a free slot, and each slot knows which slots hold earlier
  // jobs. the record of a job leaves its slot in any order that the
  // specification allows: a record of class c may pass the record of an
  // earlier job only if that job's class is later than c (refusal, then
  // BUS_ERROR, then DONE)
  logic [15:0] enc_delivered_count;
  logic [15:0] enc_popped_count;
  logic [1:0] free_slot;
  logic enc_pick_legal;


  always_comb begin
    free_slot = '0;
    for (int u = SLOTS - 1; u >= 0; u--) if (!slot_valid[u]) free_slot = 2'(u);
    enc_pick_legal = 1'b1;
    for (int t = 0; t < 3; t++) begin
      if (enc_src_valid[t]) begin
        enc_pick_legal &= slot_valid[pick[t]] && slot_class[pick[t]] == 2'(t);
        for (int u = 0; u < SLOTS; u++) begin
          if (slot_valid[u] && 2'(u) != pick[t] && slot_older[u][pick[t]]) begin
            enc_pick_legal &= slot_class[u] > 2'(t) ||
                (enc_src_valid[slot_class[u]] && pick[slot_class[u]] == 2'(u));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      enc_delivered_count <= '0;
      enc_popped_count <= '0;
      enc_made_count <= '0;
      slot_valid <= '0;
    end else begin
      enc_delivered_count <= enc_delivered_count + 16'(enc_desc_valid);
      enc_popped_count <= enc_popped_count + 16'(enc_queue_pop);
      enc_made_count <= enc_made_count + 16'(made_now - dec_made_now);
      for (int t = 0; t < 3; t++) if (enc_src_valid[t]) slot_valid[pick[t]] <= 1'b0;
      if (mark_opening) begin
        slot_after <= '0;
        slot_marked <= '0;
      end
      if (ENC_RULE && enc_queue_pop) begin
        slot_valid[free_slot] <= 1'b1;
        slot_class[free_slot] <= enc_pop_class;
        slot_after[free_slot] <= marked_state == MARK_OPEN;
        slot_marked[free_slot] <= mark_opening;
        for (int u = 0; u < SLOTS; u++) begin
          slot_older[u][free_slot] <= slot_valid[u] && 2'(u) != free_slot;
          slot_older[free_slot][u] <= 1'b0;
        end
      end
    end
  end

  // without the order rule, the stand-in gives each popped job one record of
  // any class, like the decode job layer
  always_comb begin
    if (!ENCODER) assume (!enc_queue_pop && enc_src_valid == 3'd0);
    if (!ENC_RULE) begin
      if (enc_queue_pop) assume (enc_popped_count != enc_delivered_count);
      assume (16'(made_now - dec_made_now) <= enc_popped_count - enc_made_count);
    end else if (enc_queue_pop) begin
      assume (enc_popped_count != enc_delivered_count && enc_pop_class <= 2'd2 &&
              !slot_valid[free_slot]);
    end
    if (ENC_RULE) assume (enc_pick_legal);
  end

  // checks on the completion side: records reach memory in production order,
  // each once and with the kind and class they were made with, at consecutive
  // slots from the producer index, never over a record that firmware has not
  // consumed, and each write response returns the result credit of its
  // record's ring
  logic write_ok;

  always_comb write_ok = stored_ok(416'(m_axi_wdata), written_count);

  a_record_order : assert property (@(posedge clk) !checking || !w_first || write_ok);
  a_record_made : assert property (@(posedge clk)
      !checking || !w_first || written_count != made_count);
  a_record_slot : assert property (@(posedge clk)
      !checking || !aw_take || m_axi_awaddr == slot_address);
  a_record_room : assert property (@(posedge clk)
      !checking || !aw_take || 17'(slot_ahead) < (17'd1 << cpl_size));
  a_credit_return : assert property (@(posedge clk)
      !checking || (enc_result_return == (b_taken && answered_kind) &&
                    dec_result_return == (b_taken && !answered_kind)));

  // encode records follow the rule on the job picked by enc_mark at its pop: no
  // later job's record of the same or a later class is written before it, and
  // its record carries its own class. as the mark is free, this covers every
  // pair of encode jobs. the mark is released when its record is written
  wire write_after = shadow_after[3'(written_count)];
  wire write_marked_record = shadow_marked[3'(written_count)];
  wire [1:0] write_class = shadow_class[3'(written_count)];
  wire write_marked = w_first && marked_state == MARK_OPEN && marked_made && written_count == marked_index;
  logic marked_made_now;
  logic [15:0] marked_index_now;

  always_comb begin
    marked_made_now = 1'b0;
    marked_index_now = marked_index;
    for (int t = 0; t < 3; t++) begin
      if (ENCODER && enc_src_valid[t] && slot_marked[pick[t]]) begin
        marked_made_now = 1'b1;
        marked_index_now = src_number[16*(DEC_SOURCES+t)+:16];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      marked_state <= MARK_NONE;
      marked_made <= 1'b0;
    end else begin
      if (mark_opening) begin
        marked_state <= MARK_OPEN;
        marked_class <= enc_pop_class;
      end
      if (marked_state == MARK_OPEN && !marked_made && marked_made_now) begin
        marked_made <= 1'b1;
        marked_index <= marked_index_now;
      end
      if (write_marked || !ENC_RULE) begin
        marked_state <= MARK_NONE;
        marked_made <= 1'b0;
      end
    end
  end

  a_enc_rule : assert property (@(posedge clk)
      !checking || !(w_first && w_encode && marked_state == MARK_OPEN && write_after &&
                     write_class >= marked_class));
  a_enc_once : assert property (@(posedge clk)
      !checking || !(w_first && w_encode && marked_state == MARK_OPEN && write_marked_record) ||
      (write_marked && write_class == marked_class));

  // every stage of the record path holds its records at their production
  // numbers, oldest first: the write data buffer, the writer's data and
  // address stages, the result queue (output buffer, RAM read in flight, RAM),
  // the staging register, the merge's output register and its buffer
  wire data_staged = `FSL_RING_WRITER.data_staged_reg;
  wire [1:0] writer_beat = `FSL_RING_WRITER.beat_reg;
  wire [1:0] data_valid = `FSL_RING_WRITER.u_data.valid_reg;
  wire data_read = `FSL_RING_WRITER.u_data.read_ptr_reg;
  wire data_write = `FSL_RING_WRITER.u_data.write_ptr_reg;
  wire [1:0] data_held = 2'(data_valid[0]) + 2'(data_valid[1]);
  wire [128:0] data_words[2];
  wire address_staged = `FSL_RING_WRITER.address_staged_reg;
  wire address_done = `FSL_RING_WRITER.address_done_reg;
  wire record_address_valid = `FSL_RING_WRITER.address_valid_reg;
  wire [2:0] writer_pending = `FSL_RING_WRITER.pending_reg;
  wire [1:0] kind_head = `FSL_RING_WRITER.kind_head_reg;
  wire [3:0] writer_kinds = `FSL_RING_WRITER.kind_reg;
  wire staged_valid = `FSL_RING_WRITER.staged_valid_reg;
  wire [4:0] queue_count = `FSL_RING_WRITER.u_queue.count_reg;
  wire [1:0] buffer_count = `FSL_RING_WRITER.u_queue.g_ram.buffer_count_reg;
  wire buffer_read = `FSL_RING_WRITER.u_queue.g_ram.buffer_read_ptr_reg;
  wire in_flight = `FSL_RING_WRITER.u_queue.g_ram.in_flight_reg;
  wire [4:0] ram_count = `FSL_RING_WRITER.u_queue.g_ram.ram_count_reg;
  wire [3:0] ram_read = `FSL_RING_WRITER.u_queue.g_ram.ram_read_ptr_reg;
  wire [4:0] merge_held = u_record.write_ptr_reg - u_record.read_ptr_reg;
  wire [3:0] merge_read = u_record.read_ptr_reg[3:0];
  wire [415:0] buffer_words[2];
  wire [415:0] ram_words[16];
  wire [390:0] merge_entries[16];

  assign data_words[0] = `FSL_RING_WRITER.u_data.entry_reg[0];
  assign data_words[1] = `FSL_RING_WRITER.u_data.entry_reg[1];
  assign buffer_words[0] = `FSL_RING_WRITER.u_queue.g_ram.buffer_reg[0];
  assign buffer_words[1] = `FSL_RING_WRITER.u_queue.g_ram.buffer_reg[1];

  for (genvar i = 0; i < 16; i++) begin : g_words
    assign ram_words[i] = `FSL_RING_WRITER.u_queue.g_ram.u_ram.g_flops.memory[i];
    if (MERGE_BANKS == 4) begin : g_four
      assign merge_entries[i] = u_record.g_bank[i%4].entry_reg[i/4];
    end else begin : g_eight
      assign merge_entries[i] = u_record.g_bank[i%8].entry_reg[i/8];
    end
  end

  // the write data buffer holds the beats that follow the last one written, so
  // a held first beat is at its head when write_beat is 0 and behind it when
  // write_beat is 3. the data stage's record is the last one whose first beat
  // was pushed
  wire head_first = data_held != 2'd0 && write_beat == 2'd0;
  wire next_first = data_held == 2'd2 && write_beat == 2'd3;
  wire [15:0] address_index = written_count + 16'(head_first) + 16'(next_first);
  wire [15:0] queue_index = address_index + 16'(address_staged);
  wire [15:0] staged_index = queue_index + 16'(queue_count);
  wire [15:0] output_index = staged_index + 16'(staged_valid);
  wire [15:0] merge_index = output_index + 16'(rec_valid);

  // a record as the writer stores it and as the merge stores it, against the
  // kind, job and class kept for its production number
  function automatic logic record_ok(input logic [15:0] tag, input logic kind, input logic [3:0] status,
                                     input logic [15:0] index);
    return tag == 16'(index[TAG_W-1:0]) && kind == shadow_kind[3'(index)] &&
        status == (kind ? CLASS_STATUS[shadow_class[3'(index)]] : 4'd0);
  endfunction

  function automatic logic stored_ok(input logic [415:0] data, input logic [15:0] index);
    return record_ok(data[31:16], data[4], data[3:0], index);
  endfunction

  function automatic logic fields_ok(input logic [390:0] data, input logic [15:0] index);
    return record_ok(data[379:364], data[385], data[389:386], index);
  endfunction

  a_writer_stages : assert property (@(posedge clk)
      !INVARIANTS || !checking || (writer_beat == 2'(write_beat + data_held) &&
                    data_staged == (writer_beat != 2'd0) && data_held <= 2'd2 &&
                    (data_valid == 2'b00 || data_valid[data_read]) &&
                    data_write == (data_read ^ data_valid[0] ^ data_valid[1]) &&
                    (!address_done || address_staged) &&
                    (!record_address_valid || (address_staged && !address_done)) &&
                    `FSL_RING_WRITER.response_valid_reg == b_taken &&
                    writer_pending == 3'(aw_count) + 3'(record_address_valid) + 3'(b_taken) &&
                    aw_count == w_done_count + 4'(write_beat != 2'd0) + 4'(head_first) +
                        4'(next_first) + 4'(address_staged && address_done) &&
                    2'(`FSL_RING_WRITER.kind_tail_reg - kind_head) == 2'(writer_pending) &&
                    writer_pending <= 3'd4 && aw_count <= 4'd4 && w_done_count <= aw_count &&
                    (!record_address_valid || m_axi_awaddr == slot_address)));
  // while the writer may start an address, its address pipeline holds the
  // address of the next completion slot
  wire writer_ready = address_staged && !address_done && !record_address_valid && cpl_enable &&
      `FSL_RING_WRITER.spacing_reg == 2'b00 && writer_pending != 3'd4;
  wire [15:0] writer_index = cpl_prod + 16'(writer_pending);

  a_writer_ready : assert property (@(posedge clk)
      !INVARIANTS || !checking || !writer_ready ||
      {`FSL_RING_WRITER.address_reg, 6'd0} == {cpl_base + (58'(writer_index) & cpl_mask), 6'd0});
  a_queue_counts : assert property (@(posedge clk)
      !INVARIANTS || !checking || (queue_count == 5'(buffer_count) + 5'(in_flight) + ram_count &&
                    queue_count <= 5'd8 && ram_count <= 5'd16 && buffer_count <= 2'd2 &&
                    `FSL_RING_WRITER.u_queue.full_reg == queue_count[4] &&
                    5'(buffer_count) + 5'(in_flight) <= 5'd2 &&
                    (ram_count == '0 || 5'(buffer_count) + 5'(in_flight) == 5'd2) &&
                    `FSL_RING_WRITER.u_queue.g_ram.buffer_write_ptr_reg == (buffer_read ^ buffer_count[0]) &&
                    4'(`FSL_RING_WRITER.u_queue.g_ram.ram_write_ptr_reg - ram_read) == 4'(ram_count)));
  a_record_counts : assert property (@(posedge clk)
      !INVARIANTS || !checking || (made_count == merge_index + 16'(merge_held) && merge_held <= 5'd8 &&
                    16'(written_count - answered_count) == 16'(w_done_count) +
                        16'(write_beat != 2'd0) + 16'(b_taken)));

  logic records_ok;

  always_comb begin
    records_ok = 1'b1;
    if (head_first) records_ok &= stored_ok(416'(data_words[data_read][127:0]), written_count);
    if (next_first) records_ok &= stored_ok(416'(data_words[!data_read][127:0]), written_count);
    if (address_staged) records_ok &= stored_ok(`FSL_RING_WRITER.address_record_reg, address_index);
    if (buffer_count != 2'd0) records_ok &= stored_ok(buffer_words[buffer_read], queue_index);
    if (buffer_count == 2'd2) records_ok &= stored_ok(buffer_words[!buffer_read], queue_index + 16'd1);
    if (in_flight) begin
      records_ok &= stored_ok(`FSL_RING_WRITER.u_queue.g_ram.u_ram.g_flops.rdata_reg,
                              queue_index + 16'(buffer_count));
    end
    for (int e = 0; e < 16; e++) begin
      logic [3:0] ram_place;
      logic [3:0] merge_place;

      ram_place = 4'(4'(e) - ram_read);
      merge_place = 4'(4'(e) - merge_read);
      if (5'(ram_place) < ram_count) begin
        records_ok &= stored_ok(ram_words[e], queue_index + 16'(buffer_count) + 16'(in_flight) +
                                16'(ram_place));
      end
      if (5'(merge_place) < merge_held) begin
        records_ok &= fields_ok(merge_entries[e], merge_index + 16'(merge_place));
      end
    end
    if (staged_valid) records_ok &= stored_ok(`FSL_RING_WRITER.staged_data_reg, staged_index);
    if (rec_valid) records_ok &= stored_ok({rec_data[447:256], rec_data[223:0]}, output_index);
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < writer_pending) begin
        records_ok &= writer_kinds[2'(kind_head + 2'(i))] == shadow_kind[3'(answered_count + 16'(i))];
      end
    end
  end

  a_records_held : assert property (@(posedge clk) !INVARIANTS || !checking || records_ok);

  // completion slots: the credit unit's reserved count is every read issued
  // and every delivered job whose record is unanswered, and these fit in the
  // ring with the records that firmware has not consumed
  wire [15:0] delivered_all = delivered_count + enc_delivered_count;
  wire [15:0] reserved = 16'(dec_issued) + 16'(enc_issued) + 16'(delivered_all - answered_count);
  wire [15:0] unconsumed = cpl_prod - cpl_cons;

  a_reserved_count : assert property (@(posedge clk)
      !INVARIANTS || !checking || (u_regs.u_credit.cpl_pending_reg == 9'(reserved) &&
                    made_count == dec_made_count + enc_made_count &&
                    16'(delivered_count - popped_count) <= reserved &&
                    16'(popped_count - dec_made_count) <= reserved &&
                    16'(enc_delivered_count - enc_popped_count) <= reserved &&
                    16'(enc_popped_count - enc_made_count) <= reserved &&
                    16'(made_count - answered_count) <= reserved &&
                    16'(made_count - written_count) <= 16'(made_count - answered_count) &&
                    dec_size <= 4'(SIZE_MAX) && enc_size <= 4'(SIZE_MAX) && cpl_size <= 4'(SIZE_MAX) &&
                    (reserved == '0 || 17'(unconsumed) + 17'(reserved) <= (17'd1 << cpl_size))));

  // the encoder stand-in's slots hold the popped jobs without a record in a
  // strict age order, and the marked job is in a slot until its record is
  // made, then in flight at its production number until written. while it
  // waits in its slot, exactly the younger slots are marked as later
  logic slots_ok;
  logic [2:0] slots_used;

  always_comb begin
    slots_ok = 1'b1;
    slots_used = '0;
    for (int u = 0; u < SLOTS; u++) begin
      if (slot_valid[u]) begin
        slots_used = slots_used + 3'd1;
        slots_ok &= slot_class[u] <= 2'd2;
        for (int v = 0; v < SLOTS; v++) begin
          if (v != u && slot_valid[v]) begin
            slots_ok &= slot_older[u][v] != slot_older[v][u];
            for (int w = 0; w < SLOTS; w++) begin
              if (w != u && w != v && slot_valid[w] && slot_older[u][v] && slot_older[v][w]) begin
                slots_ok &= slot_older[u][w];
              end
            end
          end
        end
      end
    end
    if (ENC_RULE) slots_ok &= 16'(slots_used) == 16'(enc_popped_count - enc_made_count);
    if (marked_state == MARK_NONE) slots_ok &= !marked_made;
    if (marked_state == MARK_NONE || marked_made) begin
      for (int u = 0; u < SLOTS; u++) slots_ok &= !(slot_valid[u] && slot_marked[u]);
    end
    if (marked_state == MARK_OPEN && !marked_made) begin
      logic [2:0] found;
      found = '0;
      for (int u = 0; u < SLOTS; u++) begin
        if (slot_valid[u] && slot_marked[u]) begin
          found = found + 3'd1;
          slots_ok &= slot_class[u] == marked_class && !slot_after[u];
          for (int v = 0; v < SLOTS; v++) begin
            if (v != u && slot_valid[v]) slots_ok &= slot_after[v] == slot_older[u][v];
          end
        end
      end
      slots_ok &= found == 3'd1;
    end
    if (marked_state == MARK_OPEN && marked_made) begin
      slots_ok &= 16'(marked_index - written_count) < 16'(made_count - written_count) &&
          shadow_kind[3'(marked_index)] && shadow_marked[3'(marked_index)] && !shadow_after[3'(marked_index)] &&
          shadow_class[3'(marked_index)] == marked_class;
    end
    slots_ok &= marked_state <= MARK_OPEN;
    for (int i = 0; i < WINDOW; i++) begin
      logic [15:0] kept;

      kept = answered_count + 16'(i);
      if (16'(i) < 16'(made_count - answered_count) && shadow_kind[3'(kept)]) begin
        slots_ok &= ENCODER && shadow_class[3'(kept)] <= 2'd2;
      end
    end
    for (int i = 0; i < WINDOW; i++) begin
      logic [15:0] index;
      index = written_count + 16'(i);
      if (ENC_RULE && 16'(i) < 16'(made_count - written_count) && shadow_kind[3'(index)]) begin
        if (marked_state != MARK_OPEN) slots_ok &= !shadow_marked[3'(index)];
        if (marked_state == MARK_OPEN && shadow_marked[3'(index)]) begin
          slots_ok &= marked_made && marked_index == index;
        end
        if (marked_state == MARK_OPEN && shadow_after[3'(index)] && shadow_class[3'(index)] >= marked_class) begin
          slots_ok &= marked_made && 16'(marked_index - written_count) < 16'(i);
        end
      end
    end
  end

  a_encoder_slots : assert property (@(posedge clk) !INVARIANTS || !checking || slots_ok);
