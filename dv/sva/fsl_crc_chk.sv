`include "fsl_defs.vh"

module fsl_crc_chk #(
    parameter LIST_SIZE  = 8,
    parameter DEC_UPLINK = 0,
    parameter K_MAX      = `FSL_K_MAX,
    parameter TABLE_AW   = $clog2((K_MAX + `FSL_FOLD_LEAVES - 1) / `FSL_FOLD_LEAVES + 1) + 1
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         load_start,
    input logic [                         `FSL_A_W-1:0] load_a,
    input logic [                         `FSL_K_W-1:0] load_k,
    input logic [                                  4:0] load_crc_len,
    input logic                                         crc_ready,
    input logic                                         dec_init,
    input logic                                         split_valid,
    input logic [                 `FSL_LEAF_TYPE_W-1:0] split_ltype,
    input logic                                         sel_valid,
    input logic                                         fold_valid,
    input logic [`FSL_FOLD_LEAVES*`FSL_LEAF_TYPE_W-1:0] fold_ltype,
    input logic [                        LIST_SIZE-1:0] pc_value,
    input logic [                         `FSL_K_W-1:0] row_ordinal,
    input logic                                         scanning,
    input logic                                         decoding,
    input logic                                         table_read,
    input logic [                         TABLE_AW-1:0] table_read_addr,
    input logic                                         table_write,
    input logic [                         TABLE_AW-1:0] table_write_addr,
    input logic                                         active_side,
    input logic                                         readout_start,
    input logic [                         `FSL_A_W-1:0] active_a,
    input logic [                         `FSL_K_W-1:0] active_k,
    input logic                                         res_valid,
    input logic [                    `FSL_STATUS_W-1:0] res_status,
    input logic [                       `FSL_A_MAX-1:0] res_payload,
    input logic [                        `FSL_PM_W-1:0] res_metric,
    input logic [                  `FSL_RNTI_IDX_W-1:0] res_rnti_index,
    input logic                                         res_check_error
);

  localparam int TYPE_W = `FSL_LEAF_TYPE_W;
  localparam logic [`FSL_K_W-1:0] WIDE_K = 8'd164;

  // cycles to crc_ready and to res_valid
  logic [8:0] build_due;
  logic [6:0] out_due;
  logic reading;
  logic started;

  always_ff @(posedge clk) begin
    if (rst) begin
      started <= 1'b0;
    end else if (dec_init) begin
      started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      build_due <= '0;
    end else if (load_start) begin
      build_due <= 9'(load_a) + 9'd26;
    end else if (build_due != '0) begin
      build_due <= build_due - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_due <= '0;
      reading <= 1'b0;
    end else if (readout_start) begin
      out_due <= 7'd6 + 7'(active_k[`FSL_K_W-1:3]) + 7'(|active_k[2:0]);
      reading <= 1'b1;
    end else begin
      if (out_due != '0) out_due <= out_due - 1'b1;
      if (res_valid) reading <= 1'b0;
    end
  end

  // information leaves decided since dec_init, counted from the leaf types alone
  logic [`FSL_K_W-1:0] decided;

  function automatic logic [`FSL_K_W-1:0] fold_payloads();
    logic [`FSL_K_W-1:0] count = '0;
    for (int i = 0; i < `FSL_FOLD_LEAVES; i++) begin
      if (fold_ltype[i*TYPE_W+:TYPE_W] == `FSL_LEAF_PAYLOAD) count++;
    end
    return count;
  endfunction

  always_ff @(posedge clk) begin
    if (rst || dec_init) begin
      decided <= '0;
    end else if (split_valid && split_ltype inside {`FSL_LEAF_PAYLOAD, `FSL_LEAF_CRC, `FSL_LEAF_CRC_MASKED}) begin
      decided <= decided + 1'b1;
    end else if (fold_valid) begin
      decided <= decided + fold_payloads();
    end
  end

  function automatic bit fold_types_ok();
    logic [TYPE_W-1:0] leaf_type;
    for (int i = 0; i < `FSL_FOLD_LEAVES; i++) begin
      leaf_type = fold_ltype[i*TYPE_W+:TYPE_W];
      if (leaf_type != `FSL_LEAF_FROZEN && leaf_type != `FSL_LEAF_PAYLOAD) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the recheck agrees with the decision
  a_recheck :
  assert property (@(posedge clk) disable iff (rst) res_valid |-> !res_check_error);

  // table build and its limits
  a_crc_len :
  assert property (@(posedge clk) disable iff (rst)
      load_start |-> load_crc_len inside {5'd0, 5'd6, 5'd11, 5'd24});
  a_wide_rows :
  assert property (@(posedge clk) disable iff (rst)
      load_start && load_crc_len > 5'd11 |-> load_k <= WIDE_K);
  a_scan_time :
  assert property (@(posedge clk) disable iff (rst) crc_ready |-> !scanning);

  // the row table is read in ordinal order, one consecutive window per decision
  a_row_order :
  assert property (@(posedge clk) disable iff (rst) started |-> row_ordinal == decided);
  a_all_rows :
  assert property (@(posedge clk) disable iff (rst) readout_start |-> row_ordinal == active_k);
  a_rows :
  assert property (@(posedge clk) disable iff (rst)
      load_start && load_crc_len != 5'd0 |-> load_a <= `FSL_A_W'(`FSL_A_MAX));
  a_k_range :
  assert property (@(posedge clk) disable iff (rst) load_start |-> load_k <= `FSL_K_W'(K_MAX));
  a_build_time :
  assert property (@(posedge clk) disable iff (rst) build_due > 9'd1 |-> !crc_ready);
  a_build_done :
  assert property (@(posedge clk) disable iff (rst) build_due == 9'd1 |-> crc_ready);
  a_init_ready :
  assert property (@(posedge clk) disable iff (rst) dec_init |-> crc_ready);

  // The row table ram holds both sides. Its read output is defined only after a read,
  // so every decision needs a read on the cycle before, at the word after its own.
  logic built;
  logic read_before;
  logic [TABLE_AW-1:0] read_addr_before;
  logic [TABLE_AW-1:0] read_addr_expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      built <= 1'b0;
    end else if (load_start) begin
      built <= 1'b1;
    end else if (dec_init) begin
      built <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    read_before <= table_read;
    read_addr_before <= table_read_addr;
  end

  assign read_addr_expected = {active_side, (TABLE_AW - 1)'(row_ordinal[`FSL_K_W-1:3]) + 1'b1};

  a_table_build_per_init :
  assert property (@(posedge clk) disable iff (rst) dec_init |-> built);
  a_table_no_write_on_init :
  assert property (@(posedge clk) disable iff (rst) dec_init |-> !table_write);
  a_table_read_write_apart :
  assert property (@(posedge clk) disable iff (rst)
      table_read && table_write |-> table_read_addr != table_write_addr);
  a_table_read_ahead :
  assert property (@(posedge clk) disable iff (rst)
      split_valid || fold_valid |-> read_before && decoding);
  a_table_read_word :
  assert property (@(posedge clk) disable iff (rst)
      decoding && read_before |-> read_addr_before == read_addr_expected);

  // strobe exclusion
  a_fold_alone :
  assert property (@(posedge clk) disable iff (rst)
      fold_valid |-> !split_valid && !sel_valid && !dec_init);
  a_fold_after_split :
  assert property (@(posedge clk) disable iff (rst) split_valid |=> !fold_valid ##1 !fold_valid);
  a_sel_alone :
  assert property (@(posedge clk) disable iff (rst) sel_valid |-> !dec_init);
  a_fold_types :
  assert property (@(posedge clk) disable iff (rst) fold_valid |-> fold_types_ok());
  a_quiet_readout :
  assert property (@(posedge clk) disable iff (rst)
      reading && !res_valid |-> !split_valid && !sel_valid && !fold_valid && !dec_init && !readout_start);

  // result timing and content
  a_readout_after_init :
  assert property (@(posedge clk) disable iff (rst) readout_start |-> started);
  a_out_time :
  assert property (@(posedge clk) disable iff (rst) res_valid == (out_due == 7'd1));
  a_out_pulse :
  assert property (@(posedge clk) disable iff (rst) res_valid |=> !res_valid);
  a_out_status :
  assert property (@(posedge clk) disable iff (rst)
      res_valid |-> res_status == `FSL_STATUS_FOUND || res_status == `FSL_STATUS_NOT_FOUND);
  a_not_found_empty :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && res_status == `FSL_STATUS_NOT_FOUND |-> res_payload == '0 && res_metric == '0 && res_rnti_index == '0);
  a_payload_width :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && active_a < `FSL_A_W'(`FSL_A_MAX) |-> (res_payload >> active_a) == '0);
  if (DEC_UPLINK == 0) begin : g_no_pc
    a_no_pc :
    assert property (@(posedge clk) disable iff (rst) pc_value == '0);
  end else begin : g_pc
    a_pc_known :
    assert property (@(posedge clk) disable iff (rst) started |-> !$isunknown(pc_value));
  end

  c_found :
  cover property (@(posedge clk) res_valid && res_status == `FSL_STATUS_FOUND);
  c_not_found :
  cover property (@(posedge clk) res_valid && res_status == `FSL_STATUS_NOT_FOUND);
  c_second_rnti :
  cover property (@(posedge clk) res_valid && res_status == `FSL_STATUS_FOUND && res_rnti_index != '0);

endmodule

bind fsl_crc fsl_crc_chk #(
    .LIST_SIZE(LIST_SIZE),
    .DEC_UPLINK(DEC_UPLINK),
    .K_MAX(K_MAX)
) u_fsl_crc_chk (
    .clk(clk),
    .rst(rst),
    .load_start(load_start),
    .load_a(load_a),
    .load_k(load_k),
    .load_crc_len(load_crc_len),
    .crc_ready(crc_ready),
    .dec_init(dec_init),
    .split_valid(split_valid),
    .split_ltype(split_ltype),
    .sel_valid(sel_valid),
    .fold_valid(fold_valid),
    .fold_ltype(fold_ltype),
    .pc_value(pc_value),
    .row_ordinal(ordinal_reg),
    .scanning(u_table.scanning_reg),
    .decoding(decoding_reg),
    .table_read(u_table.u_rows.re),
    .table_read_addr(u_table.u_rows.raddr),
    .table_write(u_table.u_rows.we),
    .table_write_addr(u_table.u_rows.waddr),
    .active_side(u_table.active_side_reg),
    .readout_start(readout_start),
    .active_a(active_a_reg),
    .active_k(active_k_reg),
    .res_valid(res_valid),
    .res_status(res_status),
    .res_payload(res_payload),
    .res_metric(res_metric),
    .res_rnti_index(res_rnti_index),
    .res_check_error(res_check_error)
);
