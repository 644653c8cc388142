`include "fsl_defs.vh"

module fsl_enc_back (
    input wire clk,
    input wire rst,

    input wire cw_valid,
    output wire cw_ready,
    input wire [63:0] cw_data,
    input wire cw_last,
    input wire [`FSL_N_LOG_W-1:0] cw_n_log,
    input wire [1:0] cw_kind,

    output wire side_pop,
    input wire [`FSL_E_W-1:0] side_e,
    input wire side_uci,
    input wire [15:0] side_tag,

    output wire [63:0] m_axis_enc_tdata,
    output wire [15:0] m_axis_enc_tuser,
    output wire m_axis_enc_tlast,
    output wire m_axis_enc_tvalid,
    input wire m_axis_enc_tready,

    output wire last_beat
);

  localparam N_MAX = 1024;
  localparam IDX_W = 10;
  localparam TRI_W = 8;
  localparam ROW_W = 7;
  localparam ROWS = 128;
  localparam LANES = 16;
  localparam BEAT_W = 8;
  localparam [1:0] KIND_PUNCTURE = 2'd1;

  localparam UCI_IDLE = 2'd0;
  localparam UCI_SETUP = 2'd1;
  localparam UCI_WALK = 2'd2;
  localparam UCI_FLUSH = 2'd3;

  integer n;
  integer i;

  // sub-block interleaver pattern of 38.212 5.4.1.1
  function integer subblock_p;
    input integer block;
    begin
      case (block)
        3: subblock_p = 4;
        4: subblock_p = 3;
        9: subblock_p = 16;
        10: subblock_p = 9;
        11: subblock_p = 17;
        12: subblock_p = 10;
        13: subblock_p = 18;
        14: subblock_p = 11;
        15: subblock_p = 19;
        16: subblock_p = 12;
        17: subblock_p = 20;
        18: subblock_p = 13;
        19: subblock_p = 21;
        20: subblock_p = 14;
        21: subblock_p = 22;
        22: subblock_p = 15;
        23: subblock_p = 23;
        27: subblock_p = 28;
        28: subblock_p = 27;
        default: subblock_p = block;
      endcase
    end
  endfunction

  // source of y_n in x for a mother code of 2^log_n bits
  function integer subblock_source;
    input integer log_n;
    input integer position;
    integer size;
    begin
      size = 1 << (log_n - 5);
      subblock_source = subblock_p(position / size) * size + position % size;
    end
  endfunction

  // Fill buffer. A job's last word goes straight on to the stream stage when it is free,
  // so the next job can fill behind it at once.
  reg [N_MAX-1:0] x_reg;
  reg [3:0] fill_word_reg;
  reg fill_full_reg;
  reg [`FSL_N_LOG_W-1:0] fill_n_log_reg;
  reg [1:0] fill_kind_reg;
  reg [`FSL_E_W-1:0] fill_e_reg;
  reg fill_uci_reg;
  reg [15:0] fill_tag_reg;

  wire cw_fire = cw_valid && cw_ready;
  wire stream_ready;
  wire direct = cw_fire && cw_last && stream_ready;
  wire transfer = (fill_full_reg && stream_ready) || direct;

  assign cw_ready = !rst && !fill_full_reg;
  assign side_pop = cw_fire && cw_last;

  always @(posedge clk) begin
    if (cw_fire) begin
      x_reg[64*fill_word_reg+:64] <= cw_data;
    end
    if (side_pop) begin
      fill_n_log_reg <= cw_n_log;
      fill_kind_reg <= cw_kind;
      fill_e_reg <= side_e;
      fill_uci_reg <= side_uci;
      fill_tag_reg <= side_tag;
    end
  end

  // the job being transferred
  wire [`FSL_N_LOG_W-1:0] job_n_log = fill_full_reg ? fill_n_log_reg : cw_n_log;
  wire [1:0] job_kind = fill_full_reg ? fill_kind_reg : cw_kind;
  wire [`FSL_E_W-1:0] job_e = fill_full_reg ? fill_e_reg : side_e;
  wire job_uci = fill_full_reg ? fill_uci_reg : side_uci;
  wire [15:0] job_tag = fill_full_reg ? fill_tag_reg : side_tag;
  reg [N_MAX-1:0] job_x;

  always @* begin
    job_x = x_reg;
    if (!fill_full_reg) begin
      job_x[64*fill_word_reg+:64] = cw_data;
    end
  end

  // output register
  reg out_valid_reg;
  reg out_last_reg;
  reg [63:0] out_data_reg;
  reg [15:0] out_tag_reg;

  wire out_free = !out_valid_reg || m_axis_enc_tready;

  assign m_axis_enc_tvalid = out_valid_reg && !rst;
  assign m_axis_enc_tdata = out_data_reg;
  assign m_axis_enc_tuser = out_tag_reg;
  assign m_axis_enc_tlast = out_last_reg;
  assign last_beat = m_axis_enc_tvalid && m_axis_enc_tready && out_last_reg;

  // stream stage, free once its last beat has been loaded into the output register
  reg  stream_busy_reg;
  reg  stream_uci_reg;
  wire last_load;

  assign stream_ready = !stream_busy_reg || last_load;

  always @(posedge clk) begin
    if (rst) begin
      fill_word_reg   <= 4'd0;
      fill_full_reg   <= 1'b0;
      stream_busy_reg <= 1'b0;
    end else begin
      if (cw_fire) begin
        fill_word_reg <= cw_last ? 4'd0 : fill_word_reg + 4'd1;
      end
      if (side_pop && !direct) begin
        fill_full_reg <= 1'b1;
      end else if (transfer) begin
        fill_full_reg <= 1'b0;
      end
      if (transfer) begin
        stream_busy_reg <= 1'b1;
      end else if (last_load) begin
        stream_busy_reg <= 1'b0;
      end
    end
  end

  // Sub-block interleaving on transfer. A 32-bit code fills both halves of the word, so
  // bit selection needs no special case for N = 32.
  reg [N_MAX-1:0] permuted;

  always @* begin
    permuted = {N_MAX{1'b0}};
    case (job_n_log)
      4'd5: begin
        for (n = 0; n < 32; n = n + 1) begin
          permuted[n] = job_x[subblock_source(5, n)];
          permuted[n+32] = job_x[subblock_source(5, n)];
        end
      end
      4'd6: begin
        for (n = 0; n < 64; n = n + 1) permuted[n] = job_x[subblock_source(6, n)];
      end
      4'd7: begin
        for (n = 0; n < 128; n = n + 1) permuted[n] = job_x[subblock_source(7, n)];
      end
      4'd8: begin
        for (n = 0; n < 256; n = n + 1) permuted[n] = job_x[subblock_source(8, n)];
      end
      4'd9: begin
        for (n = 0; n < 512; n = n + 1) permuted[n] = job_x[subblock_source(9, n)];
      end
      default: begin
        for (n = 0; n < 1024; n = n + 1) permuted[n] = job_x[subblock_source(10, n)];
      end
    endcase
  end

  // bit selection: e_k = y_((k + offset) mod N), offset N - E when puncturing
  wire [IDX_W-1:0] length = {{(IDX_W - 1) {1'b0}}, 1'b1} << job_n_log;
  wire [IDX_W-1:0] offset = (job_kind == KIND_PUNCTURE) ? length - job_e[IDX_W-1:0] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] index_mask = length - 1'b1;
  wire [3:0] word_mask = index_mask[IDX_W-1:6];
  wire [BEAT_W-1:0] beats_minus_one = job_e[`FSL_E_W-1:6] + {7'd0, job_e[5:0] != 6'd0} - 1'b1;

  reg [N_MAX-1:0] y_reg;
  reg [`FSL_E_W-1:0] e_reg;
  reg [15:0] tag_reg;
  reg [IDX_W-1:0] offset_reg;
  reg [IDX_W-1:0] index_mask_reg;
  reg [3:0] word_mask_reg;
  reg [5:0] rotate_reg;
  reg [3:0] word_reg;
  reg [3:0] word_next_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_last_reg;

  always @(posedge clk) begin
    if (transfer) begin
      y_reg <= permuted;
      e_reg <= job_e;
      tag_reg <= job_tag;
      offset_reg <= offset;
      index_mask_reg <= index_mask;
      word_mask_reg <= word_mask;
      rotate_reg <= offset[5:0];
      beat_last_reg <= beats_minus_one;
    end
  end

  // word-aligned beats of the other modes
  wire word_beat = stream_busy_reg && !stream_uci_reg && out_free;
  wire [127:0] word_pair = {y_reg[64*word_next_reg+:64], y_reg[64*word_reg+:64]};
  wire [63:0] word_window = word_pair[{1'b0, rotate_reg}+:64];
  wire [63:0] tail_mask = (e_reg[5:0] == 6'd0) ? {64{1'b1}} : ~({64{1'b1}} << e_reg[5:0]);
  wire beat_is_last = (beat_reg == beat_last_reg);
  wire [63:0] word_data = word_window & (beat_is_last ? tail_mask : {64{1'b1}});

  // coded-bit interleaver (uci): the triangle holds e in rows and is read in columns
  reg [1:0] uci_state_reg;
  reg [TRI_W-1:0] tri_reg;
  reg [ROW_W-1:0] row_reg;
  reg [`FSL_E_W-1:0] row_start_reg;
  reg [ROW_W-1:0] end_row_reg;
  reg [ROW_W-1:0] end_column_reg;
  reg [ROW_W-1:0] column_reg;
  reg [2:0] group_reg;
  reg [IDX_W-1:0] row_base_reg[0:ROWS-1];

  // triangle side T, the smallest with T(T+1)/2 >= E, as rate recovery finds it
  wire [TRI_W-1:0] tri_size;
  wire [`FSL_E_W-1:0] tri_cells_unused;
  wire [9:0] tri_walk_unused;

  fsl_ratercv_rows u_rows (
      .e(job_e),
      .rows(tri_size),
      .size(tri_cells_unused),
      .walk(tri_walk_unused)
  );

  wire [`FSL_E_W-1:0] e_last = e_reg - 1'b1;
  wire row_filled = (row_start_reg <= e_last);
  wire setup_done = ({1'b0, row_reg} == tri_reg - 1'b1);

  // column length, rows with a real cell
  wire [TRI_W-1:0] column_room = tri_reg - {1'b0, column_reg};
  wire [TRI_W-1:0] column_real = {1'b0, end_row_reg} + {7'd0, column_reg <= end_column_reg};
  wire [TRI_W-1:0] column_length = (column_room < column_real) ? column_room : column_real;
  wire [TRI_W-1:0] group_first = {1'b0, group_reg, 4'd0};
  wire [TRI_W-1:0] group_end = group_first + LANES;
  wire column_done = (group_end >= column_length);
  wire walk_done = column_done && ({1'b0, column_reg} == tri_reg - 1'b1);

  // one segment of up to 16 cells of a column per cycle
  reg segment_valid_reg;
  reg [LANES-1:0] segment_bits_reg;
  reg [4:0] segment_count_reg;
  reg [LANES-1:0] segment_bits;
  reg [IDX_W-1:0] lane_index;
  wire segment_take;
  wire segment_step = (uci_state_reg == UCI_WALK) && (!segment_valid_reg || segment_take);
  wire [4:0] segment_cells = column_done ? column_length[4:0] - group_first[4:0] : 5'd16;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_index = (row_base_reg[{group_reg, 4'd0}+i[ROW_W-1:0]] + {3'd0, column_reg})
          & index_mask_reg;
      segment_bits[i] = (group_first + i[TRI_W-1:0] < column_length) && y_reg[lane_index];
    end
  end

  always @(posedge clk) begin
    if (uci_state_reg == UCI_SETUP) begin
      row_base_reg[row_reg] <= (row_start_reg[IDX_W-1:0] + offset_reg) & index_mask_reg;
    end
    if (segment_step) begin
      segment_bits_reg  <= segment_bits;
      segment_count_reg <= segment_cells;
    end
  end

  // repack segments into beats
  reg [79:0] pack_reg;
  reg [6:0] pack_count_reg;

  wire pack_full = (pack_count_reg >= 7'd64);
  wire pack_emit = stream_uci_reg && out_free && (pack_full
      || ((uci_state_reg == UCI_FLUSH) && !segment_valid_reg && (pack_count_reg != 7'd0)));
  wire [79:0] pack_kept = pack_emit ? {64'd0, pack_reg[79:64]} : pack_reg;
  wire [6:0] pack_kept_count = pack_emit ? (pack_full ? pack_count_reg - 7'd64 : 7'd0)
      : pack_count_reg;

  assign segment_take = segment_valid_reg && (pack_kept_count < 7'd64);

  wire [79:0] pack_next = pack_kept | ({64'd0, segment_bits_reg} << pack_kept_count);

  always @(posedge clk) begin
    if (rst) begin
      uci_state_reg <= UCI_IDLE;
      stream_uci_reg <= 1'b0;
      segment_valid_reg <= 1'b0;
      pack_count_reg <= 7'd0;
    end else begin
      if (transfer) begin
        stream_uci_reg <= job_uci;
        uci_state_reg <= job_uci ? UCI_SETUP : UCI_IDLE;
        segment_valid_reg <= 1'b0;
        pack_count_reg <= 7'd0;
      end else begin
        case (uci_state_reg)
          UCI_SETUP: if (setup_done) uci_state_reg <= UCI_WALK;
          UCI_WALK:  if (segment_step && walk_done) uci_state_reg <= UCI_FLUSH;
          UCI_FLUSH: if (last_load) uci_state_reg <= UCI_IDLE;
          default:   ;
        endcase
        if (segment_step) begin
          segment_valid_reg <= 1'b1;
        end else if (segment_take) begin
          segment_valid_reg <= 1'b0;
        end
        pack_count_reg <= pack_kept_count + (segment_take ? {2'd0, segment_count_reg} : 7'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (transfer) begin
      pack_reg <= 80'd0;
      tri_reg <= tri_size;
      row_reg <= {ROW_W{1'b0}};
      row_start_reg <= {`FSL_E_W{1'b0}};
      column_reg <= {ROW_W{1'b0}};
      group_reg <= 3'd0;
    end else begin
      pack_reg <= segment_take ? pack_next : pack_kept;
      if (uci_state_reg == UCI_SETUP) begin
        row_reg <= row_reg + 1'b1;
        row_start_reg <= row_start_reg + {6'd0, tri_reg} - {7'd0, row_reg};
        if (row_filled) begin
          end_row_reg <= row_reg;
          end_column_reg <= e_last[ROW_W-1:0] - row_start_reg[ROW_W-1:0];
        end
      end
      if (segment_step) begin
        if (column_done) begin
          group_reg  <= 3'd0;
          column_reg <= column_reg + 1'b1;
        end else begin
          group_reg <= group_reg + 1'b1;
        end
      end
    end
  end

  // beats into the output register
  assign last_load = (word_beat || pack_emit) && beat_is_last;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if (word_beat || pack_emit) begin
        out_valid_reg <= 1'b1;
      end else if (m_axis_enc_tready) begin
        out_valid_reg <= 1'b0;
      end
      if (transfer) begin
        beat_reg <= {BEAT_W{1'b0}};
      end else if (word_beat || pack_emit) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (transfer) begin
      word_reg <= offset[9:6] & word_mask;
      word_next_reg <= (offset[9:6] + 4'd1) & word_mask;
    end else if (word_beat) begin
      word_reg <= word_next_reg;
      word_next_reg <= (word_next_reg + 4'd1) & word_mask_reg;
    end
    if (word_beat || pack_emit) begin
      out_data_reg <= word_beat ? word_data : pack_reg[63:0];
      out_last_reg <= beat_is_last;
      out_tag_reg  <= tag_reg;
    end
  end

endmodule
