`include "fsl_defs.vh"

module fsl_pe_path #(
    parameter DEC_N_MAX = 512,
    parameter SRAM_AW   = 3
) (
    input clk,
    input rst,

    input [`FSL_OP_W-1:0] op,
    input [3:0] stage,

    // f and g
    input fg_load_reg,
    input fg_load_upper,
    input fg_load_lower,
    input fg_compute,
    input fg_use_chan,
    input fg_done,
    input sram_ce,
    input sram_we,
    input [SRAM_AW-1:0] sram_addr,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_upper,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] ch_lower,
    input [`FSL_PE_COUNT-1:0] beta,

    // operands through the read crossbar
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_upper,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_lower,
    input [`FSL_PE_COUNT*`FSL_LLR_W-1:0] xbar_sram,
    output reg [`FSL_PE_COUNT*`FSL_LLR_W-1:0] view_upper,
    output reg [`FSL_PE_COUNT*`FSL_LLR_W-1:0] view_lower,
    output [`FSL_PE_COUNT*`FSL_LLR_W-1:0] sram_rdata,
    output [$clog2(DEC_N_MAX)-1:0] write_stage,

    // node registers
    input node_load,
    output reg [`FSL_PE_COUNT*`FSL_LLR_W-1:0] node_llr
);

  localparam N_LOG_MAX = $clog2(DEC_N_MAX);
  localparam PE = `FSL_PE_COUNT;
  localparam LLR_W = `FSL_LLR_W;
  localparam VEC_W = PE * LLR_W;
  localparam MAG_W = 8;
  localparam REG_LLRS = 127;
  localparam SRAM_DEPTH = (DEC_N_MAX >= 256) ? DEC_N_MAX / 64 - 2 : 0;
  localparam READ_STAGES = `FSL_NODE_LOG_MAX;
  localparam WRITE_PARTS = (N_LOG_MAX > `FSL_NODE_LOG_MAX) ? N_LOG_MAX : `FSL_NODE_LOG_MAX + 1;

  function automatic [MAG_W-1:0] mag_of;
    input [LLR_W-1:0] value;
    begin
      mag_of = value[LLR_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // min-sum f, magnitude capped at the llr maximum
  function automatic [LLR_W-1:0] f_op;
    input [LLR_W-1:0] a;
    input [LLR_W-1:0] b;
    reg [MAG_W-1:0] mag_a;
    reg [MAG_W-1:0] mag_b;
    reg [MAG_W-1:0] low;
    begin
      mag_a = mag_of(a);
      mag_b = mag_of(b);
      low   = (mag_a < mag_b) ? mag_a : mag_b;
      if (low > `FSL_LLR_MAX) low = `FSL_LLR_MAX;
      f_op = (a[LLR_W-1] ^ b[LLR_W-1]) ? (~low + 1'b1) : low;
    end
  endfunction

  function automatic [LLR_W-1:0] g_op;
    input [LLR_W-1:0] a;
    input [LLR_W-1:0] b;
    input bit_u;
    reg signed [LLR_W+1:0] wide_a;
    reg signed [LLR_W+1:0] wide_b;
    reg signed [LLR_W+1:0] sum;
    begin
      wide_a = {{2{a[LLR_W-1]}}, a};
      wide_b = {{2{b[LLR_W-1]}}, b};
      sum = bit_u ? (wide_b - wide_a) : (wide_b + wide_a);
      if (sum > $signed(10'sd127)) g_op = 8'sd127;
      else if (sum < $signed(-10'sd127)) g_op = -8'sd127;
      else g_op = sum[LLR_W-1:0];
    end
  endfunction

  // path state
  // packed, so that synthesis never takes the stage registers for a memory
  reg [REG_LLRS*LLR_W-1:0] stage_llr;
  reg [VEC_W-1:0] operand_upper;
  reg [VEC_W-1:0] operand_lower;

  // own-bank stage selects, a cycle ahead of the read
  wire is_fg_op = (op == `FSL_OP_F) || (op == `FSL_OP_G);
  wire [3:0] read_stage_next = !is_fg_op ? stage + 4'd1 : (fg_done ? stage - 4'd1 : stage);

  reg [READ_STAGES-1:0] read_stage_reg;
  reg [WRITE_PARTS-1:0] write_stage_reg;

  always @(posedge clk) begin : b_select
    integer part;
    for (part = 0; part < READ_STAGES; part = part + 1) begin
      read_stage_reg[part] <= ({28'd0, read_stage_next} == part + 1);
    end
    for (part = 0; part < WRITE_PARTS; part = part + 1) begin
      write_stage_reg[part] <= ({28'd0, stage} == part + 1);
    end
  end

  // upper and lower halves of the source stage
  always @* begin : b_view
    integer view_stage;
    integer element;
    integer half;
    view_upper = {VEC_W{1'b0}};
    view_lower = {VEC_W{1'b0}};
    for (view_stage = 1; view_stage <= READ_STAGES; view_stage = view_stage + 1) begin
      half = 1 << (view_stage - 1);
      for (element = 0; element < half; element = element + 1) begin
        view_upper[element*LLR_W+:LLR_W] = view_upper[element*LLR_W+:LLR_W] |
            ({LLR_W{read_stage_reg[view_stage-1]}} &
             stage_llr[((1<<view_stage)-1+element)*LLR_W+:LLR_W]);
        view_lower[element*LLR_W+:LLR_W] = view_lower[element*LLR_W+:LLR_W] |
            ({LLR_W{read_stage_reg[view_stage-1]}} &
             stage_llr[((1<<view_stage)-1+half+element)*LLR_W+:LLR_W]);
      end
    end
  end

  // node registers: a node takes the llrs that the f or g just before it wrote into
  // its own bank, so those results are kept here as well. The root is never a node.
  wire dest_reg = (stage <= 4'd7);

  // processing elements
  reg [VEC_W-1:0] pe_out;

  always @* begin : b_pe
    integer element;
    reg [LLR_W-1:0] in_a;
    reg [LLR_W-1:0] in_b;
    for (element = 0; element < PE; element = element + 1) begin
      in_a = fg_use_chan ? ch_upper[element*LLR_W+:LLR_W] : operand_upper[element*LLR_W+:LLR_W];
      in_b = fg_use_chan ? ch_lower[element*LLR_W+:LLR_W] : operand_lower[element*LLR_W+:LLR_W];
      if (op == `FSL_OP_G) begin
        pe_out[element*LLR_W+:LLR_W] = g_op(in_a, in_b, beta[element]);
      end else begin
        pe_out[element*LLR_W+:LLR_W] = f_op(in_a, in_b);
      end
    end
  end

  // operands, stage registers and node registers
  always @(posedge clk) begin : b_stage_write
    integer element;
    integer part;
    if (fg_load_reg) begin
      operand_upper <= xbar_upper;
      operand_lower <= xbar_lower;
    end else if (fg_load_upper) begin
      operand_upper <= xbar_sram;
    end else if (fg_load_lower) begin
      operand_lower <= xbar_sram;
    end

    // a compute never falls on the first step, so the write stage is already registered
    if (fg_compute) begin
      for (part = 0; part <= `FSL_NODE_LOG_MAX; part = part + 1) begin
        if (write_stage_reg[part]) begin
          for (element = 0; element < (1 << part); element = element + 1) begin
            stage_llr[((1<<part)-1+element)*LLR_W+:LLR_W] <= pe_out[element*LLR_W+:LLR_W];
          end
        end
      end
    end

    if (fg_compute && dest_reg) begin
      node_llr <= pe_out;
    end
  end

  // stage bank for stages of 128 llrs and more
  generate
    if (SRAM_DEPTH > 0) begin : g_bank
      reg [VEC_W-1:0] result;

      always @(posedge clk) begin
        if (fg_compute && !dest_reg) begin
          result <= pe_out;
        end
      end

      fsl_ram_sp #(
          .WIDTH(VEC_W),
          .DEPTH(SRAM_DEPTH)
      ) u_bank (
          .clk(clk),
          .ce(sram_ce),
          .we(sram_we),
          .addr(sram_addr[$clog2(SRAM_DEPTH)-1:0]),
          .wdata(result),
          .rdata(sram_rdata)
      );
    end else begin : g_no_bank
      wire unused_sram = sram_ce ^ sram_we ^ (^sram_addr);

      assign sram_rdata = {VEC_W{1'b0}};
    end
  endgenerate

  assign write_stage = write_stage_reg[N_LOG_MAX-1:0];

endmodule
