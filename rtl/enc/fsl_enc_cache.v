`include "fsl_defs.vh"

module fsl_enc_cache #(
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
    output wire [            SLOT_W-1:0] admit_slot,
    input  wire                          release_valid,
    input  wire [            SLOT_W-1:0] release_slot,
    output wire [             SLOTS-1:0] slot_ready,
    output wire [SLOTS*`FSL_N_LOG_W-1:0] slot_n_log,
    output wire [           SLOTS*2-1:0] slot_kind,
    input  wire                          rd_en,
    input  wire [            SLOT_W-1:0] rd_slot,
    input  wire [                   3:0] rd_row,
    output wire [                 575:0] rd_leaves
);

  localparam N_MAX = 1024;
  localparam N_LOG_W = `FSL_N_LOG_W;
  localparam LM_AW = 7;
  localparam LMAP_W = `FSL_LMAP_W;
  localparam WORD_LEAVES = 8;

  // construction
  wire                          build;
  wire                          construct_busy;
  wire [           N_LOG_W-1:0] cons_n_log;
  wire [          `FSL_K_W-1:0] cons_k;
  wire                          lm_wr_en;
  wire [             LM_AW-1:0] lm_wr_addr;
  wire [WORD_LEAVES*LMAP_W-1:0] lm_wr_data;
  wire                          cons_done;
  wire                          cons_legal;
  wire [                   4:0] cons_crc_len;
  wire [                  15:0] cons_t_core;
  wire [                  15:0] cons_t_out;
  wire [                  15:0] cons_t_cons;
  wire                          sch_wr_en;
  wire [                   8:0] sch_wr_addr;
  wire [      `FSL_INSTR_W-1:0] sch_wr_data;

  fsl_construct #(
      .DEC_N_MAX(N_MAX)
  ) u_construct (
      .clk        (clk),
      .rst        (rst),
      .start      (build),
      .mode       (lookup_mode),
      .a          (lookup_a),
      .e          (lookup_e),
      .busy       (construct_busy),
      .done       (cons_done),
      .n_log      (cons_n_log),
      .k          (cons_k),
      .crc_len    (cons_crc_len),
      .t_core     (cons_t_core),
      .t_out      (cons_t_out),
      .t_cons     (cons_t_cons),
      .legal      (cons_legal),
      .sch_wr_en  (sch_wr_en),
      .sch_wr_addr(sch_wr_addr),
      .sch_wr_data(sch_wr_data),
      .lm_wr_en   (lm_wr_en),
      .lm_wr_addr (lm_wr_addr),
      .lm_wr_data (lm_wr_data)
  );

  // tags, slots and the leaf map
  fsl_enc_cache_store #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .USERS_W(USERS_W)
  ) u_store (
      .clk            (clk),
      .rst            (rst),
      .lookup_valid   (lookup_valid),
      .lookup_mode    (lookup_mode),
      .lookup_a       (lookup_a),
      .lookup_e       (lookup_e),
      .queue_ready    (queue_ready),
      .admit          (admit),
      .admit_slot     (admit_slot),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .slot_ready     (slot_ready),
      .slot_n_log     (slot_n_log),
      .slot_kind      (slot_kind),
      .rd_en          (rd_en),
      .rd_slot        (rd_slot),
      .rd_row         (rd_row),
      .rd_leaves      (rd_leaves),
      .build          (build),
      .construct_busy (construct_busy),
      .construct_n_log(cons_n_log),
      .construct_k    (cons_k),
      .lm_wr_en       (lm_wr_en),
      .lm_wr_addr     (lm_wr_addr),
      .lm_wr_data     (lm_wr_data)
  );

endmodule
