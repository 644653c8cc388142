module fsl_ram_chk #(
    parameter DEPTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic read,
    input logic [ADDR_W-1:0] read_addr,
    input logic write,
    input logic [ADDR_W-1:0] write_addr
);

  logic armed = 1'b0;

  // The wrapper has no reset, so the first edge, which still sees the random start
  // state of the logic in front, is not checked.
  always @(posedge clk) begin
    armed <= 1'b1;
  end

  // addresses past the depth would alias in the tiled macros
  a_read_in_range :
  assert property (@(posedge clk) armed && read |-> int'(read_addr) < DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) armed && write |-> int'(write_addr) < DEPTH);

endmodule

bind fsl_ram_sp fsl_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fsl_ram_chk (
    .clk(clk),
    .read(ce),
    .read_addr(addr),
    .write(ce && we),
    .write_addr(addr)
);

bind fsl_ram_1r1w fsl_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fsl_ram_chk (
    .clk(clk),
    .read(re),
    .read_addr(raddr),
    .write(we),
    .write_addr(waddr)
);

bind fsl_ram_sp_packed fsl_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fsl_ram_chk (
    .clk(clk),
    .read(ce),
    .read_addr(addr),
    .write(ce && we),
    .write_addr(addr)
);
