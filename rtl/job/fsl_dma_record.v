`include "fsl_defs.vh"

module fsl_dma_record #(
    parameter QUEUE_DEPTH = 128,
    parameter WRITES      = 4
) (
    input wire clk,
    input wire rst,

    output reg [63:0] m_axi_awaddr,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    input wire cpl_enable,
    input wire [57:0] cpl_base,
    input wire [3:0] cpl_size,
    input wire [14:0] cpl_prod,

    input wire rec_valid,
    // bytes 0x1c to 0x1f and 0x38 to 0x3f of a record are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [511:0] rec_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire cpl_prod_advance,
    output wire dec_result_return,
    output wire enc_result_return,
    output wire record_write_error,
    output wire cpl_busy
);

  localparam STORE_W = 416;
  localparam BEAT_W = 128;
  localparam KIND_BIT = `FSL_REC_KIND_BIT;
  localparam COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam WRITE_W = $clog2(WRITES + 1);
  localparam PTR_W = $clog2(WRITES);
  localparam [WRITE_W-1:0] WRITE_MAX = WRITES;

  // result queue, bytes 0x00 to 0x1b and 0x20 to 0x37 of each record
  wire queue_valid;
  wire [STORE_W-1:0] queue_data;
  wire queue_pop;

  // The result credits keep the queue from filling, so its ready and count are only
  // watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STORE_W-1:0] queue_next_unused;

  // The record is registered before the queue, whose store is a register-file macro, so
  // that no input port drives the macro directly and its hold time does not depend on
  // the wires outside.
  reg staged_valid_reg;
  reg [STORE_W-1:0] staged_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      staged_valid_reg <= 1'b0;
    end else begin
      staged_valid_reg <= rec_valid;
    end
    if (rec_valid) begin
      staged_data_reg <= {rec_data[447:256], rec_data[223:0]};
    end
  end

  fsl_fifo #(
      .WIDTH(STORE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(staged_valid_reg),
      .s_ready(queue_ready),
      .s_data(staged_data_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data),
      .m_data_next(queue_next_unused),
      .count(queue_count)
  );

  // next completion slot and its address, two cycles behind the producer index
  reg [WRITE_W-1:0] pending_reg;
  reg [14:0] slot_reg;
  reg [42:0] base_high_plus_reg;
  reg [57:0] address_reg;

  wire [14:0] write_index = cpl_prod + {{(15 - WRITE_W) {1'b0}}, pending_reg};
  wire [14:0] slot_mask = (15'd1 << cpl_size) - 1'b1;
  wire [15:0] low_sum = {1'b0, cpl_base[14:0]} + {1'b0, slot_reg};

  always @(posedge clk) begin
    slot_reg <= write_index & slot_mask;
    base_high_plus_reg <= cpl_base[57:15] + 1'b1;
    address_reg <= {low_sum[15] ? base_high_plus_reg : cpl_base[57:15], low_sum[14:0]};
  end

  // Two records are in flight: one waits for its address handshake while the one
  // before it passes its beats to the write data buffer. Addresses start at most one
  // every three cycles, which covers the address pipeline.
  reg address_staged_reg;
  reg address_valid_reg;
  reg address_done_reg;
  reg [STORE_W-1:0] address_record_reg;
  reg [1:0] spacing_reg;
  reg data_staged_reg;
  reg [STORE_W-BEAT_W-1:0] data_record_reg;
  reg [1:0] beat_reg;
  wire beat_room;

  // the first beat goes out on the hand-over cycle, so a record is handed over
  // only when the buffer has room for it
  wire address_fire = m_axi_awvalid && m_axi_awready;
  wire address_start = address_staged_reg && !address_done_reg && !address_valid_reg
      && cpl_enable && (spacing_reg == 2'b00) && (pending_reg != WRITE_MAX);
  wire hand_over = address_staged_reg && address_done_reg && !data_staged_reg && beat_room;
  wire beat_push = hand_over || (data_staged_reg && beat_room);
  wire last_push = data_staged_reg && beat_room && (beat_reg == 2'd3);

  assign queue_pop = queue_valid && (!address_staged_reg || hand_over);

  always @(posedge clk) begin
    if (queue_pop) begin
      address_record_reg <= queue_data;
    end
    if (hand_over) begin
      data_record_reg <= address_record_reg[STORE_W-1:BEAT_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      address_staged_reg <= 1'b0;
      address_valid_reg <= 1'b0;
      address_done_reg <= 1'b0;
      spacing_reg <= 2'b00;
      data_staged_reg <= 1'b0;
      beat_reg <= 2'd0;
      m_axi_awaddr <= 64'd0;
    end else begin
      if (queue_pop) begin
        address_staged_reg <= 1'b1;
      end else if (hand_over) begin
        address_staged_reg <= 1'b0;
      end
      if (address_start) begin
        address_valid_reg <= 1'b1;
        m_axi_awaddr <= {address_reg, 6'd0};
        spacing_reg <= 2'b11;
      end else begin
        if (m_axi_awready) begin
          address_valid_reg <= 1'b0;
        end
        spacing_reg <= {1'b0, spacing_reg[1]};
      end
      if (address_fire) begin
        address_done_reg <= 1'b1;
      end else if (hand_over) begin
        address_done_reg <= 1'b0;
      end
      if (hand_over) begin
        data_staged_reg <= 1'b1;
      end else if (last_push) begin
        data_staged_reg <= 1'b0;
      end
      if (beat_push) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // data beats, only for a record whose address handshake is done
  reg [BEAT_W-1:0] beat_data;

  always @* begin
    case (beat_reg)
      2'd0: beat_data = address_record_reg[BEAT_W-1:0];
      2'd1: beat_data = {32'd0, data_record_reg[95:0]};
      2'd2: beat_data = data_record_reg[223:96];
      default: beat_data = {64'd0, data_record_reg[287:224]};
    endcase
  end

  // write data buffer
  wire data_out_valid;

  fsl_dma_slice #(
      .WIDTH(BEAT_W + 1)
  ) u_data (
      .clk(clk),
      .rst(rst),
      .s_valid(beat_push),
      .s_ready(beat_room),
      .s_data({beat_reg == 2'd3, beat_data}),
      .m_valid(data_out_valid),
      .m_ready(m_axi_wready),
      .m_data({m_axi_wlast, m_axi_wdata})
  );

  // valid outputs are forced low while rst is high
  assign m_axi_awvalid = address_valid_reg && !rst;
  assign m_axi_wvalid  = data_out_valid && !rst;

  // response register, so that the B channel drives flops only
  reg response_valid_reg;
  reg response_error_reg;

  assign m_axi_bready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      response_valid_reg <= 1'b0;
    end else begin
      response_valid_reg <= m_axi_bvalid;
    end
    response_error_reg <= (m_axi_bresp != 2'b00);
  end

  // responses in address order
  reg [WRITES-1:0] kind_reg;
  reg [PTR_W-1:0] kind_head_reg;
  reg [PTR_W-1:0] kind_tail_reg;

  wire response = response_valid_reg && (pending_reg != {WRITE_W{1'b0}});
  wire response_kind = kind_reg[kind_head_reg];

  always @(posedge clk) begin
    if (rst) begin
      pending_reg   <= {WRITE_W{1'b0}};
      kind_head_reg <= {PTR_W{1'b0}};
      kind_tail_reg <= {PTR_W{1'b0}};
    end else begin
      if (address_start) begin
        kind_reg[kind_tail_reg] <= address_record_reg[KIND_BIT];
        kind_tail_reg <= kind_tail_reg + 1'b1;
      end
      if (response) begin
        kind_head_reg <= kind_head_reg + 1'b1;
      end
      pending_reg <= pending_reg + {{(WRITE_W - 1) {1'b0}}, address_start}
          - {{(WRITE_W - 1) {1'b0}}, response};
    end
  end

  assign cpl_prod_advance = response;
  assign dec_result_return = response && !response_kind;
  assign enc_result_return = response && response_kind;
  assign record_write_error = response && response_error_reg;
  assign cpl_busy = staged_valid_reg || queue_valid || address_staged_reg || data_staged_reg
      || (pending_reg != {WRITE_W{1'b0}});

endmodule
