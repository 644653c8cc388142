module fsl_llr_buf_store #(
    parameter BEATS  = 1024,
    parameter BEAT_W = $clog2(BEATS)
) (
    input wire clk,
    input wire rst,

    input wire write,
    input wire write_buffer,
    input wire [BEAT_W-1:0] write_beat,
    input wire [95:0] write_data,

    input wire read,
    input wire read_buffer,
    input wire [BEAT_W+3:0] read_offset,
    output reg [95:0] read_data
);

  localparam WORDS = BEATS / 2;
  localparam WORD_W = BEAT_W - 1;
  localparam LANE_W = 6;
  localparam LANES = 16;

  integer lane;
  reg [4:0] source_lane;

  // beat b sits in bank b mod 2 at word b / 2, so two banks give any 32 consecutive LLRs
  wire [BEAT_W-1:0] read_beat = read_offset[BEAT_W+3:4];
  wire [WORD_W-1:0] read_word_odd = read_beat[BEAT_W-1:1];
  wire [WORD_W-1:0] read_word_even = read_beat[BEAT_W-1:1] + {{(WORD_W - 1) {1'b0}}, read_beat[0]};

  // write stage
  // A beat is written on the cycle after its handshake, so the stream port drives only flops.
  // A read loses its bank to that write, but fsl_ratercv reads a buffer no earlier than two
  // cycles after the load start that found its last beat accepted.
  reg [3:0] bank_write_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg [95:0] write_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      bank_write_reg <= 4'd0;
    end else begin
      bank_write_reg <= {4{write}} & (4'd1 << {write_buffer, write_beat[0]});
    end
  end

  always @(posedge clk) begin
    if (write) begin
      write_word_reg <= write_beat[BEAT_W-1:1];
      write_data_reg <= write_data;
    end
  end

  wire [4*96-1:0] bank_data;

  genvar buffer_index;
  genvar bank;
  generate
    for (buffer_index = 0; buffer_index < 2; buffer_index = buffer_index + 1) begin : g_buffer
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire bank_write = bank_write_reg[2*buffer_index+bank];
        wire bank_read = read && (read_buffer == buffer_index);
        wire [WORD_W-1:0] bank_read_word = (bank == 0) ? read_word_even : read_word_odd;

        fsl_ram_sp #(
            .WIDTH(96),
            .DEPTH(WORDS)
        ) u_ram (
            .clk(clk),
            .ce(bank_write || bank_read),
            .we(bank_write),
            .addr(bank_write ? write_word_reg : bank_read_word),
            .wdata(write_data_reg),
            .rdata(bank_data[(2*buffer_index+bank)*96+:96])
        );
      end
    end
  endgenerate

  // align and rotate
  reg read_buffer_reg;
  reg read_odd_reg;
  reg [3:0] read_shift_reg;
  reg [95:0] low_word;
  reg [95:0] high_word;
  reg [191:0] pair;
  reg [95:0] rotated;

  always @(posedge clk) begin
    read_buffer_reg <= read_buffer;
    read_odd_reg <= read_beat[0];
    read_shift_reg <= read_offset[3:0];
  end

  always @* begin
    if (read_buffer_reg) begin
      low_word  = read_odd_reg ? bank_data[3*96+:96] : bank_data[2*96+:96];
      high_word = read_odd_reg ? bank_data[2*96+:96] : bank_data[3*96+:96];
    end else begin
      low_word  = read_odd_reg ? bank_data[1*96+:96] : bank_data[0*96+:96];
      high_word = read_odd_reg ? bank_data[0*96+:96] : bank_data[1*96+:96];
    end
    pair = {high_word, low_word};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      source_lane = lane[4:0] + {1'b0, read_shift_reg};
      rotated[lane*LANE_W+:LANE_W] = pair[source_lane*LANE_W+:LANE_W];
    end
  end

  always @(posedge clk) begin
    read_data <= rotated;
  end

endmodule
