`include "fsl_defs.vh"

module fsl_sched_record #(
    parameter ENGINES     = 2,
    parameter ENC_SOURCES = 3,
    parameter DEPTH       = 16,
    parameter SOURCES     = ENGINES + 1 + ENC_SOURCES
) (
    input clk,
    input rst,

    // sources in order: decode refusal, engines by index, then the encoder's own
    input [SOURCES-1:0] src_valid,
    input [SOURCES*`FSL_STATUS_W-1:0] src_status,
    input [SOURCES-1:0] src_crc_ok,
    input [SOURCES*`FSL_RNTI_IDX_W-1:0] src_rnti_index,
    input [SOURCES*2-1:0] src_engine,
    input [SOURCES*16-1:0] src_tag,
    input [SOURCES*`FSL_PM_W-1:0] src_metric,
    input [SOURCES*32-1:0] src_tick_slot,
    input [SOURCES*32-1:0] src_predicted,
    input [SOURCES*32-1:0] src_observed,
    input [SOURCES*32-1:0] src_done_slot,
    input [SOURCES*32-1:0] src_start_offset,
    input [SOURCES*`FSL_A_MAX-1:0] src_payload,
    input [SOURCES-1:0] src_hold,

    output reg rec_valid,
    output reg [511:0] rec_data,
    output reg rec_hold
);

  // Up to ENGINES + 4 records arrive on one cycle and one leaves. Sixteen entries cover
  // the encoder's jobs already past its head finishing together with a run of refusals.
  // Records of one cycle take consecutive places, so with at least as many banks as
  // sources each bank takes one write a cycle at most. A smaller DEPTH is only for unit
  // builds whose sources never hold more than DEPTH records.
  localparam PTR_W = $clog2(DEPTH);
  localparam BANK_W = (SOURCES <= 4) ? 2 : 3;
  localparam BANKS = 1 << BANK_W;
  localparam ROWS = DEPTH / BANKS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FIELDS_W = 1 + `FSL_STATUS_W + 2 + `FSL_RNTI_IDX_W + 2 + 16 + `FSL_PM_W + 32 * 5 +
      `FSL_A_MAX;

  reg [PTR_W:0] write_ptr_reg;
  reg [PTR_W:0] read_ptr_reg;
  reg [PTR_W-1:0] place[0:SOURCES-1];
  reg [PTR_W-1:0] place_row[0:SOURCES-1];
  reg [FIELDS_W-1:0] fields[0:SOURCES-1];
  reg bank_write[0:BANKS-1];
  reg [ROW_W-1:0] bank_row[0:BANKS-1];
  reg [FIELDS_W-1:0] bank_data[0:BANKS-1];
  wire [FIELDS_W-1:0] bank_head[0:BANKS-1];
  integer b;
  integer s;

  wire [PTR_W:0] held = write_ptr_reg - read_ptr_reg;
  wire [ROW_W-1:0] read_row;

  always @(*) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      fields[s] = {
        src_hold[s],
        src_status[`FSL_STATUS_W*s+:`FSL_STATUS_W],
        s > ENGINES,
        src_crc_ok[s],
        src_rnti_index[`FSL_RNTI_IDX_W*s+:`FSL_RNTI_IDX_W],
        src_engine[2*s+:2],
        src_tag[16*s+:16],
        src_metric[`FSL_PM_W*s+:`FSL_PM_W],
        src_tick_slot[32*s+:32],
        src_predicted[32*s+:32],
        src_observed[32*s+:32],
        src_done_slot[32*s+:32],
        src_start_offset[32*s+:32],
        src_payload[`FSL_A_MAX*s+:`FSL_A_MAX]
      };
    end
  end

  // several records of one cycle enter in source order
  reg [PTR_W:0] arrivals;

  always @(*) begin
    arrivals = {(PTR_W + 1) {1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      place[s] = write_ptr_reg[PTR_W-1:0] + arrivals[PTR_W-1:0];
      place_row[s] = place[s] >> BANK_W;
      arrivals = arrivals + {{PTR_W{1'b0}}, src_valid[s]};
    end
  end

  // source to bank
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_write[b] = 1'b0;
      bank_row[b]   = {ROW_W{1'b0}};
      bank_data[b]  = {FIELDS_W{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) begin
        if (src_valid[s] && (place[s][BANK_W-1:0] == b[BANK_W-1:0])) begin
          bank_write[b] = 1'b1;
          bank_row[b]   = bank_row[b] | place_row[s][ROW_W-1:0];
          bank_data[b]  = bank_data[b] | fields[s];
        end
      end
    end
  end

  genvar g;
  generate
    // more than eight sources would share a bank
    if (SOURCES > BANKS) begin : g_too_many_sources
      fsl_sched_record_sources_over_eight u_unsupported ();
    end

    // every bank needs a row
    if ((DEPTH < BANKS) || ((1 << PTR_W) != DEPTH)) begin : g_bad_depth
      fsl_sched_record_depth_unsupported u_unsupported ();
    end

    if (ROWS > 1) begin : g_rows
      assign read_row = read_ptr_reg[PTR_W-1:BANK_W];
    end else begin : g_one_row
      assign read_row = 1'b0;
    end

    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      reg [FIELDS_W-1:0] entry_reg[0:ROWS-1];

      always @(posedge clk) begin
        if (bank_write[g]) begin
          entry_reg[bank_row[g]] <= bank_data[g];
        end
      end

      assign bank_head[g] = entry_reg[read_row];
    end
  endgenerate

  // record image, byte j at [8j +: 8]
  wire [FIELDS_W-1:0] head = bank_head[read_ptr_reg[BANK_W-1:0]];
  wire head_hold;
  wire [`FSL_STATUS_W-1:0] head_status;
  wire head_kind;
  wire head_crc_ok;
  wire [`FSL_RNTI_IDX_W-1:0] head_rnti_index;
  wire [1:0] head_engine;
  wire [15:0] head_tag;
  wire [`FSL_PM_W-1:0] head_metric;
  wire [31:0] head_tick_slot;
  wire [31:0] head_predicted;
  wire [31:0] head_observed;
  wire [31:0] head_done_slot;
  wire [31:0] head_start_offset;
  wire [`FSL_A_MAX-1:0] head_payload;

  assign {head_hold, head_status, head_kind, head_crc_ok, head_rnti_index, head_engine, head_tag,
          head_metric, head_tick_slot, head_predicted, head_observed, head_done_slot,
          head_start_offset, head_payload} = head;

  wire [511:0] image = {
    64'd0,
    head_payload,
    32'd0,
    head_start_offset,
    head_done_slot,
    head_observed,
    head_predicted,
    head_tick_slot,
    20'd0,
    head_metric,
    head_tag,
    6'd0,
    head_engine,
    head_rnti_index,
    head_crc_ok,
    head_kind,
    head_status
  };

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      read_ptr_reg <= {(PTR_W + 1) {1'b0}};
      rec_valid <= 1'b0;
      rec_data <= 512'd0;
      rec_hold <= 1'b0;
    end else begin
      write_ptr_reg <= write_ptr_reg + arrivals;
      rec_valid <= (held != {(PTR_W + 1) {1'b0}});
      if (held != {(PTR_W + 1) {1'b0}}) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
        rec_data <= image;
        rec_hold <= head_hold;
      end
    end
  end

endmodule
