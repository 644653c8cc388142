`include "fsl_defs.vh"

module fsl_enc_front (
    input  wire         clk,
    input  wire         rst,
    input  wire         job_valid,
    output wire         job_ready,
    input  wire [  1:0] job_mode,
    input  wire [  7:0] job_a,
    input  wire [ 13:0] job_e,
    input  wire [ 15:0] job_rnti,
    input  wire [191:0] job_payload,
    output wire         cw_valid,
    input  wire         cw_ready,
    output wire [ 63:0] cw_data,
    output wire         cw_last,
    output wire [  3:0] cw_n_log,
    output wire [  1:0] cw_kind
);

  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam QUEUE_DEPTH = 2;
  localparam USERS_W = 2;
  localparam K_MAX = `FSL_K_MAX;
  localparam QUEUE_W = SLOT_W + K_MAX;
  localparam N_LOG_W = `FSL_N_LOG_W;

  // crc attachment
  wire                   admit_valid;
  wire                   admit;
  wire [`FSL_MODE_W-1:0] admit_mode;
  wire [   `FSL_A_W-1:0] admit_a;
  wire [   `FSL_E_W-1:0] admit_e;
  wire [      K_MAX-1:0] admit_c;

  fsl_enc_crc u_crc (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (job_valid),
      .s_ready  (job_ready),
      .s_mode   (job_mode),
      .s_a      (job_a),
      .s_e      (job_e),
      .s_rnti   (job_rnti),
      .s_payload(job_payload),
      .m_valid  (admit_valid),
      .m_ready  (admit),
      .m_mode   (admit_mode),
      .m_a      (admit_a),
      .m_e      (admit_e),
      .m_c      (admit_c)
  );

  // leaf-map cache
  wire                     queue_ready;
  wire [       SLOT_W-1:0] admit_slot;
  wire                     head_pop;
  wire [       SLOT_W-1:0] head_slot;
  wire [        SLOTS-1:0] slot_ready;
  wire [SLOTS*N_LOG_W-1:0] slot_n_log;
  wire [      SLOTS*2-1:0] slot_kind;
  wire                     rd_en;
  wire [       SLOT_W-1:0] rd_slot;
  wire [              3:0] rd_row;
  wire [            575:0] rd_leaves;

  fsl_enc_cache #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .USERS_W(USERS_W)
  ) u_cache (
      .clk          (clk),
      .rst          (rst),
      .lookup_valid (admit_valid),
      .lookup_mode  (admit_mode),
      .lookup_a     (admit_a),
      .lookup_e     (admit_e),
      .queue_ready  (queue_ready),
      .admit        (admit),
      .admit_slot   (admit_slot),
      .release_valid(head_pop),
      .release_slot (head_slot),
      .slot_ready   (slot_ready),
      .slot_n_log   (slot_n_log),
      .slot_kind    (slot_kind),
      .rd_en        (rd_en),
      .rd_slot      (rd_slot),
      .rd_row       (rd_row),
      .rd_leaves    (rd_leaves)
  );

  // job queue
  wire               head_valid;
  wire [QUEUE_W-1:0] head_data;
  wire [QUEUE_W-1:0] head_next_unused;
  wire [        1:0] queue_count;

  fsl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (admit),
      .s_ready    (queue_ready),
      .s_data     ({admit_slot, admit_c}),
      .m_valid    (head_valid),
      .m_ready    (head_pop),
      .m_data     (head_data),
      .m_data_next(head_next_unused),
      .count      (queue_count)
  );

  assign head_slot = head_data[QUEUE_W-1-:SLOT_W];

  // u assembly and g_64
  wire [        9:0] free_words;
  wire               meta_valid;
  wire               meta_buffer;
  wire [        3:0] meta_last_word;
  wire [N_LOG_W-1:0] meta_n_log;
  wire [        1:0] meta_kind;
  wire               y_valid;
  wire               y_buffer;
  wire [        3:0] y_word;
  wire               y_last;
  wire [       63:0] y_data;

  fsl_enc_rows #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_rows (
      .clk           (clk),
      .rst           (rst),
      .head_valid    (head_valid),
      .head_pop      (head_pop),
      .head_slot     (head_slot),
      .head_c        (head_data[K_MAX-1:0]),
      .slot_ready    (slot_ready),
      .slot_n_log    (slot_n_log),
      .slot_kind     (slot_kind),
      .free_words    (free_words),
      .rd_en         (rd_en),
      .rd_slot       (rd_slot),
      .rd_row        (rd_row),
      .rd_leaves     (rd_leaves),
      .meta_valid    (meta_valid),
      .meta_buffer   (meta_buffer),
      .meta_last_word(meta_last_word),
      .meta_n_log    (meta_n_log),
      .meta_kind     (meta_kind),
      .y_valid       (y_valid),
      .y_buffer      (y_buffer),
      .y_word        (y_word),
      .y_last        (y_last),
      .y_data        (y_data)
  );

  // stages across words and output
  fsl_enc_xform u_xform (
      .clk           (clk),
      .rst           (rst),
      .y_valid       (y_valid),
      .y_buffer      (y_buffer),
      .y_word        (y_word),
      .y_last        (y_last),
      .y_data        (y_data),
      .meta_valid    (meta_valid),
      .meta_buffer   (meta_buffer),
      .meta_last_word(meta_last_word),
      .meta_n_log    (meta_n_log),
      .meta_kind     (meta_kind),
      .free_words    (free_words),
      .cw_valid      (cw_valid),
      .cw_ready      (cw_ready),
      .cw_data       (cw_data),
      .cw_last       (cw_last),
      .cw_n_log      (cw_n_log),
      .cw_kind       (cw_kind)
  );

endmodule
