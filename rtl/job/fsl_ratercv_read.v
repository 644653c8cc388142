`include "fsl_defs.vh"

module fsl_ratercv_read (
    input clk,
    input rst,
    input setup,
    input [13:0] base,
    input [`FSL_E_W-1:0] length,
    input reg_wise,
    input interleaved,
    input [1:0] duration,
    input [7:0] symbol_regs,
    input [1:0] bundle,
    input [5:0] bundle_count,
    output [5:0] bundle_index,
    input [9:0] bundle_entry,
    input step,
    output [13:0] addr,
    output [4:0] count,
    output last
);

  localparam [13:0] REG_LLRS = 14'd18;

  reg [13:0] addr_reg;
  reg [`FSL_E_W-1:0] left_reg;
  reg second_reg;
  reg [13:0] reg_addr_reg;
  reg [13:0] symbol_addr_reg;
  reg [7:0] rb_reg;
  reg [1:0] symbol_reg;
  reg [5:0] index_reg;
  reg [2:0] part_reg;
  reg [13:0] next_bundle_addr_reg;

  // resource blocks per bundle and the llr strides of a block and of a bundle
  wire [2:0] bundle_size = (bundle == 2'd0) ? 3'd2 : ((bundle == 2'd1) ? 3'd3 : 3'd6);
  wire [2:0] bundle_blocks = (duration == 2'd1) ? bundle_size
                           : ((duration == 2'd2) ? {1'b0, bundle_size[2:1]}
                                                 : ((bundle_size == 3'd6) ? 3'd2 : 3'd1));
  wire [13:0] rb_stride = (duration == 2'd3) ? 14'd54 : ((duration == 2'd2) ? 14'd36 : 14'd18);
  wire [13:0] bundle_stride = (bundle == 2'd0) ? 14'd36 : ((bundle == 2'd1) ? 14'd54 : 14'd108);

  wire rb_last = (rb_reg == symbol_regs - 8'd1);
  wire symbol_last = (symbol_reg == duration - 2'd1);
  wire part_last = (part_reg == bundle_blocks - 3'd1);
  wire index_last = (index_reg == bundle_count - 6'd1);
  wire group_last = interleaved ? (part_last && index_last) : rb_last;

  // the bundle after this register's, looked up a cycle ahead
  assign bundle_index = setup ? 6'd0 : ((part_last && !index_last) ? index_reg + 6'd1 : 6'd0);
  wire [13:0] bundle_offset = {4'd0, bundle_entry} * bundle_stride;

  // contiguous run, or two reads per reg (16 then 2)
  assign addr = reg_wise ? (second_reg ? reg_addr_reg + 14'd16 : reg_addr_reg) : addr_reg;
  assign count = reg_wise ? (second_reg ? 5'd2 : 5'd16)
                          : ((left_reg > 14'd16) ? 5'd16 : left_reg[4:0]);
  assign last = reg_wise ? (second_reg && group_last && symbol_last) : (left_reg <= 14'd16);

  always @(posedge clk) begin
    if (rst) begin
      addr_reg <= 14'd0;
      left_reg <= {`FSL_E_W{1'b0}};
      second_reg <= 1'b0;
      reg_addr_reg <= 14'd0;
      symbol_addr_reg <= 14'd0;
      rb_reg <= 8'd0;
      symbol_reg <= 2'd0;
      index_reg <= 6'd0;
      part_reg <= 3'd0;
      next_bundle_addr_reg <= 14'd0;
    end else if (setup) begin
      addr_reg <= base;
      left_reg <= length;
      second_reg <= 1'b0;
      reg_addr_reg <= interleaved ? base + bundle_offset : base;
      symbol_addr_reg <= base;
      rb_reg <= 8'd0;
      symbol_reg <= 2'd0;
      index_reg <= 6'd0;
      part_reg <= 3'd0;
    end else if (step) begin
      addr_reg   <= addr_reg + 14'd16;
      left_reg   <= left_reg - 14'd16;
      second_reg <= !second_reg;
      if (!second_reg) begin
        next_bundle_addr_reg <= bundle_offset;
      end else if (interleaved) begin
        if (!part_last) begin
          part_reg <= part_reg + 3'd1;
          reg_addr_reg <= reg_addr_reg + rb_stride;
        end else if (!index_last) begin
          part_reg <= 3'd0;
          index_reg <= index_reg + 6'd1;
          reg_addr_reg <= symbol_addr_reg + next_bundle_addr_reg;
        end else begin
          part_reg <= 3'd0;
          index_reg <= 6'd0;
          symbol_reg <= symbol_reg + 2'd1;
          symbol_addr_reg <= symbol_addr_reg + REG_LLRS;
          reg_addr_reg <= symbol_addr_reg + REG_LLRS + next_bundle_addr_reg;
        end
      end else if (rb_last) begin
        rb_reg <= 8'd0;
        symbol_reg <= symbol_reg + 2'd1;
        symbol_addr_reg <= symbol_addr_reg + REG_LLRS;
        reg_addr_reg <= symbol_addr_reg + REG_LLRS;
      end else begin
        rb_reg <= rb_reg + 8'd1;
        reg_addr_reg <= reg_addr_reg + rb_stride;
      end
    end
  end

endmodule
