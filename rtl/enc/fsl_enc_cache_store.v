`include "fsl_defs.vh"

module fsl_enc_cache_store #(
    parameter SLOTS   = 4,
    parameter SLOT_W  = 2,
    parameter USERS_W = 2
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          lookup_valid,
    input  wire [       `FSL_MODE_W-1:0] lookup_mode,
    input  wire [          `FSL_A_W-1:0] lookup_a,
    input  wire [          `FSL_E_W-1:0] lookup_e,
    input  wire                          queue_ready,
    output wire                          admit,
    output reg  [            SLOT_W-1:0] admit_slot,
    input  wire                          release_valid,
    input  wire [            SLOT_W-1:0] release_slot,
    output wire [             SLOTS-1:0] slot_ready,
    output wire [SLOTS*`FSL_N_LOG_W-1:0] slot_n_log,
    output wire [           SLOTS*2-1:0] slot_kind,
    input  wire                          rd_en,
    input  wire [            SLOT_W-1:0] rd_slot,
    input  wire [                   3:0] rd_row,
    output wire [                 575:0] rd_leaves,
    output wire                          build,
    input  wire                          construct_busy,
    input  wire [      `FSL_N_LOG_W-1:0] construct_n_log,
    input  wire [          `FSL_K_W-1:0] construct_k,
    input  wire                          lm_wr_en,
    input  wire [    `FSL_N_LOG_MAX-4:0] lm_wr_addr,
    input  wire [     8*`FSL_LMAP_W-1:0] lm_wr_data
);

  localparam LM_AW = 7;
  localparam LMAP_W = `FSL_LMAP_W;
  localparam ENTRY_W = 9;
  localparam WORD_LEAVES = 8;
  localparam WORD_W = WORD_LEAVES * ENTRY_W;
  localparam ROW_WORDS = 8;
  localparam ROW_W = ROW_WORDS * WORD_W;
  localparam BANK_W = 64;
  localparam BANKS = ROW_W / BANK_W;
  localparam ROWS_PER_SLOT = 16;
  localparam DEPTH = SLOTS * ROWS_PER_SLOT;
  localparam N_LOG_W = `FSL_N_LOG_W;
  localparam MODE_W = `FSL_MODE_W;
  localparam A_W = `FSL_A_W;
  localparam E_W = `FSL_E_W;

  integer               s;
  integer               j;

  // slot state
  reg     [  SLOTS-1:0] tag_valid_reg;
  reg     [  SLOTS-1:0] ready_reg;
  reg     [ MODE_W-1:0] tag_mode_reg      [0:SLOTS-1];
  reg     [    A_W-1:0] tag_a_reg         [0:SLOTS-1];
  reg     [    E_W-1:0] tag_e_reg         [0:SLOTS-1];
  reg     [USERS_W-1:0] users_reg         [0:SLOTS-1];
  reg     [N_LOG_W-1:0] n_log_reg         [0:SLOTS-1];
  reg     [        1:0] kind_reg          [0:SLOTS-1];
  reg     [ SLOT_W-1:0] replace_ptr_reg;
  reg     [ SLOT_W-1:0] build_slot_reg;
  reg     [    E_W-1:0] build_e_reg;

  // lookup
  reg     [  SLOTS-1:0] hit_vector;
  reg     [  SLOTS-1:0] free_vector;
  reg     [ SLOT_W-1:0] hit_slot;
  reg     [ SLOT_W-1:0] victim_slot;
  reg                   victim_found;
  reg     [ SLOT_W-1:0] probe;
  wire                  hit = |hit_vector;

  always @(*) begin
    hit_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit_vector[s]  = tag_valid_reg[s] && (tag_mode_reg[s] == lookup_mode)
                     && (tag_a_reg[s] == lookup_a) && (tag_e_reg[s] == lookup_e);
      free_vector[s] = users_reg[s] == {USERS_W{1'b0}};
      if (hit_vector[s]) hit_slot = s[SLOT_W-1:0];
    end
  end

  // victim: an empty slot first, then the first free one from the replacement pointer
  always @(*) begin
    victim_slot  = {SLOT_W{1'b0}};
    victim_found = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      probe = replace_ptr_reg + s[SLOT_W-1:0];
      if (!victim_found && free_vector[probe]) begin
        victim_slot  = probe;
        victim_found = 1'b1;
      end
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!tag_valid_reg[s]) begin
        victim_slot  = s[SLOT_W-1:0];
        victim_found = 1'b1;
      end
    end
  end

  assign build = lookup_valid && queue_ready && !hit && !construct_busy && victim_found;
  assign admit = lookup_valid && queue_ready && (hit || (!construct_busy && victim_found));

  always @(*) begin
    admit_slot = hit ? hit_slot : victim_slot;
  end

  // leaf entries: information flag and cidx, cidx 1 for a pc leaf
  reg [WORD_W-1:0] packed_word;
  reg [LMAP_W-1:0] entry;
  reg              info;

  always @(*) begin
    for (j = 0; j < WORD_LEAVES; j = j + 1) begin
      entry = lm_wr_data[j*LMAP_W+:LMAP_W];
      info = (entry[10:8] == `FSL_LEAF_PAYLOAD) || (entry[10:8] == `FSL_LEAF_CRC)
           || (entry[10:8] == `FSL_LEAF_CRC_MASKED);
      packed_word[j*ENTRY_W+:ENTRY_W] = info ? {1'b1, entry[7:0]}
                                      : {8'd0, entry[10:8] == `FSL_LEAF_PC};
    end
  end

  // row staging: seven words wait, the eighth or the code's last word writes the row
  wire [       2:0] lm_word = lm_wr_addr[2:0];
  wire [ LM_AW-1:0] lm_last_addr = ~({LM_AW{1'b1}} << (construct_n_log - 4'd3));
  wire              lm_last = lm_wr_addr == lm_last_addr;
  wire              row_write = lm_wr_en && ((lm_word == 3'd7) || lm_last);
  reg  [WORD_W-1:0] stage_reg                                                   [0:ROW_WORDS-2];
  reg  [ ROW_W-1:0] row_data;

  always @(posedge clk) begin
    if (lm_wr_en && (lm_word != 3'd7)) stage_reg[lm_word] <= packed_word;
  end

  always @(*) begin
    row_data[(ROW_WORDS-1)*WORD_W+:WORD_W] = packed_word;
    for (j = 0; j < ROW_WORDS - 1; j = j + 1) begin
      row_data[j*WORD_W+:WORD_W] = (lm_word == j[2:0]) ? packed_word : stage_reg[j];
    end
  end

  // rate-matching kind of the code being built
  wire [E_W-1:0] build_n = {{(E_W - 1) {1'b0}}, 1'b1} << construct_n_log;
  wire [16:0] build_e7 = ({3'd0, build_e_reg} << 3) - {3'd0, build_e_reg};
  wire [16:0] build_k16 = {5'd0, construct_k, 4'd0};
  wire [1:0] build_kind = (build_e_reg >= build_n) ? 2'd0 : (build_k16 <= build_e7) ? 2'd1 : 2'd2;

  // slot control
  always @(posedge clk) begin
    if (rst) begin
      tag_valid_reg   <= {SLOTS{1'b0}};
      ready_reg       <= {SLOTS{1'b0}};
      replace_ptr_reg <= {SLOT_W{1'b0}};
      build_slot_reg  <= {SLOT_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) users_reg[s] <= {USERS_W{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        users_reg[s] <= users_reg[s] + {{(USERS_W - 1) {1'b0}}, admit && (admit_slot == s[SLOT_W-1:0])}
                      - {{(USERS_W - 1) {1'b0}}, release_valid && (release_slot == s[SLOT_W-1:0])};
      end
      if (build) begin
        tag_valid_reg[victim_slot] <= 1'b1;
        ready_reg[victim_slot]     <= 1'b0;
        replace_ptr_reg            <= victim_slot + 1'b1;
        build_slot_reg             <= victim_slot;
      end
      if (row_write && lm_last) ready_reg[build_slot_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (build) begin
      tag_mode_reg[victim_slot] <= lookup_mode;
      tag_a_reg[victim_slot]    <= lookup_a;
      tag_e_reg[victim_slot]    <= lookup_e;
      build_e_reg               <= lookup_e;
    end
    if (row_write && lm_last) begin
      n_log_reg[build_slot_reg] <= construct_n_log;
      kind_reg[build_slot_reg]  <= build_kind;
    end
  end

  genvar b;
  generate
    for (b = 0; b < SLOTS; b = b + 1) begin : g_slot
      assign slot_n_log[b*N_LOG_W+:N_LOG_W] = n_log_reg[b];
      assign slot_kind[b*2+:2] = kind_reg[b];
    end
  endgenerate

  assign slot_ready = ready_reg;

  // leaf-map banks
  wire [$clog2(DEPTH)-1:0] write_addr = {build_slot_reg, lm_wr_addr[LM_AW-1:3]};
  wire [$clog2(DEPTH)-1:0] read_addr = {rd_slot, rd_row};

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      fsl_ram_1r1w #(
          .WIDTH(BANK_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk  (clk),
          .re   (rd_en),
          .raddr(read_addr),
          .rdata(rd_leaves[b*BANK_W+:BANK_W]),
          .we   (row_write),
          .waddr(write_addr),
          .wdata(row_data[b*BANK_W+:BANK_W])
      );
    end
  endgenerate

endmodule
