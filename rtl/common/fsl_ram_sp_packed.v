module fsl_ram_sp_packed #(
    parameter WIDTH  = 7,
    parameter DEPTH  = 1024,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

`ifdef FSL_ASAP7_MACROS
  // several words in each fakeregfile_128x64 word; a wider word goes to fsl_ram_sp
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam WIDE = (WIDTH > MACRO_WIDTH);
  localparam MAPPED = (WIDTH * DEPTH > 4096) && !WIDE;

  function integer select_width;
    input integer slot_width;
    begin
      select_width = 0;
      while ((slot_width << (select_width + 1)) <= MACRO_WIDTH) begin
        select_width = select_width + 1;
      end
    end
  endfunction

  localparam SELECT_W = select_width(WIDTH);
  localparam SLOTS = 1 << SELECT_W;
  localparam SLOT_W = (SELECT_W > 0) ? SELECT_W : 1;
  localparam PACKED_ADDR_W = ADDR_W - SELECT_W;
  localparam PACKED_WORDS = (DEPTH + SLOTS - 1) / SLOTS;
  localparam ROWS = (PACKED_WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PACKED_W = SLOTS * WIDTH;
`else
  localparam WIDE = 0;
  localparam MAPPED = 0;
`endif

  generate
    if (WIDE) begin : g_wide
      fsl_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .ce(ce),
          .we(we),
          .addr(addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else if (!MAPPED) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // a write also returns the old word, as the macros do
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            memory[addr] <= wdata;
          end
          rdata_reg <= memory[addr];
        end
      end

      assign rdata = rdata_reg;
    end

`ifdef FSL_ASAP7_MACROS
    if (MAPPED) begin : g_macros
      // A word is written alone into its slot through the write mask, and a read takes the
      // whole packed word. Both ports share the address, so a write returns the old word.
      // rdata is defined only in the cycle after a read, because the macros do not hold it.
      wire [PACKED_ADDR_W-1:0] packed_word;
      wire [SLOT_W-1:0] slot;
      reg [SLOT_W-1:0] slot_reg;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] row_reg;
      wire [MACRO_WIDTH-1:0] wide_wdata;
      wire [MACRO_WIDTH-1:0] wide_mask;
      wire [PACKED_W-1:0] slot_mask;
      wire [ROWS*MACRO_WIDTH-1:0] wide_rdata;
      wire [MACRO_WIDTH-1:0] row_rdata;
      genvar slot_index;
      genvar row_index;

      // slot and packed word
      if (SELECT_W > 0) begin : g_slots
        assign slot = addr[SELECT_W-1:0];
        assign packed_word = addr[ADDR_W-1:SELECT_W];
      end else begin : g_one_slot
        assign slot = 1'b0;
        assign packed_word = addr;
      end

      if (PACKED_ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = packed_word[MACRO_ADDR_W-1:0];
        assign row = packed_word[PACKED_ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - PACKED_ADDR_W) {1'b0}}, packed_word};
        assign row = {ROW_W{1'b0}};
      end

      // Write data goes to every slot and the mask picks one. The mask is gated with we, so
      // that wrappers whose low address bits are equal do not share one mask net, which
      // would drive the mask pins of all their macros unbuffered until placement.
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_mask
        assign slot_mask[slot_index*WIDTH+:WIDTH] = {WIDTH{we && slot == slot_index}};
      end

      if (MACRO_WIDTH > PACKED_W) begin : g_pad
        assign wide_wdata = {{(MACRO_WIDTH - PACKED_W) {1'b0}}, {SLOTS{wdata}}};
        assign wide_mask  = {{(MACRO_WIDTH - PACKED_W) {1'b0}}, slot_mask};
      end else begin : g_no_pad
        assign wide_wdata = {SLOTS{wdata}};
        assign wide_mask  = slot_mask;
      end

      // read slot select
      always @(posedge clk) begin
        if (ce) begin
          slot_reg <= slot;
          row_reg  <= row;
        end
      end

      assign row_rdata = wide_rdata[row_reg*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata = row_rdata[slot_reg*WIDTH+:WIDTH];

      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire tile_ce = ce && (row == row_index);

        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(tile_ce),
            .raddr_in(macro_addr),
            .rdata_out(wide_rdata[row_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(clk),
            .wen_in(tile_ce && we),
            .waddr_in(macro_addr),
            .wdata_in(wide_wdata),
            .wmask_in(wide_mask)
        );
      end
    end
`endif
  endgenerate

endmodule
