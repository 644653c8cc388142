module fsl_llr_buf #(
    parameter BUFFER_LLRS = 16384,
    parameter OFFSET_W    = $clog2(BUFFER_LLRS)
) (
    input wire clk,
    input wire rst,

    input wire [95:0] s_axis_llr_tdata,
    input wire [15:0] s_axis_llr_tuser,
    input wire s_axis_llr_tlast,
    input wire s_axis_llr_tvalid,
    output wire s_axis_llr_tready,

    input wire llr_rd_en,
    input wire llr_rd_buffer,
    input wire [OFFSET_W-1:0] llr_rd_addr,
    output wire [95:0] llr_rd_data,

    input wire [15:0] occ_query_seq,
    output wire occ_query_held,
    output wire occ_query_buffer,
    output wire occ_query_complete,
    output wire occ_query_bad,
    output wire [OFFSET_W:0] occ_query_length,

    output wire [15:0] occ_need_seq0,
    output wire [15:0] occ_need_seq1,
    output wire [15:0] occ_need_seq2,
    input  wire [ 2:0] occ_need,

    input wire occ_release_valid,
    input wire [15:0] occ_release_seq,
    input wire fw_release_valid,
    input wire [15:0] fw_release_seq,

    output wire [15:0] occ_watermark,
    output wire occ_watermark_valid,
    output wire [31:0] occ_drops,
    output wire [7:0] occ_status,
    output wire [31:0] occ_seq,
    output reg llr_overflow
);

  localparam BEATS = BUFFER_LLRS / 16;
  localparam BEAT_W = $clog2(BEATS);
  localparam [BEAT_W:0] BEATS_FULL = 1 << BEAT_W;

  integer b;

  // serial order on sequence numbers: q is at or below w when w - q is below half the space
  function automatic at_or_below;
    input [15:0] q;
    input [15:0] w;
    reg [15:0] distance;
    begin
      distance = w - q;
      at_or_below = (distance < 16'h8000);
    end
  endfunction

  // buffer state
  reg [1:0] held_reg;
  reg [1:0] draining_reg;
  reg [1:0] complete_reg;
  reg [1:0] bad_reg;
  reg [31:0] seq_reg;
  reg [2*BEAT_W+1:0] length_reg;

  reg in_occasion_reg;
  reg stored_reg;
  reg target_reg;
  reg [15:0] watermark_reg;
  reg watermark_valid_reg;
  reg [31:0] drops_reg;

  // edge register
  // The port loads only these flops. Each accepted beat is handled on the next cycle, the
  // beat's cycle of the interface specification.
  reg port_occasion_reg;
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [15:0] beat_seq_reg;
  reg [95:0] beat_data_reg;

  // ready from registers
  // A one-beat occasion in the edge register is judged on this cycle and may take a buffer,
  // so the port then waits for two free buffers. Otherwise a second first beat could follow
  // at once with no buffer left for it.
  wire [1:0] free = ~held_reg & ~draining_reg;
  wire one_beat_waiting = beat_valid_reg && beat_last_reg && !in_occasion_reg;
  wire port_room = one_beat_waiting ? (free == 2'b11) : (free != 2'b00);

  assign s_axis_llr_tready = !rst && (port_occasion_reg || port_room);

  wire accept = s_axis_llr_tvalid && s_axis_llr_tready;

  always @(posedge clk) begin
    if (rst) begin
      port_occasion_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      if (accept) begin
        port_occasion_reg <= !s_axis_llr_tlast;
      end
      beat_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    beat_last_reg <= s_axis_llr_tlast;
    beat_seq_reg  <= s_axis_llr_tuser;
    beat_data_reg <= s_axis_llr_tdata;
  end

  // a beat is not handled in reset, whatever the edge register took on the cycle before
  wire beat = beat_valid_reg && !rst;
  wire first_beat = beat && !in_occasion_reg;
  wire next_beat = beat && in_occasion_reg;
  wire arrival_buffer = !free[0];

  // jobs that still have to load, answered by the scheduler
  assign occ_need_seq0 = seq_reg[15:0];
  assign occ_need_seq1 = seq_reg[31:16];
  assign occ_need_seq2 = beat_seq_reg;

  // first beat: duplicate, or covered with no job left to load from it
  wire duplicate = (held_reg[0] && (seq_reg[15:0] == beat_seq_reg))
      || (held_reg[1] && (seq_reg[31:16] == beat_seq_reg));
  wire covered = watermark_valid_reg && at_or_below(beat_seq_reg, watermark_reg);
  wire drop = duplicate || (covered && !occ_need[2]);
  wire store_first = first_beat && !drop;

  // release of covered buffers no job still loads from
  reg [1:0] release_now;
  reg [1:0] arriving_after;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      release_now[b] = held_reg[b] && watermark_valid_reg &&
          at_or_below(seq_reg[16*b+:16], watermark_reg) && !occ_need[b];
      arriving_after[b] = in_occasion_reg && stored_reg && (target_reg == b[0])
          && !(next_beat && beat_last_reg);
    end
  end

  // writes
  wire [BEAT_W:0] target_length = length_reg[(BEAT_W+1)*target_reg+:BEAT_W+1];
  wire target_open = held_reg[target_reg] && !bad_reg[target_reg];
  wire next_write = next_beat && stored_reg && target_open && (target_length != BEATS_FULL);
  wire next_overflow = next_beat && stored_reg && target_open && (target_length == BEATS_FULL);

  fsl_llr_buf_store #(
      .BEATS(BEATS)
  ) u_store (
      .clk(clk),
      .rst(rst),
      .write(store_first || next_write),
      .write_buffer(first_beat ? arrival_buffer : target_reg),
      .write_beat(first_beat ? {BEAT_W{1'b0}} : target_length[BEAT_W-1:0]),
      .write_data(beat_data_reg),
      .read(llr_rd_en),
      .read_buffer(llr_rd_buffer),
      .read_offset(llr_rd_addr),
      .read_data(llr_rd_data)
  );

  // intake
  always @(posedge clk) begin
    if (rst) begin
      in_occasion_reg <= 1'b0;
      stored_reg <= 1'b0;
      target_reg <= 1'b0;
    end else if (beat) begin
      in_occasion_reg <= !beat_last_reg;
      if (first_beat) begin
        stored_reg <= !drop;
        target_reg <= arrival_buffer;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= 2'b00;
      draining_reg <= 2'b00;
      complete_reg <= 2'b00;
      bad_reg <= 2'b00;
      seq_reg <= 32'd0;
      length_reg <= {(2 * BEAT_W + 2) {1'b0}};
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (release_now[b]) begin
          held_reg[b] <= 1'b0;
          draining_reg[b] <= arriving_after[b];
          complete_reg[b] <= 1'b0;
          bad_reg[b] <= 1'b0;
        end else if (store_first && (arrival_buffer == b[0])) begin
          held_reg[b] <= 1'b1;
          complete_reg[b] <= beat_last_reg;
          bad_reg[b] <= 1'b0;
          seq_reg[16*b+:16] <= beat_seq_reg;
          length_reg[(BEAT_W+1)*b+:BEAT_W+1] <= {{BEAT_W{1'b0}}, 1'b1};
        end else if (next_beat && stored_reg && (target_reg == b[0])) begin
          if (beat_last_reg) begin
            draining_reg[b] <= 1'b0;
            complete_reg[b] <= held_reg[b];
          end
          if (next_write) begin
            length_reg[(BEAT_W+1)*b+:BEAT_W+1] <= target_length + 1'b1;
          end
          if (next_overflow) begin
            bad_reg[b] <= 1'b1;
          end
        end
      end
    end
  end

  // watermark, a decision first and then a release write, each only moving forward
  reg [15:0] mark_decided;
  reg decided_valid;
  reg [15:0] mark_next;
  reg mark_valid_next;

  always @* begin
    mark_decided  = watermark_reg;
    decided_valid = watermark_valid_reg;
    if (occ_release_valid && !(watermark_valid_reg && at_or_below(
            occ_release_seq, watermark_reg
        ))) begin
      mark_decided  = occ_release_seq;
      decided_valid = 1'b1;
    end
    mark_next = mark_decided;
    mark_valid_next = decided_valid;
    if (fw_release_valid && !(decided_valid && at_or_below(fw_release_seq, mark_decided))) begin
      mark_next = fw_release_seq;
      mark_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      watermark_reg <= 16'd0;
      watermark_valid_reg <= 1'b0;
      drops_reg <= 32'd0;
      llr_overflow <= 1'b0;
    end else begin
      watermark_reg <= mark_next;
      watermark_valid_reg <= mark_valid_next;
      if (first_beat && drop) begin
        drops_reg <= drops_reg + 1'b1;
      end
      llr_overflow <= next_overflow;
    end
  end

  // lookup for load start
  wire hit0 = held_reg[0] && (seq_reg[15:0] == occ_query_seq);
  wire hit1 = held_reg[1] && (seq_reg[31:16] == occ_query_seq);
  wire [BEAT_W:0] query_beats = hit1 ? length_reg[2*BEAT_W+1:BEAT_W+1] : length_reg[BEAT_W:0];

  assign occ_query_held = hit0 || hit1;
  assign occ_query_buffer = hit1;
  assign occ_query_complete = hit1 ? complete_reg[1] : complete_reg[0];
  assign occ_query_bad = hit1 ? bad_reg[1] : bad_reg[0];
  assign occ_query_length = {query_beats, 4'd0};

  assign occ_watermark = watermark_reg;
  assign occ_watermark_valid = watermark_valid_reg;
  assign occ_drops = drops_reg;
  assign occ_status = {
    1'b0, bad_reg[1], complete_reg[1], held_reg[1], 1'b0, bad_reg[0], complete_reg[0], held_reg[0]
  };
  assign occ_seq = seq_reg;

endmodule
