`include "fsl_defs.vh"

module fsl_enc_back_stream (
    input wire clk,
    input wire rst,

    input wire transfer,
    input wire [`FSL_E_W-1:0] job_e,
    input wire job_uci,
    input wire [15:0] job_tag,
    output wire stream_ready,
    output wire stream_uci,

    output wire out_free,
    output wire word_beat,
    output wire beat_last,
    output wire last_load,
    input wire [63:0] word_data,
    input wire pack_emit,
    input wire [63:0] pack_data,

    output wire [63:0] m_axis_enc_tdata,
    output wire [15:0] m_axis_enc_tuser,
    output wire m_axis_enc_tlast,
    output wire m_axis_enc_tvalid,
    input wire m_axis_enc_tready,

    output wire last_beat
);

  localparam BEAT_W = 8;

  // beats of the job, ceil(E/64)
  wire [BEAT_W-1:0] beats_minus_one = job_e[`FSL_E_W-1:6] + {7'd0, job_e[5:0] != 6'd0} - 1'b1;

  reg [15:0] tag_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_last_reg;

  always @(posedge clk) begin
    if (transfer) begin
      tag_reg <= job_tag;
      beat_last_reg <= beats_minus_one;
    end
  end

  // output slice
  // The back end writes while the slice is not full, a test of registers only, so
  // m_axis_enc_tready loads just the read pointer and the last-beat register. The pointers
  // count 0, 1, 3, 2 so that each bit only loads or holds.
  reg [1:0] slice_write_reg;
  reg [1:0] slice_read_reg;
  reg [1:0] slice_last_reg;
  reg [63:0] slice_data0_reg;
  reg [63:0] slice_data1_reg;
  reg [15:0] slice_tag0_reg;
  reg [15:0] slice_tag1_reg;
  reg last_taken_reg;

  wire load = word_beat || pack_emit;
  wire [1:0] write_count = {slice_write_reg[1], ^slice_write_reg};
  wire [1:0] read_count = {slice_read_reg[1], ^slice_read_reg};
  wire [1:0] slice_count = write_count - read_count;
  wire write_entry = ^slice_write_reg;
  wire read_entry = ^slice_read_reg;
  wire slice_valid = (slice_count != 2'd0);
  wire unload = m_axis_enc_tvalid && m_axis_enc_tready;

  assign out_free = (slice_count != 2'd2);

  assign m_axis_enc_tvalid = slice_valid && !rst;
  assign m_axis_enc_tdata = read_entry ? slice_data1_reg : slice_data0_reg;
  assign m_axis_enc_tuser = read_entry ? slice_tag1_reg : slice_tag0_reg;
  assign m_axis_enc_tlast = slice_last_reg[read_entry];

  // the done record follows the last beat's handshake by one cycle
  assign last_beat = last_taken_reg && !rst;

  // stream stage, free once its last beat has been loaded into the output slice
  reg stream_busy_reg;
  reg stream_uci_reg;

  assign stream_ready = !stream_busy_reg || last_load;
  assign stream_uci = stream_uci_reg;
  assign word_beat = stream_busy_reg && !stream_uci_reg && out_free;
  assign beat_last = (beat_reg == beat_last_reg);

  always @(posedge clk) begin
    if (rst) begin
      stream_busy_reg <= 1'b0;
      stream_uci_reg  <= 1'b0;
    end else begin
      if (transfer) begin
        stream_busy_reg <= 1'b1;
      end else if (last_load) begin
        stream_busy_reg <= 1'b0;
      end
      if (transfer) begin
        stream_uci_reg <= job_uci;
      end
    end
  end

  // beats into the output slice
  assign last_load = load && beat_last;

  always @(posedge clk) begin
    if (rst) begin
      slice_write_reg <= 2'd0;
      slice_read_reg <= 2'd0;
      last_taken_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if (load) begin
        slice_write_reg <= {slice_write_reg[0], !slice_write_reg[1]};
      end
      if (unload) begin
        slice_read_reg <= {slice_read_reg[0], !slice_read_reg[1]};
      end
      last_taken_reg <= unload && m_axis_enc_tlast;
      if (transfer) begin
        beat_reg <= {BEAT_W{1'b0}};
      end else if (load) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      slice_last_reg[write_entry] <= beat_last;
      if (write_entry) begin
        slice_data1_reg <= word_beat ? word_data : pack_data;
        slice_tag1_reg  <= tag_reg;
      end else begin
        slice_data0_reg <= word_beat ? word_data : pack_data;
        slice_tag0_reg  <= tag_reg;
      end
    end
  end

endmodule
