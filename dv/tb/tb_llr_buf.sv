`timescale 1ns / 1ps

module tb_llr_buf;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // dut, with no job that needs an occasion and no release
  logic [95:0] tdata = '0;
  logic [15:0] tuser = '0;
  logic tlast = 1'b0;
  logic tvalid = 1'b0;
  logic tready;
  logic [95:0] rd_data;
  logic query_held;
  logic query_buffer;
  logic query_complete;
  logic query_bad;
  logic [8:0] query_length;
  logic [15:0] need_seq0;
  logic [15:0] need_seq1;
  logic [15:0] need_seq2;
  logic [15:0] watermark;
  logic watermark_valid;
  logic [31:0] drops;
  logic [7:0] status;
  logic [31:0] seq;
  logic overflow;

  fsl_llr_buf #(
      .BUFFER_LLRS(256)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axis_llr_tdata(tdata),
      .s_axis_llr_tuser(tuser),
      .s_axis_llr_tlast(tlast),
      .s_axis_llr_tvalid(tvalid),
      .s_axis_llr_tready(tready),
      .llr_rd_en(1'b0),
      .llr_rd_buffer(1'b0),
      .llr_rd_addr(8'd0),
      .llr_rd_data(rd_data),
      .occ_query_seq(16'd0),
      .occ_query_held(query_held),
      .occ_query_buffer(query_buffer),
      .occ_query_complete(query_complete),
      .occ_query_bad(query_bad),
      .occ_query_length(query_length),
      .occ_need_seq0(need_seq0),
      .occ_need_seq1(need_seq1),
      .occ_need_seq2(need_seq2),
      .occ_need(3'b000),
      .occ_release_valid(1'b0),
      .occ_release_seq(16'd0),
      .fw_release_valid(1'b0),
      .fw_release_seq(16'd0),
      .occ_watermark(watermark),
      .occ_watermark_valid(watermark_valid),
      .occ_drops(drops),
      .occ_status(status),
      .occ_seq(seq),
      .llr_overflow(overflow)
  );

  // the bench drives and samples on the falling edge, so each value seen is the one that
  // the next rising edge takes
  int errors = 0;
  int cycle = 0;

  always @(negedge clk) cycle <= cycle + 1;

  task automatic check(input logic value, input logic expected, input string what);
    if (value !== expected) begin
      $display("FAIL tb_llr_buf: %s is %b at cycle %0d, expected %b", what, value, cycle, expected);
      errors++;
    end
  endtask

  // one beat, held until the rising edge that accepts it
  task automatic send(input logic [15:0] occasion, input logic last);
    tvalid = 1'b1;
    tuser  = occasion;
    tlast  = last;
    tdata  = {6{occasion}};
    while (!tready) @(negedge clk);
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  task automatic reset_for(input int cycles);
    rst = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      check(tready, 1'b0, "tready in reset");
    end
    rst = 1'b0;
    #0.1;
    check(tready, 1'b1, "tready on the first cycle after reset");
    check(status != 8'd0, 1'b0, "a held buffer after reset");
    check(drops != 32'd0, 1'b0, "a drop counted after reset");
  endtask

  initial begin
    @(negedge clk);
    reset_for(4);

    // a gap in tvalid inside an occasion keeps the ready high until its last beat
    send(16'd1, 1'b0);
    send(16'd1, 1'b1);
    check(tready, 1'b1, "tready with one buffer free");
    send(16'd2, 1'b0);
    repeat (3) begin
      check(tready, 1'b1, "tready in a gap inside an occasion");
      @(negedge clk);
    end
    check(status == 8'h13, 1'b1, "occasion 2 arriving into buffer 1");
    check(tready, 1'b1, "tready before the second beat");
    send(16'd2, 1'b0);
    check(tready, 1'b1, "tready before the last beat");
    send(16'd2, 1'b1);
    repeat (3) begin
      check(tready, 1'b0, "tready with both buffers held");
      @(negedge clk);
    end
    check(status == 8'h33, 1'b1, "both occasions held and complete");

    // reset in mid-occasion
    reset_for(3);
    send(16'd3, 1'b0);
    reset_for(1);

    // a one-beat occasion waiting for its judgement needs both buffers free
    send(16'd5, 1'b1);
    check(tready, 1'b1, "tready after a one-beat occasion with both buffers free");
    send(16'd6, 1'b1);
    check(tready, 1'b0, "tready after a one-beat occasion with one buffer free");
    @(negedge clk);
    check(tready, 1'b0, "tready with both buffers held by one-beat occasions");
    check(status == 8'h33, 1'b1, "two one-beat occasions held");

    // the same with a duplicate, which is dropped and leaves the buffer free
    reset_for(2);
    send(16'd7, 1'b1);
    send(16'd7, 1'b1);
    check(tready, 1'b0, "tready while a duplicate waits for its judgement");
    @(negedge clk);
    check(tready, 1'b1, "tready after a dropped one-beat occasion");
    check(drops == 32'd1, 1'b1, "the duplicate counted as a drop");
    check(status == 8'h03, 1'b1, "only the first of the duplicates held");

    if (errors == 0) $display("PASS tb_llr_buf");
    else $display("FAIL tb_llr_buf: %0d errors", errors);
    $finish;
  end

endmodule
