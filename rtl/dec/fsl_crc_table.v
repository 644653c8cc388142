`include "fsl_defs.vh"

module fsl_crc_table #(
    parameter K_MAX = `FSL_K_MAX
) (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire                                     load_start,
    input  wire [                  `FSL_MODE_W-1:0] load_mode,
    input  wire [                     `FSL_A_W-1:0] load_a,
    input  wire [                     `FSL_K_W-1:0] load_k,
    input  wire [                              4:0] load_crc_len,
    output reg                                      crc_ready,
    input  wire                                     dec_init,
    output wire [                 `FSL_CRC_MAX-1:0] shadow_init,
    input  wire                                     decoding,
    input  wire [                     `FSL_K_W-1:0] row_ordinal,
    input  wire [                     `FSL_K_W-4:0] row_next_word,
    output wire [`FSL_FOLD_LEAVES*`FSL_CRC_MAX-1:0] row_window,
    input  wire [                     `FSL_K_W-1:0] inverse_base,
    output wire [    `FSL_FOLD_LEAVES*`FSL_K_W-1:0] inverse_window
);

  localparam CRC_W = `FSL_CRC_MAX;
  localparam A_W = `FSL_A_W;
  localparam K_W = `FSL_K_W;
  localparam BANKS = `FSL_FOLD_LEAVES;
  localparam TAIL_W = 5;
  localparam [TAIL_W-1:0] TAIL_STEPS = 5'd24;

  localparam ADDR_W = 5;
  localparam ROW_ADDR_W = $clog2((K_MAX + BANKS - 1) / BANKS + 1);
  localparam WORD_W = BANKS * CRC_W;

  // interleaver pattern and scan
  localparam PATTERN = 164;
  localparam PATTERN_W = 8;
  localparam SCAN_BEATS = (PATTERN + BANKS - 1) / BANKS;
  localparam LANE_W = PATTERN_W + CRC_W;
  localparam INVERSE_DEPTH = SCAN_BEATS;
  localparam BEAT_W = 5;

  // generators below x^L, bit k holds the coefficient of x^(L-1-k)
  localparam [CRC_W-1:0] POLY_CRC24C = 24'he88d4d;
  localparam [CRC_W-1:0] POLY_CRC11 = 24'h000423;
  localparam [CRC_W-1:0] POLY_CRC6 = 24'h000021;

  // row lfsr state
  reg building_reg;
  reg [A_W-1:0] rows_left_reg;
  reg [A_W-1:0] row_index_reg;
  reg [TAIL_W-1:0] tail_left_reg;
  reg [CRC_W-1:0] poly_reg;
  reg [CRC_W-1:0] power_reg;
  reg [CRC_W-1:0] init_sum_reg;
  reg dci_reg;
  reg permuted_reg;

  reg [CRC_W-1:0] load_poly;

  always @* begin
    case (load_crc_len)
      5'd24:   load_poly = POLY_CRC24C;
      5'd11:   load_poly = POLY_CRC11;
      5'd6:    load_poly = POLY_CRC6;
      default: load_poly = {CRC_W{1'b0}};
    endcase
  end

  // multiply by x modulo g
  wire [CRC_W-1:0] power_next = (power_reg >> 1) ^ (power_reg[0] ? poly_reg : {CRC_W{1'b0}});
  wire row_step = building_reg && (rows_left_reg != {A_W{1'b0}});
  wire tail_step = building_reg && !row_step && (tail_left_reg != {TAIL_W{1'b0}});
  wire build_end = building_reg && !row_step && !tail_step;

  always @(posedge clk) begin
    if (rst) begin
      building_reg <= 1'b0;
      crc_ready <= 1'b0;
      rows_left_reg <= {A_W{1'b0}};
      row_index_reg <= {A_W{1'b0}};
      tail_left_reg <= {TAIL_W{1'b0}};
      poly_reg <= {CRC_W{1'b0}};
      power_reg <= {CRC_W{1'b0}};
      init_sum_reg <= {CRC_W{1'b0}};
      dci_reg <= 1'b0;
      permuted_reg <= 1'b0;
    end else if (load_start) begin
      building_reg <= 1'b1;
      crc_ready <= 1'b0;
      rows_left_reg <= load_a;
      row_index_reg <= load_a - 1'b1;
      tail_left_reg <= TAIL_STEPS;
      poly_reg <= load_poly;
      power_reg <= load_poly;
      init_sum_reg <= {CRC_W{1'b0}};
      dci_reg <= (load_mode == `FSL_MODE_DCI);
      permuted_reg <= (load_mode == `FSL_MODE_DCI) || (load_mode == `FSL_MODE_BCH);
    end else if (row_step) begin
      rows_left_reg <= rows_left_reg - 1'b1;
      row_index_reg <= row_index_reg - 1'b1;
      power_reg <= power_next;
    end else if (tail_step) begin
      tail_left_reg <= tail_left_reg - 1'b1;
      init_sum_reg <= init_sum_reg ^ power_reg;
      power_reg <= power_next;
    end else if (build_end) begin
      building_reg <= 1'b0;
      crc_ready <= 1'b1;
    end
  end

  // rom scan for dci and bch, one word of eight pattern entries a cycle
  reg scanning_reg;
  reg [BEAT_W-1:0] scan_beat_reg;
  reg [K_W-1:0] scan_ordinal_reg;
  reg [PATTERN_W-1:0] threshold_reg;

  wire [BANKS*LANE_W-1:0] rom_data;
  wire [PATTERN*PATTERN_W-1:0] pattern_inverse;

  fsl_crc_rom u_rom (
      .rom_addr(scan_beat_reg),
      .rom_data(rom_data),
      .pattern_inverse(pattern_inverse)
  );

  reg [BANKS-1:0] scan_select;
  reg [BANKS*4-1:0] scan_below;
  reg [3:0] scan_count;

  always @* begin : scan_lanes
    integer i;
    reg [3:0] below;
    below = 4'd0;
    for (i = 0; i < BANKS; i = i + 1) begin
      scan_select[i] = scanning_reg && ({scan_beat_reg, i[2:0]} < PATTERN[BEAT_W+2:0])
          && (rom_data[i*LANE_W+:PATTERN_W] >= threshold_reg);
      scan_below[i*4+:4] = below;
      below = below + {3'd0, scan_select[i]};
    end
    scan_count = below;
  end

  always @(posedge clk) begin
    if (rst) begin
      scanning_reg <= 1'b0;
      scan_beat_reg <= {BEAT_W{1'b0}};
      scan_ordinal_reg <= {K_W{1'b0}};
      threshold_reg <= {PATTERN_W{1'b0}};
    end else if (load_start) begin
      scanning_reg <= (load_mode == `FSL_MODE_DCI) || (load_mode == `FSL_MODE_BCH);
      scan_beat_reg <= {BEAT_W{1'b0}};
      scan_ordinal_reg <= {K_W{1'b0}};
      threshold_reg <= PATTERN[PATTERN_W-1:0] - load_k;
    end else if (scanning_reg) begin
      scan_beat_reg <= scan_beat_reg + 1'b1;
      scan_ordinal_reg <= scan_ordinal_reg + {4'd0, scan_count};
      if (scan_beat_reg == SCAN_BEATS[BEAT_W-1:0] - 1'b1) begin
        scanning_reg <= 1'b0;
      end
    end
  end

  // bank writes: the scan window at its ordinal, or one lfsr row at its own ordinal
  reg [BANKS-1:0] bank_we;
  reg [BANKS-1:0] bank_low;
  reg [BANKS*CRC_W-1:0] bank_wdata;

  always @* begin : bank_write
    integer b;
    integer i;
    reg [2:0] offset;
    for (b = 0; b < BANKS; b = b + 1) begin
      offset = b[2:0] - scan_ordinal_reg[2:0];
      bank_wdata[b*CRC_W+:CRC_W] = permuted_reg ? {CRC_W{1'b0}} : power_reg;
      for (i = 0; i < BANKS; i = i + 1) begin
        if (permuted_reg && scan_select[i] && scan_below[i*4+:4] == {1'b0, offset}) begin
          bank_wdata[b*CRC_W+:CRC_W] = rom_data[i*LANE_W+PATTERN_W+:CRC_W];
        end
      end
      if (permuted_reg) begin
        bank_we[b]  = ({1'b0, offset} < scan_count);
        bank_low[b] = (b[2:0] >= scan_ordinal_reg[2:0]);
      end else begin
        bank_we[b]  = row_step && (row_index_reg[2:0] == b[2:0]);
        bank_low[b] = 1'b1;
      end
    end
  end

  // The table ram is written a whole word at a time, so rows gather in the fill word.
  // The descending lfsr completes word w with row 8w, the ascending scan completes a
  // word when its window crosses into the next one, and the scan's last partial word
  // is written on the cycle after the scan.
  reg [WORD_W-1:0] fill_reg;
  reg [WORD_W-1:0] fill_next;
  reg [WORD_W-1:0] word_wdata;
  reg flush_reg;

  always @* begin : fill_merge
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      fill_next[b*CRC_W+:CRC_W] = bank_we[b] ? bank_wdata[b*CRC_W+:CRC_W]
          : fill_reg[b*CRC_W+:CRC_W];
      word_wdata[b*CRC_W+:CRC_W] = (bank_we[b] && bank_low[b]) ? bank_wdata[b*CRC_W+:CRC_W]
          : fill_reg[b*CRC_W+:CRC_W];
    end
  end

  wire [3:0] scan_end = {1'b0, scan_ordinal_reg[2:0]} + scan_count;
  wire scan_last = scanning_reg && (scan_beat_reg == SCAN_BEATS[BEAT_W-1:0] - 1'b1);
  wire word_we = permuted_reg ? (scanning_reg && scan_end[3]) || flush_reg
      : row_step && (row_index_reg[2:0] == 3'd0);
  wire [ROW_ADDR_W-1:0] word_addr = permuted_reg ? scan_ordinal_reg[K_W-1:3]
      : row_index_reg[A_W-1:3];

  always @(posedge clk) begin
    fill_reg <= fill_next;
  end

  always @(posedge clk) begin
    if (rst || load_start) begin
      flush_reg <= 1'b0;
    end else begin
      flush_reg <= scan_last && (scan_end[2:0] != 3'd0);
    end
  end

  reg [CRC_W-1:0] shadow_init_reg;

  always @(posedge clk) begin
    if (build_end) begin
      shadow_init_reg <= dci_reg ? init_sum_reg : {CRC_W{1'b0}};
    end
  end

  // slots start from the job that dec_init is about to activate
  assign shadow_init = shadow_init_reg;

  // Both sides of the table share one ram, the side bit on top of the address. The
  // build writes the shadow side, and decode start swaps the sides, which needs a
  // build before every decode start and no build write on its cycle.
  reg active_side_reg;
  reg [WORD_W-1:0] first_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      active_side_reg <= 1'b0;
    end else if (dec_init) begin
      active_side_reg <= !active_side_reg;
    end
  end

  // word 0 is read at decode start from this copy, since the ram read is taken by word 1
  always @(posedge clk) begin
    if (word_we && (word_addr == {ROW_ADDR_W{1'b0}})) begin
      first_word_reg <= word_wdata;
    end
  end

  // The counter's word sits in the low word and the next word comes from the ram, read
  // on every decoding cycle at the word after the counter's next value.
  wire read_side = dec_init ? !active_side_reg : active_side_reg;
  wire [ROW_ADDR_W-1:0] read_word = row_next_word + 1'b1;
  wire [WORD_W-1:0] high_word;
  reg [WORD_W-1:0] low_word_reg;

  fsl_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(2 << ROW_ADDR_W)
  ) u_rows (
      .clk(clk),
      .re(dec_init || decoding),
      .raddr({read_side, read_word}),
      .rdata(high_word),
      .we(word_we),
      .waddr({!active_side_reg, word_addr}),
      .wdata(word_wdata)
  );

  always @(posedge clk) begin
    if (dec_init) begin
      low_word_reg <= first_word_reg;
    end else if (row_next_word != row_ordinal[K_W-1:3]) begin
      low_word_reg <= high_word;
    end
  end

  // inverse table: entry p holds the ordinal of pattern value p. its pattern entry m
  // is a constant, so the entry is written only on scan beat m / 8 from lane m mod 8.
  reg [PATTERN*K_W-1:0] shadow_inverse_reg;
  reg [PATTERN*K_W-1:0] active_inverse_reg;

  // the last bank row has entries past the pattern, read as 0
  wire [INVERSE_DEPTH*BANKS*K_W-1:0] inverse_padded = {
    {((INVERSE_DEPTH * BANKS - PATTERN) * K_W) {1'b0}}, active_inverse_reg
  };

  genvar gp;
  generate
    for (gp = 0; gp < PATTERN; gp = gp + 1) begin : g_inverse
      wire [PATTERN_W-1:0] entry = pattern_inverse[gp*PATTERN_W+:PATTERN_W];
      wire [2:0] lane = entry[2:0];
      wire write = scan_select[lane] && (scan_beat_reg == entry[PATTERN_W-1:3]);

      always @(posedge clk) begin
        if (write) begin
          shadow_inverse_reg[gp*K_W+:K_W] <= scan_ordinal_reg + {4'd0, scan_below[lane*4+:4]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (dec_init) begin
      active_inverse_reg <= shadow_inverse_reg;
    end
  end

  // row window: bank b holds ordinal row_ordinal + ((b - row_ordinal) mod 8)
  reg [BANKS*CRC_W-1:0] row_value;

  always @* begin : row_read
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      row_value[b*CRC_W+:CRC_W] = (b[2:0] >= row_ordinal[2:0]) ? low_word_reg[b*CRC_W+:CRC_W]
          : high_word[b*CRC_W+:CRC_W];
    end
  end

  assign row_window = row_value;

  // inverse window in lane order: lane i holds entry inverse_base + i
  reg [BANKS*K_W-1:0] inverse_bank;
  reg [BANKS*K_W-1:0] inverse_lane;

  always @* begin : inverse_read
    integer b;
    integer i;
    reg [ADDR_W-1:0] address;
    reg [2:0] bank;
    for (b = 0; b < BANKS; b = b + 1) begin
      address = inverse_base[K_W-1:3] + {{(ADDR_W - 1) {1'b0}}, (b[2:0] < inverse_base[2:0])};
      inverse_bank[b*K_W+:K_W] = {K_W{1'b0}};
      for (i = 0; i < INVERSE_DEPTH; i = i + 1) begin
        if (address == i[ADDR_W-1:0]) begin
          inverse_bank[b*K_W+:K_W] = inverse_padded[(i*BANKS+b)*K_W+:K_W];
        end
      end
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      bank = inverse_base[2:0] + i[2:0];
      inverse_lane[i*K_W+:K_W] = inverse_bank[bank*K_W+:K_W];
    end
  end

  assign inverse_window = inverse_lane;

endmodule
