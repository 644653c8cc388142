module fsl_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH) + 1
) (
    input clk,
    input rst,

    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data,
    output [WIDTH-1:0] m_data_next,

    output [COUNT_W-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam USE_RAM = (WIDTH * DEPTH > 4096);

  wire push;
  wire pop;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg full_reg;

  // rst gates ready directly, so nothing is accepted even before the first reset edge
  assign s_ready = !rst && !full_reg;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign count = count_reg;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      full_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      // depth is a power of two, so the top count bit alone means full
      full_reg  <= count_next[COUNT_W-1];
    end
  end

  generate
    if (!USE_RAM) begin : g_flops
      reg [WIDTH-1:0] storage[0:DEPTH-1];
      reg [PTR_W-1:0] write_ptr_reg;
      reg [PTR_W-1:0] read_ptr_reg;
      reg valid_reg;
      wire [PTR_W-1:0] read_ptr_after;
      wire [WIDTH-1:0] head_kept;
      wire [WIDTH-1:0] head_after;

      assign m_valid = valid_reg;
      assign m_data = storage[read_ptr_reg];

      // Head of the next cycle. The storage is read only at register addresses, and pop
      // selects after the reads, because the formal flow sees a loop through the storage
      // when a read address depends on m_data.
      assign read_ptr_after = read_ptr_reg + 1'b1;
      assign head_kept = (push && (write_ptr_reg == read_ptr_reg)) ? s_data : m_data;
      assign head_after = (push && (write_ptr_reg == read_ptr_after)) ? s_data :
          storage[read_ptr_after];
      assign m_data_next = rst ? storage[0] : (pop ? head_after : head_kept);

      always @(posedge clk) begin
        if (push) begin
          storage[write_ptr_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg <= {PTR_W{1'b0}};
          read_ptr_reg <= {PTR_W{1'b0}};
          valid_reg <= 1'b0;
        end else begin
          if (push) begin
            write_ptr_reg <= write_ptr_reg + 1'b1;
          end
          if (pop) begin
            read_ptr_reg <= read_ptr_reg + 1'b1;
          end
          valid_reg <= (count_next != {COUNT_W{1'b0}});
        end
      end
    end else begin : g_ram
      // The RAM answers one cycle after a read, so a two-entry output buffer sits in front
      // of m_data. A push goes straight to the buffer while the RAM holds nothing and the
      // buffer has room, and the RAM is read ahead whenever it holds words and the buffer
      // will have room. Then the buffer and the read in flight hold two words whenever the
      // RAM holds any, and m_valid is high whenever count is not zero.
      reg [PTR_W-1:0] ram_write_ptr_reg;
      reg [PTR_W-1:0] ram_read_ptr_reg;
      reg [COUNT_W-1:0] ram_count_reg;
      reg [COUNT_W-1:0] ram_count_next;
      reg in_flight_reg;
      reg [WIDTH-1:0] buffer_reg[0:1];
      reg buffer_write_ptr_reg;
      reg buffer_read_ptr_reg;
      reg [1:0] buffer_count_reg;
      reg [1:0] buffer_count_next;
      wire [1:0] buffer_left;
      wire ram_empty;
      wire bypass;
      wire ram_write;
      wire ram_read;
      wire [WIDTH-1:0] ram_rdata;

      assign m_valid = (buffer_count_reg != 2'd0);
      assign m_data = buffer_reg[buffer_read_ptr_reg];

      // routing
      assign buffer_left = buffer_count_reg + {1'b0, in_flight_reg} - {1'b0, pop};
      assign ram_empty = (ram_count_reg == {COUNT_W{1'b0}});
      assign bypass = push && ram_empty && (buffer_left != 2'd2);
      assign ram_write = push && !bypass;
      assign ram_read = !ram_empty && (buffer_left != 2'd2);

      fsl_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .re(ram_read),
          .raddr(ram_read_ptr_reg),
          .rdata(ram_rdata),
          .we(ram_write),
          .waddr(ram_write_ptr_reg),
          .wdata(s_data)
      );

      always @(*) begin
        ram_count_next = ram_count_reg;
        if (ram_write && !ram_read) begin
          ram_count_next = ram_count_reg + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_next = ram_count_reg - 1'b1;
        end
      end

      always @(*) begin
        buffer_count_next = buffer_left + {1'b0, bypass};
      end

      // head of the next cycle, each slot with this cycle's fill and read at a fixed index
      wire buffer_read_ptr_next = !rst && (buffer_read_ptr_reg ^ pop);
      wire bypass_slot = buffer_write_ptr_reg ^ in_flight_reg;
      wire [WIDTH-1:0] slot0_next = (in_flight_reg && !buffer_write_ptr_reg) ? ram_rdata :
          ((bypass && !bypass_slot) ? s_data : buffer_reg[0]);
      wire [WIDTH-1:0] slot1_next = (in_flight_reg && buffer_write_ptr_reg) ? ram_rdata :
          ((bypass && bypass_slot) ? s_data : buffer_reg[1]);

      assign m_data_next = buffer_read_ptr_next ? slot1_next : slot0_next;

      // output buffer fill, the older word first
      always @(posedge clk) begin
        if (in_flight_reg) begin
          buffer_reg[buffer_write_ptr_reg] <= ram_rdata;
        end
        if (bypass) begin
          buffer_reg[buffer_write_ptr_reg^in_flight_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          ram_write_ptr_reg <= {PTR_W{1'b0}};
          ram_read_ptr_reg <= {PTR_W{1'b0}};
          ram_count_reg <= {COUNT_W{1'b0}};
          in_flight_reg <= 1'b0;
          buffer_write_ptr_reg <= 1'b0;
          buffer_read_ptr_reg <= 1'b0;
          buffer_count_reg <= 2'd0;
        end else begin
          if (ram_write) begin
            ram_write_ptr_reg <= ram_write_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            ram_read_ptr_reg <= ram_read_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_next;
          in_flight_reg <= ram_read;
          buffer_write_ptr_reg <= buffer_write_ptr_reg ^ in_flight_reg ^ bypass;
          if (pop) begin
            buffer_read_ptr_reg <= !buffer_read_ptr_reg;
          end
          buffer_count_reg <= buffer_count_next;
        end
      end
    end
  endgenerate

endmodule
