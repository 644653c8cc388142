`include "fsl_defs.vh"

module fsl_ratercv #(
    parameter ENGINES = 2,
    parameter DEC_N_MAX = 512,
    parameter DEC_UPLINK = 0,
    parameter ENGINE_W = 1,
    parameter CH_AW = $clog2(DEC_N_MAX / 16)
) (
    input clk,
    input rst,

    // job
    input start,
    input [ENGINE_W-1:0] start_engine,
    input start_buffer,
    input [`FSL_N_LOG_W-1:0] start_n_log,
    input [`FSL_K_W-1:0] start_k,
    input [`FSL_E_W-1:0] start_e,
    input start_uci,
    input start_descramble,
    input [30:0] start_c_init,
    input start_pdcch,
    input [13:0] start_llr_offset,
    input [7:0] start_first_cce,
    input [2:0] start_al_log2,
    input [1:0] start_duration,
    input start_interleaved,
    input [7:0] start_coreset_cces,
    input [1:0] start_bundle,
    input [1:0] start_il_size,
    input [8:0] start_shift,
    output busy,

    // occasion buffer read port
    output llr_rd_en,
    output llr_rd_buffer,
    output [13:0] llr_rd_addr,
    input [16*`FSL_LLR_IN_W-1:0] llr_rd_data,

    // shadow channel buffers
    output [ENGINES-1:0] ch_wr_en,
    output [CH_AW-1:0] ch_wr_addr,
    output [16*`FSL_LLR_W-1:0] ch_wr_data
);

  localparam IN_W = `FSL_LLR_IN_W;
  localparam W = `FSL_LLR_W;
  localparam BEAT_W = 16 * W;
  localparam Y_DEPTH = DEC_N_MAX / 16;
  localparam Y_AW = $clog2(Y_DEPTH);
  localparam COUNT_W = 11;
  localparam READ_LAT = 2;
  localparam PASS_GAP = 7;
  localparam END_GAP = 9;
  localparam [COUNT_W-1:0] SORT_CYCLES = 64;
  localparam [W-1:0] LLR_HIGH = `FSL_LLR_MAX;
  localparam [W-1:0] LLR_LOW = ~LLR_HIGH + 1'b1;

  // job parameters
  reg [ENGINE_W-1:0] engine_reg;
  reg buffer_reg;
  reg [`FSL_N_LOG_W-1:0] n_log_reg;
  reg [`FSL_K_W-1:0] k_reg;
  reg [`FSL_E_W-1:0] e_reg;
  reg uci_reg;
  reg descramble_reg;
  reg [30:0] c_init_reg;
  reg pdcch_reg;
  reg [13:0] llr_offset_reg;
  reg [7:0] first_cce_reg;
  reg [2:0] al_log2_reg;
  reg [1:0] duration_reg;
  reg interleaved_reg;
  reg [7:0] coreset_cces_reg;
  reg [1:0] bundle_reg;
  reg [1:0] il_size_reg;
  reg [8:0] shift_reg;

  always @(posedge clk) begin
    if (rst) begin
      engine_reg <= {ENGINE_W{1'b0}};
      buffer_reg <= 1'b0;
      n_log_reg <= 4'd5;
      k_reg <= {`FSL_K_W{1'b0}};
      e_reg <= {`FSL_E_W{1'b0}};
      uci_reg <= 1'b0;
      descramble_reg <= 1'b0;
      c_init_reg <= 31'd0;
      pdcch_reg <= 1'b0;
      llr_offset_reg <= 14'd0;
      first_cce_reg <= 8'd0;
      al_log2_reg <= 3'd0;
      duration_reg <= 2'd1;
      interleaved_reg <= 1'b0;
      coreset_cces_reg <= 8'd0;
      bundle_reg <= 2'd0;
      il_size_reg <= 2'd0;
      shift_reg <= 9'd0;
    end else if (start && !busy) begin
      engine_reg <= start_engine;
      buffer_reg <= start_buffer;
      n_log_reg <= start_n_log;
      k_reg <= start_k;
      e_reg <= start_e;
      uci_reg <= start_uci;
      descramble_reg <= start_descramble;
      c_init_reg <= start_c_init;
      pdcch_reg <= start_pdcch;
      llr_offset_reg <= start_llr_offset;
      first_cce_reg <= start_first_cce;
      al_log2_reg <= start_al_log2;
      duration_reg <= start_duration;
      interleaved_reg <= start_interleaved;
      coreset_cces_reg <= start_coreset_cces;
      bundle_reg <= start_bundle;
      il_size_reg <= start_il_size;
      shift_reg <= start_shift;
    end
  end

  // derived sizes
  wire [10:0] n_value;
  wire [14:0] e_wide;
  wire repetition;
  wire puncturing;
  wire shortening;
  wire [10:0] offset;
  wire interleaved;
  wire reg_wise;
  wire [COUNT_W-1:0] lead;
  wire [4:0] level;
  wire [9:0] reads;
  wire [13:0] base;
  wire [7:0] symbol_regs;
  wire [6:0] pass_length;
  wire uci;

  assign n_value = 11'd1 << n_log_reg;
  assign e_wide = {1'b0, e_reg};
  assign repetition = e_wide >= {4'd0, n_value};
  assign puncturing = !repetition && ({6'd0, k_reg, 4'd0} <= {e_wide, 3'd0} - {3'd0, e_wide});
  assign shortening = !repetition && !puncturing;
  assign offset = puncturing ? n_value - e_reg[10:0] : 11'd0;
  assign interleaved = pdcch_reg && interleaved_reg;
  assign reg_wise = pdcch_reg && ((duration_reg != 2'd1) || interleaved_reg);
  assign lead = interleaved ? SORT_CYCLES : {COUNT_W{1'b0}};
  assign level = 5'd1 << al_log2_reg;
  assign reads = reg_wise ? {5'd0, level} * 10'd12 : e_wide[13:4] + {9'd0, e_wide[3:0] != 4'd0};
  assign base = (pdcch_reg && !interleaved_reg) ? llr_offset_reg + {6'd0, first_cce_reg} * 14'd108
                                                 : llr_offset_reg;
  assign symbol_regs = (duration_reg == 2'd3) ? {3'd0, level} << 1 : {3'd0, level} * 8'd3;
  assign pass_length = (n_log_reg == 4'd10) ? 7'd64 : 7'd32;
  assign uci = (DEC_UPLINK != 0) && uci_reg;

  // phase control
  reg busy_reg;
  reg setup_reg;
  reg [COUNT_W-1:0] count_reg;
  reg reading_reg;
  reg [COUNT_W-1:0] pass_first_reg;
  reg [COUNT_W-1:0] pass_last_reg;
  reg [COUNT_W-1:0] end_reg;
  reg [10:0] punctured_to_reg;
  reg [10:0] shortened_from_reg;
  reg [Y_AW-1:0] write_beat_reg;
  reg [Y_AW-1:0] last_beat_reg;
  reg [3:0] align_reg;
  reg adding_reg;
  wire read_last;
  wire passing;
  wire [5:0] pass_index;

  assign busy = busy_reg;
  assign passing = busy_reg && (count_reg >= pass_first_reg) && (count_reg <= pass_last_reg);
  assign pass_index = count_reg[5:0] - pass_first_reg[5:0];

  // reads start once the interleaved candidate's bundles are in order
  wire read_setup = busy_reg && (count_reg == lead + 1'b1) && !uci;

  // a uci job's span in the deinterleaver replaces its read count
  wire span_valid;
  wire [10:0] span;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      setup_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      reading_reg <= 1'b0;
      pass_first_reg <= {COUNT_W{1'b0}};
      pass_last_reg <= {COUNT_W{1'b0}};
      end_reg <= {COUNT_W{1'b0}};
      punctured_to_reg <= 11'd0;
      shortened_from_reg <= 11'd0;
      last_beat_reg <= {Y_AW{1'b0}};
    end else begin
      setup_reg <= start && !busy_reg;
      if (start && !busy_reg) begin
        busy_reg  <= 1'b1;
        count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (busy_reg) begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == end_reg) begin
          busy_reg <= 1'b0;
        end
      end

      if (setup_reg) begin
        pass_first_reg <= {1'b0, reads} + lead + PASS_GAP + 1;
        pass_last_reg <= {1'b0, reads} + lead + PASS_GAP + {4'd0, pass_length};
        end_reg <= {1'b0, reads} + lead + END_GAP + {4'd0, pass_length};
        punctured_to_reg <= offset;
        shortened_from_reg <= shortening ? e_reg[10:0] : n_value;
        last_beat_reg <= n_value[4+:Y_AW] - 1'b1;
      end
      if (span_valid) begin
        pass_first_reg <= span + PASS_GAP + 1;
        pass_last_reg <= span + PASS_GAP + {4'd0, pass_length};
        end_reg <= span + END_GAP + {4'd0, pass_length};
      end
      if (read_setup) begin
        reading_reg <= 1'b1;
      end else if (reading_reg && read_last) begin
        reading_reg <= 1'b0;
      end
    end
  end

  // candidate bundles of an interleaved coreset, in increasing order
  wire bundles_ready_unused;
  wire [5:0] bundle_count;
  wire [5:0] bundle_index;
  wire [9:0] bundle_entry;
  wire [9:0] bundle_last_unused;

  fsl_ratercv_bundle u_bundle (
      .clk(clk),
      .rst(rst),
      .start(setup_reg),
      .first_cce(first_cce_reg),
      .al_log2(al_log2_reg),
      .coreset_cces(coreset_cces_reg),
      .bundle(bundle_reg),
      .il_size(il_size_reg),
      .shift(shift_reg),
      .ready(bundles_ready_unused),
      .count(bundle_count),
      .index(bundle_index),
      .entry(bundle_entry),
      .last(bundle_last_unused)
  );

  // occasion reads
  wire [4:0] read_count;
  wire [13:0] read_addr;
  wire triangle_rd_en;
  wire [13:0] triangle_rd_addr;

  fsl_ratercv_read u_read (
      .clk(clk),
      .rst(rst),
      .setup(read_setup),
      .base(base),
      .length(e_reg),
      .reg_wise(reg_wise),
      .interleaved(interleaved),
      .duration(duration_reg),
      .symbol_regs(symbol_regs),
      .bundle(bundle_reg),
      .bundle_count(bundle_count),
      .bundle_index(bundle_index),
      .bundle_entry(bundle_entry),
      .step(reading_reg),
      .addr(read_addr),
      .count(read_count),
      .last(read_last)
  );

  assign llr_rd_en = reading_reg || triangle_rd_en;
  assign llr_rd_buffer = buffer_reg;
  assign llr_rd_addr = triangle_rd_en ? triangle_rd_addr : read_addr;

  // read data alignment
  reg [  READ_LAT-1:0] data_valid_reg;
  reg [  READ_LAT-1:0] data_last_reg;
  reg [5*READ_LAT-1:0] data_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      data_valid_reg <= {READ_LAT{1'b0}};
      data_last_reg  <= {READ_LAT{1'b0}};
      data_count_reg <= {5 * READ_LAT{1'b0}};
    end else begin
      data_valid_reg <= {data_valid_reg[READ_LAT-2:0], reading_reg};
      data_last_reg  <= {data_last_reg[READ_LAT-2:0], reading_reg && read_last};
      data_count_reg <= {data_count_reg[5*(READ_LAT-1)-1:0], read_count};
    end
  end

  integer i;

  // packing into beats of the job's llr order
  wire packed_valid;
  wire [16*IN_W-1:0] packed_data;

  fsl_ratercv_pack u_pack (
      .clk(clk),
      .rst(rst),
      .clear(setup_reg),
      .in_valid(data_valid_reg[READ_LAT-1]),
      .in_data(llr_rd_data),
      .in_count(data_count_reg[5*(READ_LAT-1)+:5]),
      .in_last(data_last_reg[READ_LAT-1]),
      .out_valid(packed_valid),
      .out_data(packed_data)
  );

  // coded-bit deinterleaving of uci jobs, descrambled on the way in
  localparam CELL_W = IN_W + 1;

  wire triangle_gold_advance;
  wire triangle_valid;
  wire [16*CELL_W-1:0] triangle_data;
  reg [BEAT_W-1:0] triangle_llrs;
  wire [15:0] gold_bits;

  generate
    if (DEC_UPLINK != 0) begin : g_uplink
      fsl_ratercv_triangle u_triangle (
          .clk(clk),
          .rst(rst),
          .setup(setup_reg && uci),
          .e(e_reg),
          .base(llr_offset_reg),
          .descramble(descramble_reg),
          .span_valid(span_valid),
          .span(span),
          .gold_bits(gold_bits),
          .gold_advance(triangle_gold_advance),
          .rd_en(triangle_rd_en),
          .rd_addr(triangle_rd_addr),
          .rd_data(llr_rd_data),
          .out_valid(triangle_valid),
          .out_data(triangle_data)
      );
    end else begin : g_downlink
      assign span_valid = 1'b0;
      assign span = 11'd0;
      assign triangle_gold_advance = 1'b0;
      assign triangle_rd_en = 1'b0;
      assign triangle_rd_addr = 14'd0;
      assign triangle_valid = 1'b0;
      assign triangle_data = {16 * CELL_W{1'b0}};
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      triangle_llrs[W*i+:W] = {
        {(W - CELL_W) {triangle_data[CELL_W*i+CELL_W-1]}}, triangle_data[CELL_W*i+:CELL_W]
      };
    end
  end

  // descrambling
  reg e_valid_reg;
  reg [BEAT_W-1:0] e_data_reg;
  reg [W-1:0] lane_value;

  fsl_ratercv_gold u_gold (
      .clk(clk),
      .rst(rst),
      .load(setup_reg),
      .c_init(c_init_reg),
      .advance(uci ? triangle_gold_advance : packed_valid),
      .bits(gold_bits)
  );

  reg [BEAT_W-1:0] descrambled;

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      lane_value = {{(W - IN_W) {packed_data[IN_W*i+IN_W-1]}}, packed_data[IN_W*i+:IN_W]};
      descrambled[W*i+:W] = (descramble_reg && !uci && gold_bits[i]) ? -lane_value : lane_value;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
      e_data_reg  <= {BEAT_W{1'b0}};
    end else begin
      e_valid_reg <= packed_valid || triangle_valid;
      e_data_reg  <= uci ? triangle_llrs : descrambled;
    end
  end

  // realignment for puncturing and combining store writes
  reg  [  BEAT_W-1:0] carry_reg;
  wire [2*BEAT_W-1:0] joined;
  wire [  BEAT_W-1:0] aligned;

  assign joined  = {e_data_reg, carry_reg};
  assign aligned = joined[W*(5'd16-{1'b0, align_reg})+:BEAT_W];

  reg comb_valid_reg;
  reg comb_add_reg;
  reg [Y_AW-1:0] comb_addr_reg;
  reg [BEAT_W-1:0] comb_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      carry_reg <= {BEAT_W{1'b0}};
      write_beat_reg <= {Y_AW{1'b0}};
      align_reg <= 4'd0;
      adding_reg <= 1'b0;
      comb_valid_reg <= 1'b0;
      comb_add_reg <= 1'b0;
      comb_addr_reg <= {Y_AW{1'b0}};
      comb_data_reg <= {BEAT_W{1'b0}};
    end else begin
      comb_valid_reg <= e_valid_reg;
      comb_add_reg   <= adding_reg;
      comb_addr_reg  <= write_beat_reg;
      comb_data_reg  <= aligned;
      if (setup_reg) begin
        carry_reg <= {BEAT_W{1'b0}};
        write_beat_reg <= offset[4+:Y_AW];
        align_reg <= offset[3:0];
        adding_reg <= 1'b0;
      end else if (e_valid_reg) begin
        carry_reg <= e_data_reg;
        if (write_beat_reg == last_beat_reg) begin
          write_beat_reg <= {Y_AW{1'b0}};
          adding_reg <= 1'b1;
        end else begin
          write_beat_reg <= write_beat_reg + 1'b1;
        end
      end
    end
  end

  // combining store, read-modify-write for repetition
  wire y_re;
  wire [Y_AW-1:0] y_raddr;
  wire [BEAT_W-1:0] y_rdata;
  wire deil_re;
  wire [Y_AW-1:0] deil_raddr;
  reg [BEAT_W-1:0] y_wdata;
  reg [W:0] lane_sum;

  assign y_re = e_valid_reg || deil_re;
  assign y_raddr = passing ? deil_raddr : write_beat_reg;

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      lane_sum = {y_rdata[W*i+W-1], y_rdata[W*i+:W]} + {comb_data_reg[W*i+W-1], comb_data_reg[W*i+:W]};
      if (!comb_add_reg) begin
        y_wdata[W*i+:W] = comb_data_reg[W*i+:W];
      end else if (!lane_sum[W] && (lane_sum[W-1:0] > LLR_HIGH)) begin
        y_wdata[W*i+:W] = LLR_HIGH;
      end else if (lane_sum[W] && (lane_sum[W-1:0] < LLR_LOW)) begin
        y_wdata[W*i+:W] = LLR_LOW;
      end else begin
        y_wdata[W*i+:W] = lane_sum[W-1:0];
      end
    end
  end

  fsl_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(Y_DEPTH)
  ) u_combine (
      .clk(clk),
      .re(y_re),
      .raddr(y_raddr),
      .rdata(y_rdata),
      .we(comb_valid_reg),
      .waddr(comb_addr_reg),
      .wdata(y_wdata)
  );

  // sub-block deinterleaving into the engine's shadow channel buffer
  fsl_ratercv_deil #(
      .ENGINES(ENGINES),
      .ENGINE_W(ENGINE_W),
      .Y_AW(Y_AW),
      .CH_AW(CH_AW)
  ) u_deil (
      .clk(clk),
      .rst(rst),
      .active(passing),
      .index(pass_index),
      .n_log(n_log_reg),
      .punctured_to(punctured_to_reg),
      .shortened_from(shortened_from_reg),
      .engine(engine_reg),
      .y_re(deil_re),
      .y_raddr(deil_raddr),
      .y_rdata(y_rdata),
      .ch_wr_en(ch_wr_en),
      .ch_wr_addr(ch_wr_addr),
      .ch_wr_data(ch_wr_data)
  );

endmodule
