`include "fsl_defs.vh"

module fsl_crc #(
    parameter LIST_SIZE  = 8,
    parameter DEC_UPLINK = 0,
    parameter K_MAX      = `FSL_K_MAX
) (
    input  wire                                         clk,
    input  wire                                         rst,
    input  wire                                         load_start,
    input  wire [                      `FSL_MODE_W-1:0] load_mode,
    input  wire [                         `FSL_A_W-1:0] load_a,
    input  wire [                         `FSL_K_W-1:0] load_k,
    input  wire [                                  4:0] load_crc_len,
    input  wire [      `FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti,
    input  wire [                                  2:0] load_rnti_count,
    output wire                                         crc_ready,
    input  wire                                         dec_init,
    input  wire                                         split_valid,
    input  wire [                 `FSL_LEAF_TYPE_W-1:0] split_ltype,
    input  wire [                      `FSL_CIDX_W-1:0] split_cidx,
    input  wire [                      `FSL_LEAF_W-1:0] split_leaf,
    input  wire                                         sel_valid,
    input  wire [      LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    input  wire [                        LIST_SIZE-1:0] sel_branch,
    input  wire [                        LIST_SIZE-1:0] sel_live,
    input  wire                                         fold_valid,
    input  wire [                      `FSL_LEAF_W-1:0] fold_leaf,
    input  wire [`FSL_FOLD_LEAVES*`FSL_LEAF_TYPE_W-1:0] fold_ltype,
    input  wire [       LIST_SIZE*`FSL_FOLD_LEAVES-1:0] fold_u,
    input  wire [                      `FSL_LEAF_W-1:0] pc_leaf,
    output reg  [                        LIST_SIZE-1:0] pc_value,
    input  wire                                         readout_start,
    input  wire [                        LIST_SIZE-1:0] live,
    input  wire [              LIST_SIZE*`FSL_PM_W-1:0] metric,
    output wire                                         res_valid,
    output wire [                    `FSL_STATUS_W-1:0] res_status,
    output wire [                       `FSL_A_MAX-1:0] res_payload,
    output wire [                        `FSL_PM_W-1:0] res_metric,
    output wire [                  `FSL_RNTI_IDX_W-1:0] res_rnti_index,
    output wire                                         res_check_error
);

  localparam SLOT_W = $clog2(LIST_SIZE);
  localparam CRC_W = `FSL_CRC_MAX;
  localparam Z_W = `FSL_PC_STATE_W;
  localparam CIDX_W = `FSL_CIDX_W;
  localparam TYPE_W = `FSL_LEAF_TYPE_W;
  localparam LEAF_W = `FSL_LEAF_W;
  localparam FOLD = `FSL_FOLD_LEAVES;
  localparam A_W = `FSL_A_W;
  localparam K_W = `FSL_K_W;
  localparam RNTI_LIST_W = `FSL_RNTI_COUNT * `FSL_RNTI_W;

  integer l;
  integer i;

  // leaf index modulo 5, from the residues of 2^b
  function [2:0] mod5;
    input [LEAF_W-1:0] value;
    reg [4:0] sum;
    begin
      sum = {4'd0, value[0]} + {3'd0, value[1], 1'b0} + {2'd0, value[2], 2'b0}
          + {3'd0, value[3], value[3]} + {4'd0, value[4]} + {3'd0, value[5], 1'b0}
          + {2'd0, value[6], 2'b0} + {3'd0, value[7], value[7]} + {4'd0, value[8]}
          + {3'd0, value[9], 1'b0};
      if (sum >= 5'd20) begin
        sum = sum - 5'd20;
      end else if (sum >= 5'd15) begin
        sum = sum - 5'd15;
      end else if (sum >= 5'd10) begin
        sum = sum - 5'd10;
      end else if (sum >= 5'd5) begin
        sum = sum - 5'd5;
      end
      mod5 = sum[2:0];
    end
  endfunction

  // job parameters, shadow and active
  reg [`FSL_MODE_W-1:0] shadow_mode_reg;
  reg [A_W-1:0] shadow_a_reg;
  reg [K_W-1:0] shadow_k_reg;
  reg [4:0] shadow_crc_len_reg;
  reg [RNTI_LIST_W-1:0] shadow_rnti_reg;
  reg [2:0] shadow_rnti_count_reg;
  reg [`FSL_MODE_W-1:0] active_mode_reg;
  reg [A_W-1:0] active_a_reg;
  reg [K_W-1:0] active_k_reg;
  reg [4:0] active_crc_len_reg;
  reg [RNTI_LIST_W-1:0] active_rnti_reg;
  reg [2:0] active_rnti_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      shadow_mode_reg <= `FSL_MODE_RAW;
      shadow_a_reg <= {A_W{1'b0}};
      shadow_k_reg <= {K_W{1'b0}};
      shadow_crc_len_reg <= 5'd0;
      shadow_rnti_reg <= {RNTI_LIST_W{1'b0}};
      shadow_rnti_count_reg <= 3'd0;
    end else if (load_start) begin
      shadow_mode_reg <= load_mode;
      shadow_a_reg <= load_a;
      shadow_k_reg <= load_k;
      shadow_crc_len_reg <= load_crc_len;
      shadow_rnti_reg <= load_rnti;
      shadow_rnti_count_reg <= load_rnti_count;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_mode_reg <= `FSL_MODE_RAW;
      active_a_reg <= {A_W{1'b0}};
      active_k_reg <= {K_W{1'b0}};
      active_crc_len_reg <= 5'd0;
      active_rnti_reg <= {RNTI_LIST_W{1'b0}};
      active_rnti_count_reg <= 3'd0;
    end else if (dec_init) begin
      active_mode_reg <= shadow_mode_reg;
      active_a_reg <= shadow_a_reg;
      active_k_reg <= shadow_k_reg;
      active_crc_len_reg <= shadow_crc_len_reg;
      active_rnti_reg <= shadow_rnti_reg;
      active_rnti_count_reg <= shadow_rnti_count_reg;
    end
  end

  // ordinal counter, the next information leaf to decide
  reg [K_W-1:0] ordinal_reg;
  reg [K_W-1:0] ordinal_next;

  // the row table is read from decode start to read-out
  reg decoding_reg;

  always @(posedge clk) begin
    if (rst) begin
      decoding_reg <= 1'b0;
    end else if (dec_init) begin
      decoding_reg <= 1'b1;
    end else if (readout_start) begin
      decoding_reg <= 1'b0;
    end
  end

  // row table
  wire [CRC_W-1:0] shadow_init;
  wire [FOLD*CRC_W-1:0] row_window;
  wire [K_W-1:0] inverse_base;
  wire [FOLD*K_W-1:0] inverse_window;

  fsl_crc_table #(
      .K_MAX(K_MAX)
  ) u_table (
      .clk(clk),
      .rst(rst),
      .load_start(load_start),
      .load_mode(load_mode),
      .load_a(load_a),
      .load_k(load_k),
      .load_crc_len(load_crc_len),
      .crc_ready(crc_ready),
      .dec_init(dec_init),
      .shadow_init(shadow_init),
      .decoding(decoding_reg),
      .row_ordinal(ordinal_reg),
      .row_next_word(ordinal_next[K_W-1:3]),
      .row_window(row_window),
      .inverse_base(inverse_base),
      .inverse_window(inverse_window)
  );

  // split leaf, held from split_valid to sel_valid
  wire split_payload = (split_ltype == `FSL_LEAF_PAYLOAD);
  wire split_crc = (split_ltype == `FSL_LEAF_CRC) || (split_ltype == `FSL_LEAF_CRC_MASKED);
  wire [CIDX_W-1:0] split_parity_index = split_cidx - active_a_reg;
  wire [2:0] split_zpos = mod5(split_leaf);
  wire [CRC_W-1:0] split_table_row = row_window[ordinal_reg[2:0]*CRC_W+:CRC_W];

  reg [CRC_W-1:0] split_unit;
  reg [Z_W-1:0] split_zunit;

  always @* begin
    for (i = 0; i < CRC_W; i = i + 1) begin
      split_unit[i] = (split_parity_index == i[CIDX_W-1:0]);
    end
    for (i = 0; i < Z_W; i = i + 1) begin
      split_zunit[i] = (split_zpos == i[2:0]);
    end
  end

  reg split_info_reg;
  reg split_check_reg;
  reg [CRC_W-1:0] split_row_reg;
  reg [Z_W-1:0] split_zrow_reg;
  reg [K_W-1:0] split_ordinal_reg;

  always @(posedge clk) begin
    if (rst) begin
      split_info_reg  <= 1'b0;
      split_check_reg <= 1'b0;
    end else if (split_valid) begin
      split_info_reg  <= split_payload || split_crc;
      split_check_reg <= (split_ltype == `FSL_LEAF_CRC);
    end
  end

  always @(posedge clk) begin
    if (split_valid) begin
      split_row_reg <= split_payload ? split_table_row : (split_crc ? split_unit : {CRC_W{1'b0}});
      split_zrow_reg <= split_zunit;
      split_ordinal_reg <= ordinal_reg;
    end
  end

  // fold beat decode: payload lane i takes ordinal ordinal_reg + below, and bank b
  // holds ordinal ordinal_reg + ((b - ordinal_reg) mod 8)
  wire [2:0] fold_base = mod5(fold_leaf);
  reg [FOLD-1:0] fold_payload;
  reg [FOLD*Z_W-1:0] fold_zunit;
  reg [FOLD*FOLD-1:0] fold_route;
  reg [FOLD-1:0] fold_enable;
  reg [3:0] fold_count;
  reg [3:0] fold_zpos;

  always @* begin : fold_decode
    integer leaf;
    integer bank;
    integer bit_index;
    reg [3:0] below;
    reg [2:0] offset;
    fold_zpos = 4'd0;
    below = 4'd0;
    fold_route = {(FOLD * FOLD) {1'b0}};
    for (leaf = 0; leaf < FOLD; leaf = leaf + 1) begin
      fold_payload[leaf] = fold_valid && (fold_ltype[leaf*TYPE_W+:TYPE_W] == `FSL_LEAF_PAYLOAD);
      fold_zpos = {1'b0, fold_base} + leaf[3:0];
      if (fold_zpos >= 4'd10) begin
        fold_zpos = fold_zpos - 4'd10;
      end else if (fold_zpos >= 4'd5) begin
        fold_zpos = fold_zpos - 4'd5;
      end
      for (bit_index = 0; bit_index < Z_W; bit_index = bit_index + 1) begin
        fold_zunit[leaf*Z_W+bit_index] = (fold_zpos == bit_index[3:0]);
      end
      for (bank = 0; bank < FOLD; bank = bank + 1) begin
        offset = bank[2:0] - ordinal_reg[2:0];
        fold_route[bank*FOLD+leaf] = fold_payload[leaf] && (below == {1'b0, offset});
      end
      below = below + {3'd0, fold_payload[leaf]};
    end
    fold_count = below;
    for (bank = 0; bank < FOLD; bank = bank + 1) begin
      offset = bank[2:0] - ordinal_reg[2:0];
      fold_enable[bank] = ({1'b0, offset} < fold_count);
    end
  end

  always @* begin
    if (dec_init) begin
      ordinal_next = {K_W{1'b0}};
    end else if (split_valid && (split_payload || split_crc)) begin
      ordinal_next = ordinal_reg + 1'b1;
    end else if (fold_valid) begin
      ordinal_next = ordinal_reg + {4'd0, fold_count};
    end else begin
      ordinal_next = ordinal_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ordinal_reg <= {K_W{1'b0}};
    end else begin
      ordinal_reg <= ordinal_next;
    end
  end

  // slot state
  // slot data has no reset because fsl_path keeps every slot dead until dec_init,
  // which rewrites all of it.
  reg [LIST_SIZE*CRC_W-1:0] crc_reg;
  reg [LIST_SIZE*Z_W-1:0] z_reg;
  reg [LIST_SIZE-1:0] failed_reg;
  wire [LIST_SIZE*FOLD-1:0] fold_bits;

  genvar gl;
  generate
    for (gl = 0; gl < LIST_SIZE; gl = gl + 1) begin : g_slot
      wire [SLOT_W-1:0] parent = sel_parent[gl*SLOT_W+:SLOT_W];
      wire branch = sel_branch[gl];
      wire take_row = branch && split_info_reg;
      wire [CRC_W-1:0] parent_crc = crc_reg[parent*CRC_W+:CRC_W];
      wire [Z_W-1:0] parent_z = z_reg[parent*Z_W+:Z_W];
      wire parent_failed = failed_reg[parent];
      wire [CRC_W-1:0] child_crc = parent_crc ^ (take_row ? split_row_reg : {CRC_W{1'b0}});
      wire [Z_W-1:0] child_z = parent_z ^ (take_row ? split_zrow_reg : {Z_W{1'b0}});
      wire child_failed = parent_failed || (split_check_reg && |(child_crc & split_row_reg));

      // fold beat on this slot, u routed into bank order
      reg [CRC_W-1:0] fold_crc;
      reg [Z_W-1:0] fold_z;
      reg [FOLD-1:0] bank_bits;

      always @* begin : fold_apply
        integer leaf;
        integer bank;
        fold_crc = crc_reg[gl*CRC_W+:CRC_W];
        fold_z   = z_reg[gl*Z_W+:Z_W];
        for (leaf = 0; leaf < FOLD; leaf = leaf + 1) begin
          if (fold_payload[leaf] && fold_u[gl*FOLD+leaf]) begin
            fold_z = fold_z ^ fold_zunit[leaf*Z_W+:Z_W];
          end
        end
        for (bank = 0; bank < FOLD; bank = bank + 1) begin
          bank_bits[bank] = fold_enable[bank]
              && |(fold_route[bank*FOLD+:FOLD] & fold_u[gl*FOLD+:FOLD]);
          if (bank_bits[bank]) begin
            fold_crc = fold_crc ^ row_window[bank*CRC_W+:CRC_W];
          end
        end
      end

      assign fold_bits[gl*FOLD+:FOLD] = bank_bits;

      always @(posedge clk) begin
        if (dec_init) begin
          crc_reg[gl*CRC_W+:CRC_W] <= shadow_init;
          z_reg[gl*Z_W+:Z_W] <= {Z_W{1'b0}};
          failed_reg[gl] <= 1'b0;
        end else if (sel_valid) begin
          if (sel_live[gl]) begin
            crc_reg[gl*CRC_W+:CRC_W] <= child_crc;
            z_reg[gl*Z_W+:Z_W] <= child_z;
            failed_reg[gl] <= child_failed;
          end
        end else if (fold_valid) begin
          crc_reg[gl*CRC_W+:CRC_W] <= fold_crc;
          z_reg[gl*Z_W+:Z_W] <= fold_z;
        end
      end
    end
  endgenerate

  // decided bits in ordinal order
  wire [LIST_SIZE-1:0] winner;
  wire [K_MAX-1:0] winner_row;

  fsl_crc_store #(
      .LIST_SIZE(LIST_SIZE),
      .K_MAX(K_MAX)
  ) u_store (
      .clk(clk),
      .rst(rst),
      .dec_init(dec_init),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .sel_live(sel_live),
      .split_info(split_info_reg),
      .split_ordinal(split_ordinal_reg),
      .fold_valid(fold_valid),
      .fold_ordinal(ordinal_reg),
      .fold_enable(fold_enable),
      .fold_bits(fold_bits),
      .winner(winner),
      .winner_row(winner_row)
  );

  // parity-check value
  wire [2:0] pc_pos = mod5(pc_leaf);

  reg [Z_W-1:0] slot_z;

  always @* begin
    slot_z = {Z_W{1'b0}};
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      slot_z = z_reg[l*Z_W+:Z_W];
      pc_value[l] = (DEC_UPLINK != 0) && slot_z[pc_pos];
    end
  end

  // read-out
  fsl_crc_out #(
      .LIST_SIZE(LIST_SIZE),
      .K_MAX(K_MAX)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .readout_start(readout_start),
      .mode(active_mode_reg),
      .a(active_a_reg),
      .k(active_k_reg),
      .crc_len(active_crc_len_reg),
      .rnti(active_rnti_reg),
      .rnti_count(active_rnti_count_reg),
      .live(live),
      .metric(metric),
      .failed(failed_reg),
      .crc_state(crc_reg),
      .winner(winner),
      .winner_row(winner_row),
      .inverse_base(inverse_base),
      .inverse_window(inverse_window),
      .res_valid(res_valid),
      .res_status(res_status),
      .res_payload(res_payload),
      .res_metric(res_metric),
      .res_rnti_index(res_rnti_index),
      .res_check_error(res_check_error)
  );

endmodule
