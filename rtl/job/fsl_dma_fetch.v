module fsl_dma_fetch #(
    parameter ENCODER     = 0,
    parameter OUTSTANDING = 8
) (
    input wire clk,
    input wire rst,

    // reads into the read address buffer, and beats from the read data register
    output wire address_valid,
    input wire address_ready,
    input wire address_empty,
    output wire [63:0] address,
    output wire [7:0] address_length,
    input wire read_valid,
    input wire read_error,
    input wire [127:0] read_data,

    input wire [1:0] ring_enable,
    input wire [1:0] ring_halted,
    input wire [2*58-1:0] ring_base,
    input wire [2*4-1:0] ring_size,
    input wire [2*16-1:0] ring_prod,
    input wire [2*16-1:0] ring_cons,
    input wire [1:0] can_reserve,

    output wire [1:0] reserve,
    output wire [1:0] discard,
    output wire [1:0] cons_advance,
    output wire [1:0] fetch_error,
    output wire [1:0] busy,

    output wire [  1:0] desc_valid,
    output wire [351:0] desc_data,

    // encoder payload reads, into space the encoder has reserved
    input wire pay_valid,
    input wire [58:0] pay_address,
    output wire pay_issue,
    output wire pay_beat,
    output wire pay_beat_error
);

  localparam COUNT_W = $clog2(OUTSTANDING + 1);
  localparam PTR_W = $clog2(OUTSTANDING);
  localparam [COUNT_W-1:0] COUNT_MAX = OUTSTANDING;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [7:0] DESC_BEATS_MINUS_ONE = 8'd3;
  localparam [7:0] ENC_DESC_BEATS_MINUS_ONE = 8'd1;
  localparam [7:0] PAY_BEATS_MINUS_ONE = 8'd1;

  integer r;

  // per ring: reads issued and not retired, and of those the ones to throw away
  reg [COUNT_W-1:0] issued_reg[0:1];
  reg [COUNT_W-1:0] doomed_reg[0:1];
  reg [COUNT_W-1:0] issued_next[0:1];
  reg [COUNT_W-1:0] doomed_next[0:1];
  reg [COUNT_W-1:0] total_reg;
  reg [COUNT_W-1:0] payload_reg;
  wire [COUNT_W-1:0] payload_next;

  // next slot and its address, two cycles behind the indices
  reg [14:0] slot_reg[0:1];
  reg [1:0] avail_reg;
  reg [57:0] address_reg[0:1];

  reg [15:0] fetch_index[0:1];
  reg [14:0] slot_mask[0:1];

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      fetch_index[r] = ring_cons[16*r+:16]
          + {{(16 - COUNT_W) {1'b0}}, issued_reg[r] - doomed_reg[r]};
      slot_mask[r] = (15'd1 << ring_size[4*r+:4]) - 1'b1;
    end
  end

  // the upper base bits take a carry from a precomputed increment
  reg [42:0] base_high_plus_reg[0:1];
  reg [15:0] low_sum[0:1];

  always @(posedge clk) begin
    if (rst) begin
      avail_reg <= 2'b00;
    end else begin
      for (r = 0; r < 2; r = r + 1) begin
        avail_reg[r] <= (fetch_index[r] != ring_prod[16*r+:16]);
      end
    end
  end

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      low_sum[r] = {1'b0, ring_base[58*r+:15]} + {1'b0, slot_reg[r]};
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < 2; r = r + 1) begin
      slot_reg[r] <= fetch_index[r][14:0] & slot_mask[r];
      base_high_plus_reg[r] <= ring_base[58*r+15+:43] + 1'b1;
      address_reg[r] <= {
        low_sum[r][15] ? base_high_plus_reg[r] : ring_base[58*r+15+:43], low_sum[r][14:0]
      };
    end
  end

  // Issue at most one descriptor read every three cycles, so that the address pipeline
  // and the completion-slot count in fsl_regs have caught up with the previous read. A
  // descriptor read goes only into an empty address buffer, so that only a payload read
  // ever waits there and every encode start follows from the port handshakes.
  reg [1:0] spacing_reg;
  reg last_ring_reg;
  reg [1:0] eligible;
  reg issue;
  reg issue_ring;

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      // a failed read halts its ring on the cycle it retires, before HALTED shows it
      eligible[r] = ((r == 0) || (ENCODER != 0)) && ring_enable[r] && !ring_halted[r]
          && !fetch_error[r] && avail_reg[r] && can_reserve[r];
    end
    issue = address_empty && (spacing_reg == 2'b00) && (total_reg != COUNT_MAX)
        && (eligible != 2'b00) && !pay_valid;
    issue_ring = (eligible == 2'b10) || ((eligible == 2'b11) && !last_ring_reg);
  end

  // a payload read goes ahead of a descriptor read and needs no spacing
  assign pay_issue = pay_valid && !rst && address_ready && (total_reg != COUNT_MAX);

  assign reserve = issue ? (issue_ring ? 2'b10 : 2'b01) : 2'b00;

  assign address_valid = pay_issue || issue;
  assign address = pay_issue ? {pay_address, 5'd0} : {address_reg[issue_ring], 6'd0};
  assign address_length = pay_issue ? PAY_BEATS_MINUS_ONE
      : (issue_ring ? ENC_DESC_BEATS_MINUS_ONE : DESC_BEATS_MINUS_ONE);

  always @(posedge clk) begin
    if (rst) begin
      spacing_reg   <= 2'b00;
      last_ring_reg <= 1'b0;
    end else begin
      if (issue) begin
        spacing_reg   <= 2'b11;
        last_ring_reg <= issue_ring;
      end else begin
        spacing_reg <= {1'b0, spacing_reg[1]};
      end
    end
  end

  // ring of each read in flight, and whether it is a payload, in issue order
  reg [OUTSTANDING-1:0] order_reg;
  reg [OUTSTANDING-1:0] order_payload_reg;
  reg [PTR_W-1:0] order_head_reg;
  reg [PTR_W-1:0] order_tail_reg;
  reg [COUNT_W-1:0] order_count_reg;

  // read data, four beats a decode descriptor and two an encode descriptor, whose bytes
  // from 0x20 on are not used
  reg [1:0] beat_reg;
  reg error_reg;
  reg [127:0] beat0_reg;
  reg [127:0] beat1_reg;
  reg [95:0] beat2_reg;
  reg retire_reg;
  reg retire_ring_reg;
  reg retire_error_reg;

  wire beat = read_valid && (order_count_reg != {COUNT_W{1'b0}});
  wire head_payload = order_payload_reg[order_head_reg];
  wire head_short = head_payload || order_reg[order_head_reg];
  wire last_beat = beat && (beat_reg == (head_short ? 2'd1 : 2'd3));
  wire desc_last_beat = last_beat && !head_payload;
  wire beat_error = read_error;

  assign pay_beat = beat && head_payload;
  assign pay_beat_error = beat_error;

  // bytes 0x2c onwards of a decode descriptor are not used
  always @(posedge clk) begin
    if (beat && !head_payload) begin
      case (beat_reg)
        2'd0: beat0_reg <= read_data;
        2'd1: beat1_reg <= read_data;
        2'd2: beat2_reg <= read_data[95:0];
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      order_head_reg <= {PTR_W{1'b0}};
      order_tail_reg <= {PTR_W{1'b0}};
      order_count_reg <= {COUNT_W{1'b0}};
      beat_reg <= 2'd0;
      error_reg <= 1'b0;
      retire_reg <= 1'b0;
      retire_ring_reg <= 1'b0;
      retire_error_reg <= 1'b0;
    end else begin
      if (issue || pay_issue) begin
        order_reg[order_tail_reg] <= issue_ring;
        order_payload_reg[order_tail_reg] <= pay_issue;
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (beat) begin
        beat_reg  <= last_beat ? 2'd0 : beat_reg + 1'b1;
        error_reg <= !last_beat && (error_reg || beat_error);
      end
      if (last_beat) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
      order_count_reg <= order_count_reg + {{(COUNT_W - 1) {1'b0}}, issue || pay_issue}
          - {{(COUNT_W - 1) {1'b0}}, last_beat};
      retire_reg <= desc_last_beat;
      retire_ring_reg <= order_reg[order_head_reg];
      retire_error_reg <= error_reg || beat_error;
    end
  end

  // retire on the cycle after the last beat
  wire [1:0] retire_one = retire_reg ? (retire_ring_reg ? 2'b10 : 2'b01) : 2'b00;
  reg  [1:0] doomed_now;

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      doomed_now[r] = (doomed_reg[r] != {COUNT_W{1'b0}});
    end
  end

  wire [1:0] retire_doomed = retire_one & doomed_now;
  wire [1:0] retire_failed = retire_one & ~doomed_now & {2{retire_error_reg}};
  wire [1:0] retire_good = retire_one & ~doomed_now & ~{2{retire_error_reg}};

  assign discard = retire_doomed | retire_failed;
  assign fetch_error = retire_failed;
  assign cons_advance = retire_good;
  assign desc_valid = retire_good;
  assign desc_data = {beat2_reg, beat1_reg, beat0_reg};

  assign payload_next = payload_reg + {{(COUNT_W - 1) {1'b0}}, pay_issue}
      - {{(COUNT_W - 1) {1'b0}}, last_beat && head_payload};

  // A failed read dooms every later read of its ring that is still in flight, so they
  // are dropped in order and fetched again once the ring restarts.
  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      issued_next[r] = issued_reg[r] + {{(COUNT_W - 1) {1'b0}}, reserve[r]}
          - {{(COUNT_W - 1) {1'b0}}, retire_one[r]};
      if (retire_failed[r]) begin
        doomed_next[r] = issued_next[r];
      end else if (retire_doomed[r]) begin
        doomed_next[r] = doomed_reg[r] - COUNT_ONE;
      end else begin
        doomed_next[r] = doomed_reg[r];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < 2; r = r + 1) begin
        issued_reg[r] <= {COUNT_W{1'b0}};
        doomed_reg[r] <= {COUNT_W{1'b0}};
      end
      total_reg   <= {COUNT_W{1'b0}};
      payload_reg <= {COUNT_W{1'b0}};
    end else begin
      for (r = 0; r < 2; r = r + 1) begin
        issued_reg[r] <= issued_next[r];
        doomed_reg[r] <= doomed_next[r];
      end
      total_reg   <= issued_next[0] + issued_next[1] + payload_next;
      payload_reg <= payload_next;
    end
  end

  assign busy = {issued_reg[1] != {COUNT_W{1'b0}}, issued_reg[0] != {COUNT_W{1'b0}}};

endmodule
