`include "fsl_defs.vh"

module fsl_crc_out #(
    parameter LIST_SIZE = 8,
    parameter K_MAX = `FSL_K_MAX
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   readout_start,
    input  wire [                `FSL_MODE_W-1:0] mode,
    input  wire [                   `FSL_A_W-1:0] a,
    input  wire [                   `FSL_K_W-1:0] k,
    input  wire [                            4:0] crc_len,
    input  wire [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] rnti,
    input  wire [                            2:0] rnti_count,
    input  wire [                  LIST_SIZE-1:0] live,
    input  wire [        LIST_SIZE*`FSL_PM_W-1:0] metric,
    input  wire [                  LIST_SIZE-1:0] failed,
    input  wire [     LIST_SIZE*`FSL_CRC_MAX-1:0] crc_state,
    output wire [                  LIST_SIZE-1:0] winner,
    input  wire [                      K_MAX-1:0] winner_row,
    output wire [                   `FSL_K_W-1:0] inverse_base,
    input  wire [  `FSL_FOLD_LEAVES*`FSL_K_W-1:0] inverse_window,
    output reg                                    res_valid,
    output reg  [              `FSL_STATUS_W-1:0] res_status,
    output reg  [                 `FSL_A_MAX-1:0] res_payload,
    output reg  [                  `FSL_PM_W-1:0] res_metric,
    output reg  [            `FSL_RNTI_IDX_W-1:0] res_rnti_index,
    output reg                                    res_check_error
);

  localparam PM_W = `FSL_PM_W;
  localparam CRC_W = `FSL_CRC_MAX;
  localparam RNTI_W = `FSL_RNTI_W;
  localparam RNTIS = `FSL_RNTI_COUNT;
  localparam IDX_W = `FSL_RNTI_IDX_W;
  localparam A_MAX = `FSL_A_MAX;
  localparam K_W = `FSL_K_W;
  localparam COUNT_W = 6;
  localparam MASK_FIRST = 8;
  localparam BEAT = `FSL_FOLD_LEAVES;
  localparam [K_W-1:0] PATTERN = 8'd164;
  localparam [COUNT_W-1:0] STEP_WINNER = 6'd1;
  localparam [COUNT_W-1:0] STEP_LOAD = 6'd2;
  localparam [COUNT_W-1:0] STEP_COMPARE = 6'd3;
  localparam [COUNT_W-1:0] STEP_RESULT = 6'd5;

  localparam [CRC_W-1:0] POLY_CRC24C = 24'he88d4d;
  localparam [CRC_W-1:0] POLY_CRC11 = 24'h000423;
  localparam [CRC_W-1:0] POLY_CRC6 = 24'h000021;

  integer l;
  integer m;
  integer r;
  integer t;
  integer h;
  integer q;

  wire is_dci = (mode == `FSL_MODE_DCI);
  wire is_raw = (mode == `FSL_MODE_RAW);
  wire is_permuted = is_dci || (mode == `FSL_MODE_BCH);

  // rnti msb on parity bit 8
  reg [RNTIS*RNTI_W-1:0] rnti_reversed;
  reg [RNTIS-1:0] rnti_listed;

  always @* begin
    for (r = 0; r < RNTIS; r = r + 1) begin
      for (m = 0; m < RNTI_W; m = m + 1) begin
        rnti_reversed[r*RNTI_W+m] = rnti[r*RNTI_W+RNTI_W-1-m];
      end
      rnti_listed[r] = (rnti_count > r[2:0]);
    end
  end

  // sequence counter, 1 on the cycle after readout_start
  reg busy_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] beats_reg;

  wire [COUNT_W-1:0] beats = {{(COUNT_W - K_W + 3) {1'b0}}, k[K_W-1:3]}
      + {{(COUNT_W - 1) {1'b0}}, |k[2:0]};

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      beats_reg <= {COUNT_W{1'b0}};
    end else if (readout_start) begin
      busy_reg  <= 1'b1;
      count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      beats_reg <= beats;
    end else if (busy_reg) begin
      count_reg <= count_reg + 1'b1;
      if (count_reg == STEP_RESULT + beats_reg) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // eligibility at readout_start
  reg [LIST_SIZE-1:0] eligible;
  reg [LIST_SIZE*RNTIS-1:0] match;
  reg [LIST_SIZE-1:0] eligible_reg;
  reg [LIST_SIZE*RNTIS-1:0] match_reg;

  always @* begin
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      for (r = 0; r < RNTIS; r = r + 1) begin
        match[l*RNTIS+r] = rnti_listed[r] && (crc_state[l*CRC_W+MASK_FIRST+:RNTI_W]
            == rnti_reversed[r*RNTI_W+:RNTI_W]);
      end
      if (is_raw) begin
        eligible[l] = live[l];
      end else if (is_dci) begin
        eligible[l] = live[l] && !failed[l] && (|match[l*RNTIS+:RNTIS]);
      end else begin
        eligible[l] = live[l] && !failed[l] && (crc_state[l*CRC_W+:CRC_W] == {CRC_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (readout_start) begin
      eligible_reg <= eligible;
      match_reg <= match;
    end
  end

  // winner, smallest metric then lower slot, from the metrics a cycle after readout_start
  reg [LIST_SIZE-1:0] winner_now;
  reg [RNTIS-1:0] winner_match;
  reg [IDX_W-1:0] winner_index;
  reg [PM_W-1:0] winner_metric;

  always @* begin
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      winner_now[l] = eligible_reg[l];
      for (m = 0; m < LIST_SIZE; m = m + 1) begin
        if (m < l) begin
          if (eligible_reg[m] && metric[m*PM_W+:PM_W] <= metric[l*PM_W+:PM_W]) begin
            winner_now[l] = 1'b0;
          end
        end else if (m > l) begin
          if (eligible_reg[m] && metric[m*PM_W+:PM_W] < metric[l*PM_W+:PM_W]) begin
            winner_now[l] = 1'b0;
          end
        end
      end
    end
    winner_match  = {RNTIS{1'b0}};
    winner_metric = {PM_W{1'b0}};
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      if (winner_now[l]) begin
        winner_match  = winner_match | match_reg[l*RNTIS+:RNTIS];
        winner_metric = winner_metric | metric[l*PM_W+:PM_W];
      end
    end
  end

  // lowest matching rnti of the winner
  wire [RNTIS-1:0] winner_hits = is_dci ? winner_match : {RNTIS{1'b0}};

  always @* begin
    winner_index = {IDX_W{1'b0}};
    for (h = RNTIS - 1; h >= 0; h = h - 1) begin
      if (winner_hits[h]) begin
        winner_index = h[IDX_W-1:0];
      end
    end
  end

  reg [LIST_SIZE-1:0] winner_reg;
  reg found_reg;
  reg [IDX_W-1:0] index_reg;
  reg [PM_W-1:0] win_metric_reg;

  always @(posedge clk) begin
    if (busy_reg && count_reg == STEP_WINNER) begin
      winner_reg <= winner_now;
      found_reg <= |eligible_reg;
      index_reg <= winner_index;
      win_metric_reg <= winner_metric;
    end
  end

  assign winner = winner_reg;

  // ordinals of the next beat's c indices, from the inverse table for dci and bch
  wire [K_W-1:0] beat_first = {count_reg[K_W-4:0] - 5'd2, 3'd0};
  reg [BEAT*K_W-1:0] ordinal_reg;

  assign inverse_base = PATTERN - k + beat_first;

  always @(posedge clk) begin : index_fetch
    integer lane;
    for (lane = 0; lane < BEAT; lane = lane + 1) begin
      ordinal_reg[lane*K_W+:K_W] <= is_permuted ? inverse_window[lane*K_W+:K_W]
          : beat_first + lane[K_W-1:0];
    end
  end

  // winner's row in ordinal order, and the beat's bits in c order
  reg [K_MAX-1:0] row_reg;
  reg [ BEAT-1:0] stream;

  always @* begin : gather
    integer lane;
    for (lane = 0; lane < BEAT; lane = lane + 1) begin
      stream[lane] = row_reg[ordinal_reg[lane*K_W+:K_W]];
    end
  end

  // recheck, 8 bits of c per cycle
  reg [CRC_W-1:0] poly;
  reg [CRC_W-1:0] top;

  always @* begin
    case (crc_len)
      5'd24: begin
        poly = POLY_CRC24C;
        top  = 24'h800000;
      end
      5'd11: begin
        poly = POLY_CRC11;
        top  = 24'h000400;
      end
      5'd6: begin
        poly = POLY_CRC6;
        top  = 24'h000020;
      end
      default: begin
        poly = {CRC_W{1'b0}};
        top  = {CRC_W{1'b0}};
      end
    endcase
  end

  reg [K_W-1:0] bits_left_reg;
  reg [CRC_W-1:0] remainder_reg;
  reg [(`FSL_FOLD_LEAVES+1)*CRC_W-1:0] remainder_step;
  reg [CRC_W-1:0] remainder_next;
  reg [3:0] beat_bits;

  always @* begin
    remainder_step[0+:CRC_W] = remainder_reg;
    for (t = 0; t < `FSL_FOLD_LEAVES; t = t + 1) begin
      remainder_step[(t+1)*CRC_W+:CRC_W] = (remainder_step[t*CRC_W+:CRC_W] >> 1)
          ^ (remainder_step[t*CRC_W] ? poly : {CRC_W{1'b0}})
          ^ (stream[t] ? top : {CRC_W{1'b0}});
    end
    if (bits_left_reg >= 8'd8) begin
      beat_bits = 4'd8;
    end else begin
      beat_bits = bits_left_reg[3:0];
    end
    remainder_next = remainder_reg;
    for (t = 1; t <= `FSL_FOLD_LEAVES; t = t + 1) begin
      if (beat_bits == t[3:0]) begin
        remainder_next = remainder_step[t*CRC_W+:CRC_W];
      end
    end
  end

  wire beat = busy_reg && (count_reg > STEP_LOAD) && (bits_left_reg != {K_W{1'b0}});

  always @(posedge clk) begin
    if (busy_reg && count_reg == STEP_LOAD) begin
      row_reg <= winner_row;
      bits_left_reg <= k;
      remainder_reg <= is_dci ? {CRC_W{1'b1}} : {CRC_W{1'b0}};
    end else if (beat) begin
      bits_left_reg <= bits_left_reg - {{(K_W - 4) {1'b0}}, beat_bits};
      remainder_reg <= remainder_next;
    end
  end

  // recheck against the decision
  reg [RNTIS-1:0] recheck_match;
  reg [IDX_W-1:0] recheck_index;
  reg recheck_agree;

  always @* begin
    for (r = 0; r < RNTIS; r = r + 1) begin
      recheck_match[r] = rnti_listed[r]
          && (remainder_reg[MASK_FIRST-1:0] == {MASK_FIRST{1'b0}})
          && (remainder_reg[MASK_FIRST+:RNTI_W] == rnti_reversed[r*RNTI_W+:RNTI_W]);
    end
    recheck_index = {IDX_W{1'b0}};
    for (q = RNTIS - 1; q >= 0; q = q - 1) begin
      if (recheck_match[q]) begin
        recheck_index = q[IDX_W-1:0];
      end
    end
    if (is_dci) begin
      recheck_agree = (|recheck_match) && (recheck_index == index_reg);
    end else begin
      recheck_agree = (remainder_reg == {CRC_W{1'b0}});
    end
  end

  reg check_error_reg;
  reg [A_MAX-1:0] payload_reg;

  // payload bits 8t to 8t + 7 on beat t
  wire [COUNT_W-1:0] beat_index = count_reg - STEP_LOAD - 1'b1;

  always @(posedge clk) begin : payload_write
    integer j;
    if (busy_reg && count_reg == STEP_LOAD) begin
      payload_reg <= {A_MAX{1'b0}};
    end else if (beat && found_reg) begin
      for (j = 0; j < A_MAX; j = j + 1) begin
        if (j[COUNT_W+2:3] == beat_index && j < a) begin
          payload_reg[j] <= stream[j%BEAT];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      check_error_reg <= 1'b0;
    end else if (busy_reg && count_reg == STEP_COMPARE + beats_reg) begin
      check_error_reg <= found_reg && !is_raw && !recheck_agree;
    end
  end

  // result registers
  always @(posedge clk) begin
    if (rst) begin
      res_valid <= 1'b0;
      res_status <= `FSL_STATUS_NOT_FOUND;
      res_payload <= {A_MAX{1'b0}};
      res_metric <= {PM_W{1'b0}};
      res_rnti_index <= {IDX_W{1'b0}};
      res_check_error <= 1'b0;
    end else begin
      res_valid <= busy_reg && (count_reg == STEP_RESULT + beats_reg);
      if (busy_reg && count_reg == STEP_RESULT + beats_reg) begin
        res_status <= found_reg ? `FSL_STATUS_FOUND : `FSL_STATUS_NOT_FOUND;
        res_payload <= payload_reg;
        res_metric <= found_reg ? win_metric_reg : {PM_W{1'b0}};
        res_rnti_index <= found_reg ? index_reg : {IDX_W{1'b0}};
        res_check_error <= check_error_reg;
      end
    end
  end

endmodule
