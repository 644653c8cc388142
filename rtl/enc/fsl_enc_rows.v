`include "fsl_defs.vh"

module fsl_enc_rows #(
    parameter SLOTS  = 4,
    parameter SLOT_W = 2
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          head_valid,
    output wire                          head_pop,
    input  wire [            SLOT_W-1:0] head_slot,
    input  wire [        `FSL_K_MAX-1:0] head_c,
    input  wire [             SLOTS-1:0] slot_ready,
    input  wire [SLOTS*`FSL_N_LOG_W-1:0] slot_n_log,
    input  wire [           SLOTS*2-1:0] slot_kind,
    input  wire [                   9:0] free_words,
    output wire                          rd_en,
    output wire [            SLOT_W-1:0] rd_slot,
    output wire [                   3:0] rd_row,
    input  wire [                 575:0] rd_leaves,
    output wire                          meta_valid,
    output wire                          meta_buffer,
    output wire [                   3:0] meta_last_word,
    output wire [      `FSL_N_LOG_W-1:0] meta_n_log,
    output wire [                   1:0] meta_kind,
    output reg                           y_valid,
    output reg                           y_buffer,
    output reg  [                   3:0] y_word,
    output reg                           y_last,
    output reg  [                  63:0] y_data
);

  localparam LEAVES = 64;
  localparam ENTRY_W = 9;
  localparam K_MAX = `FSL_K_MAX;
  localparam C_PAD_W = 256;
  localparam N_LOG_W = `FSL_N_LOG_W;
  localparam PC_CLASSES = `FSL_PC_STATE_W;

  integer i;
  integer j;

  // leaves of a row before leaf l in its class modulo 5
  function [LEAVES-1:0] class_before;
    input integer position;
    integer other;
    begin
      class_before = {LEAVES{1'b0}};
      for (other = 0; other < position; other = other + 1) begin
        if ((other % PC_CLASSES) == (position % PC_CLASSES)) class_before[other] = 1'b1;
      end
    end
  endfunction

  function [LEAVES-1:0] class_all;
    input integer class_index;
    integer other;
    begin
      class_all = {LEAVES{1'b0}};
      for (other = 0; other < LEAVES; other = other + 1) begin
        if ((other % PC_CLASSES) == class_index) class_all[other] = 1'b1;
      end
    end
  endfunction

  // row issue from the queue head
  reg  [        3:0] row_reg;
  reg                target_reg;
  wire [N_LOG_W-1:0] head_n_log = slot_n_log[head_slot*N_LOG_W+:N_LOG_W];
  wire [        1:0] head_kind = slot_kind[head_slot*2+:2];
  wire [        3:0] head_last_word = (head_n_log <= 4'd6) ? 4'd0 : ~(4'hf << (head_n_log - 4'd6));
  wire               row_last = row_reg == head_last_word;
  wire [        4:0] target_free = target_reg ? free_words[9:5] : free_words[4:0];
  wire               room = row_last ? target_free[4] : ({1'b0, row_reg} < target_free);
  wire               issue = head_valid && slot_ready[head_slot] && room;

  always @(posedge clk) begin
    if (rst) begin
      row_reg    <= 4'd0;
      target_reg <= 1'b0;
    end else if (issue) begin
      row_reg <= row_last ? 4'd0 : row_reg + 4'd1;
      if (row_last) target_reg <= !target_reg;
    end
  end

  assign head_pop       = issue && row_last;
  assign rd_en          = issue;
  assign rd_slot        = head_slot;
  assign rd_row         = row_reg;
  assign meta_valid     = issue && row_last;
  assign meta_buffer    = target_reg;
  assign meta_last_word = head_last_word;
  assign meta_n_log     = head_n_log;
  assign meta_kind      = head_kind;

  // leaf select stage
  reg                select_valid_reg;
  reg                select_buffer_reg;
  reg  [        3:0] select_word_reg;
  reg                select_last_reg;
  reg                select_half_reg;
  reg  [  K_MAX-1:0] select_c_reg;
  wire [C_PAD_W-1:0] select_c = {{(C_PAD_W - K_MAX) {1'b0}}, select_c_reg};

  always @(posedge clk) begin
    if (rst) select_valid_reg <= 1'b0;
    else select_valid_reg <= issue;
  end

  always @(posedge clk) begin
    if (issue) begin
      select_buffer_reg <= target_reg;
      select_word_reg   <= row_reg;
      select_last_reg   <= row_last;
      select_half_reg   <= head_n_log == 4'd5;
    end
    if (issue && (row_reg == 4'd0)) select_c_reg <= head_c;
  end

  reg [ LEAVES-1:0] info_next;
  reg [ LEAVES-1:0] pc_next;
  reg [ENTRY_W-1:0] leaf_entry;

  // leaves 32 to 63 of an n = 32 code hold no leaf
  always @(*) begin
    for (i = 0; i < LEAVES; i = i + 1) begin
      leaf_entry   = rd_leaves[i*ENTRY_W+:ENTRY_W];
      info_next[i] = leaf_entry[8] && select_c[leaf_entry[7:0]];
      pc_next[i]   = !leaf_entry[8] && leaf_entry[0];
      if (select_half_reg && (i >= LEAVES / 2)) begin
        info_next[i] = 1'b0;
        pc_next[i]   = 1'b0;
      end
    end
  end

  // pc stage
  reg                  pc_valid_reg;
  reg                  pc_buffer_reg;
  reg [           3:0] pc_word_reg;
  reg                  pc_last_reg;
  reg [    LEAVES-1:0] pc_info_reg;
  reg [    LEAVES-1:0] pc_flag_reg;
  reg [PC_CLASSES-1:0] carry_reg;

  always @(posedge clk) begin
    if (rst) pc_valid_reg <= 1'b0;
    else pc_valid_reg <= select_valid_reg;
  end

  always @(posedge clk) begin
    if (select_valid_reg) begin
      pc_buffer_reg <= select_buffer_reg;
      pc_word_reg   <= select_word_reg;
      pc_last_reg   <= select_last_reg;
      pc_info_reg   <= info_next;
      pc_flag_reg   <= pc_next;
    end
  end

  // the carry holds the class parities of the earlier rows, class j at leaf offset j
  wire [PC_CLASSES-1:0] carry_in = (pc_word_reg == 4'd0) ? {PC_CLASSES{1'b0}} : carry_reg;
  wire [PC_CLASSES-1:0] carry_out;
  wire [    LEAVES-1:0] pc_bits;
  reg  [    LEAVES-1:0] u_next;

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_pc
      localparam [LEAVES-1:0] BEFORE = class_before(leaf);
      assign pc_bits[leaf] = carry_in[leaf%PC_CLASSES] ^ (^(pc_info_reg & BEFORE));
    end
    for (leaf = 0; leaf < PC_CLASSES; leaf = leaf + 1) begin : g_class
      localparam [LEAVES-1:0] MEMBERS = class_all(leaf);
      assign carry_out[leaf] = carry_in[leaf] ^ (^(pc_info_reg & MEMBERS));
    end
  endgenerate

  always @(*) u_next = pc_info_reg | (pc_flag_reg & pc_bits);

  // the next row starts 64 leaves on, four classes further
  always @(posedge clk) begin
    if (pc_valid_reg) begin
      for (j = 0; j < PC_CLASSES; j = j + 1) carry_reg[j] <= carry_out[(j+4)%PC_CLASSES];
    end
  end

  // kernel stage
  reg              kernel_valid_reg;
  reg              kernel_buffer_reg;
  reg [       3:0] kernel_word_reg;
  reg              kernel_last_reg;
  reg [LEAVES-1:0] kernel_u_reg;

  always @(posedge clk) begin
    if (rst) kernel_valid_reg <= 1'b0;
    else kernel_valid_reg <= pc_valid_reg;
  end

  always @(posedge clk) begin
    if (pc_valid_reg) begin
      kernel_buffer_reg <= pc_buffer_reg;
      kernel_word_reg   <= pc_word_reg;
      kernel_last_reg   <= pc_last_reg;
      kernel_u_reg      <= u_next;
    end
  end

  // g_64 butterflies
  reg [LEAVES-1:0] kernel_x;
  integer half;
  integer low;

  always @(*) begin
    kernel_x = kernel_u_reg;
    for (half = 1; half < LEAVES; half = half * 2) begin
      for (i = 0; i < LEAVES / 2; i = i + 1) begin
        low = (i / half) * 2 * half + (i % half);
        kernel_x[low] = kernel_x[low] ^ kernel_x[low+half];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) y_valid <= 1'b0;
    else y_valid <= kernel_valid_reg;
  end

  always @(posedge clk) begin
    if (kernel_valid_reg) begin
      y_buffer <= kernel_buffer_reg;
      y_word   <= kernel_word_reg;
      y_last   <= kernel_last_reg;
      y_data   <= kernel_x;
    end
  end

endmodule
