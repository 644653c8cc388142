module fsl_regs #(
    parameter ENGINES    = 2,
    parameter DEC_N_MAX  = 512,
    parameter DEC_UPLINK = 0,
    parameter LIST_SIZE  = 8,
    parameter DEC_QUEUE  = 64,
    parameter ENC_QUEUE  = 16,
    parameter DEC_RESULT = 64,
    parameter ENC_RESULT = 16
) (
    input wire clk,
    input wire rst,

    // the byte lane bits of both addresses are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [11:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output reg [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [11:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output reg [31:0] s_axil_rdata,
    output reg [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    output wire irq,

    input wire symbol_strobe,
    input wire [31:0] cycle,
    input wire strobe_seen,
    input wire [31:0] strobe_slot,
    input wire [31:0] strobe_cycle,
    input wire err_timing,

    output wire dec_enable,
    output wire dec_halted,
    output wire [57:0] dec_base,
    output wire [3:0] dec_size,
    output wire [15:0] dec_prod,
    output wire [15:0] dec_cons,
    output wire enc_enable,
    output wire enc_halted,
    output wire [57:0] enc_base,
    output wire [3:0] enc_size,
    output wire [15:0] enc_prod,
    output wire [15:0] enc_cons,
    output wire cpl_enable,
    output wire [57:0] cpl_base,
    output wire [3:0] cpl_size,
    output wire [15:0] cpl_prod,
    output wire [15:0] cpl_cons,

    input wire dec_busy,
    input wire enc_busy,
    input wire cpl_busy,
    input wire dec_cons_advance,
    input wire enc_cons_advance,
    input wire cpl_prod_advance,
    input wire dec_fetch_error,
    input wire enc_fetch_error,
    input wire record_write_error,

    input  wire dec_reserve,
    input  wire enc_reserve,
    input  wire dec_discard,
    input  wire enc_discard,
    input  wire dec_result_return,
    input  wire enc_result_return,
    input  wire dec_queue_pop,
    input  wire enc_queue_pop,
    input  wire dec_record,
    input  wire dec_record_hold,
    input  wire late_leave,
    output wire dec_can_reserve,
    output wire enc_can_reserve,

    output wire fw_release_valid,
    output wire [15:0] fw_release_seq,
    input wire [15:0] occ_watermark,
    input wire occ_watermark_valid,
    input wire [31:0] occ_drops,
    input wire [7:0] occ_status,
    input wire [31:0] occ_seq,
    input wire llr_overflow
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [31:0] ID_VALUE = 32'h4653_0100;
  localparam [7:0] BUILD_ENGINES = ENGINES;
  localparam integer N_LOG = $clog2(DEC_N_MAX);
  localparam [7:0] BUILD_N_LOG = N_LOG[7:0];
  localparam [7:0] BUILD_LIST = LIST_SIZE[7:0];
  localparam BUILD_UPLINK = (DEC_UPLINK != 0);
  localparam [31:0] BUILD_VALUE = {7'd0, BUILD_UPLINK, BUILD_LIST, BUILD_N_LOG, BUILD_ENGINES};

  // word offsets
  localparam [9:0] REG_ID = 10'h000;
  localparam [9:0] REG_BUILD = 10'h001;
  localparam [9:0] REG_CTRL = 10'h002;
  localparam [9:0] REG_STATUS = 10'h003;
  localparam [9:0] REG_ERROR = 10'h004;
  localparam [9:0] REG_IRQ_STATUS = 10'h005;
  localparam [9:0] REG_IRQ_ENABLE = 10'h006;
  localparam [9:0] REG_IRQ_COUNT = 10'h007;
  localparam [9:0] REG_IRQ_TIMEOUT = 10'h008;
  localparam [9:0] REG_CREDITS = 10'h009;
  localparam [9:0] REG_CPL_FREE = 10'h00a;
  localparam [9:0] REG_OCC_RELEASE = 10'h028;
  localparam [9:0] REG_OCC_WATERMARK = 10'h029;
  localparam [9:0] REG_OCC_DROPS = 10'h02a;
  localparam [9:0] REG_OCC_STATUS = 10'h02b;
  localparam [9:0] REG_OCC_SEQ = 10'h02c;
  localparam [9:0] REG_SLOT_TIME = 10'h030;
  localparam [9:0] REG_STROBE_CYCLE = 10'h031;
  localparam [9:0] REG_CYCLE = 10'h032;

  // ring blocks of eight words, five used
  localparam [6:0] BLOCK_DEC = 7'h02;
  localparam [6:0] BLOCK_ENC = 7'h03;
  localparam [6:0] BLOCK_CPL = 7'h04;
  localparam [2:0] RING_FIELDS = 3'd5;

  localparam ERROR_W = 6;
  localparam ERR_DEC_FETCH = 0;
  localparam ERR_ENC_FETCH = 1;
  localparam ERR_RECORD_WRITE = 2;
  localparam ERR_DOORBELL = 3;
  localparam ERR_LLR_OVERFLOW = 4;
  localparam ERR_TIMING = 5;

  reg [2:0] ctrl_reg;
  reg [1:0] halted_reg;
  reg [ERROR_W-1:0] error_reg;
  reg [1:0] irq_enable_reg;
  reg [15:0] irq_count_reg;
  reg [15:0] irq_timeout_reg;

  // request holding registers
  reg aw_full_reg;
  reg [9:0] aw_word_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg w_all_strobes_reg;
  reg ar_full_reg;
  reg [9:0] ar_word_reg;
  reg write_response_reg;
  reg read_response_reg;

  // readies and valids come from flops only, forced low in reset
  assign s_axil_awready = !aw_full_reg && !rst;
  assign s_axil_wready  = !w_full_reg && !rst;
  assign s_axil_arready = !ar_full_reg && !rst;
  assign s_axil_bvalid  = write_response_reg && !rst;
  assign s_axil_rvalid  = read_response_reg && !rst;

  // The holding registers load on every cycle on which they are empty, so the address,
  // data and strobe ports reach only a load enable.
  always @(posedge clk) begin
    if (!aw_full_reg) begin
      aw_word_reg <= s_axil_awaddr[11:2];
    end
    if (!w_full_reg) begin
      w_data_reg <= s_axil_wdata;
      w_all_strobes_reg <= (s_axil_wstrb == 4'hf);
    end
    if (!ar_full_reg) begin
      ar_word_reg <= s_axil_araddr[11:2];
    end
  end

  // write and read cycles wait for an empty response register
  wire write_cycle = aw_full_reg && w_full_reg && !write_response_reg && !rst;
  wire read_cycle = ar_full_reg && !read_response_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      ar_full_reg <= 1'b0;
    end else begin
      if (write_cycle) begin
        aw_full_reg <= 1'b0;
        w_full_reg  <= 1'b0;
      end else begin
        if (s_axil_awvalid) begin
          aw_full_reg <= 1'b1;
        end
        if (s_axil_wvalid) begin
          w_full_reg <= 1'b1;
        end
      end
      if (read_cycle) begin
        ar_full_reg <= 1'b0;
      end else if (s_axil_arvalid) begin
        ar_full_reg <= 1'b1;
      end
    end
  end

  wire [9:0] write_word = aw_word_reg;
  wire write_full = w_all_strobes_reg;
  wire [31:0] write_data = w_data_reg;
  wire [9:0] read_word = ar_word_reg;

  function automatic mapped;
    input [9:0] word;
    begin
      case (word)
        REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_ERROR, REG_IRQ_STATUS, REG_IRQ_ENABLE,
        REG_IRQ_COUNT, REG_IRQ_TIMEOUT, REG_CREDITS, REG_CPL_FREE, REG_OCC_RELEASE,
        REG_OCC_WATERMARK, REG_OCC_DROPS, REG_OCC_STATUS, REG_OCC_SEQ, REG_SLOT_TIME,
        REG_STROBE_CYCLE, REG_CYCLE:
        mapped = 1'b1;
        default:
        mapped = ((word[9:3] == BLOCK_DEC) || (word[9:3] == BLOCK_ENC)
            || (word[9:3] == BLOCK_CPL)) && (word[2:0] < RING_FIELDS);
      endcase
    end
  endfunction

  wire write_legal = write_cycle && write_full && mapped(write_word);

  function automatic write_to;
    input [9:0] word;
    begin
      write_to = write_legal && (write_word == word);
    end
  endfunction

  wire ring_write_dec = write_legal && (write_word[9:3] == BLOCK_DEC);
  wire ring_write_enc = write_legal && (write_word[9:3] == BLOCK_ENC);
  wire ring_write_cpl = write_legal && (write_word[9:3] == BLOCK_CPL);
  wire ctrl_write = write_to(REG_CTRL);

  // The completion ring is busy from a slot's reservation to its record's write
  // response, which also covers the cycles a record spends in the scheduler's merge.
  // A reservation needs CPL_EN, so once the ring is disabled the flag only falls.
  wire cpl_reserved;
  wire cpl_busy_any = cpl_busy || cpl_reserved;

  // rings
  wire [15:0] cpl_prod_value;
  wire [15:0] cpl_cons_value;
  wire dec_index_error;
  wire enc_index_error;
  wire cpl_index_error;

  assign dec_enable = ctrl_reg[0];
  assign enc_enable = ctrl_reg[1];
  assign cpl_enable = ctrl_reg[2];
  assign dec_halted = halted_reg[0];
  assign enc_halted = halted_reg[1];
  assign cpl_prod   = cpl_prod_value;
  assign cpl_cons   = cpl_cons_value;

  fsl_regs_ring #(
      .COMPLETION(0)
  ) u_dec_ring (
      .clk(clk),
      .rst(rst),
      .enable(dec_enable),
      .busy(dec_busy),
      .write(ring_write_dec),
      .write_field(write_word[2:0]),
      .write_data(write_data),
      .advance(dec_cons_advance),
      .base(dec_base),
      .size(dec_size),
      .prod(dec_prod),
      .cons(dec_cons),
      .index_error(dec_index_error)
  );

  fsl_regs_ring #(
      .COMPLETION(0)
  ) u_enc_ring (
      .clk(clk),
      .rst(rst),
      .enable(enc_enable),
      .busy(enc_busy),
      .write(ring_write_enc),
      .write_field(write_word[2:0]),
      .write_data(write_data),
      .advance(enc_cons_advance),
      .base(enc_base),
      .size(enc_size),
      .prod(enc_prod),
      .cons(enc_cons),
      .index_error(enc_index_error)
  );

  fsl_regs_ring #(
      .COMPLETION(1)
  ) u_cpl_ring (
      .clk(clk),
      .rst(rst),
      .enable(cpl_enable),
      .busy(cpl_busy_any),
      .write(ring_write_cpl),
      .write_field(write_word[2:0]),
      .write_data(write_data),
      .advance(cpl_prod_advance),
      .base(cpl_base),
      .size(cpl_size),
      .prod(cpl_prod_value),
      .cons(cpl_cons_value),
      .index_error(cpl_index_error)
  );

  // credits
  wire [ 7:0] dec_queue_free;
  wire [ 7:0] enc_queue_free;
  wire [ 7:0] dec_result_free;
  wire [ 7:0] enc_result_free;
  wire [15:0] cpl_free;

  fsl_regs_credit #(
      .DEC_QUEUE (DEC_QUEUE),
      .ENC_QUEUE (ENC_QUEUE),
      .DEC_RESULT(DEC_RESULT),
      .ENC_RESULT(ENC_RESULT)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .dec_reserve(dec_reserve),
      .enc_reserve(enc_reserve),
      .dec_discard(dec_discard),
      .enc_discard(enc_discard),
      .dec_queue_return(dec_queue_pop),
      .enc_queue_return(enc_queue_pop),
      .dec_result_return(dec_result_return),
      .enc_result_return(enc_result_return),
      .dec_record(dec_record),
      .dec_record_hold(dec_record_hold),
      .late_leave(late_leave),
      .cpl_enable(cpl_enable),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod_value),
      .cpl_cons(cpl_cons_value),
      .cpl_advance(cpl_prod_advance),
      .dec_queue_free(dec_queue_free),
      .enc_queue_free(enc_queue_free),
      .dec_result_free(dec_result_free),
      .enc_result_free(enc_result_free),
      .cpl_free(cpl_free),
      .cpl_reserved(cpl_reserved),
      .dec_can_reserve(dec_can_reserve),
      .enc_can_reserve(enc_can_reserve)
  );

  // interrupt
  wire [1:0] irq_status;

  fsl_regs_irq u_irq (
      .clk(clk),
      .rst(rst),
      .symbol_strobe(symbol_strobe),
      .cpl_prod(cpl_prod_value),
      .cpl_cons(cpl_cons_value),
      .cpl_cons_write(ring_write_cpl && (write_word[2:0] == 3'd4)),
      .count_threshold(irq_count_reg),
      .timeout(irq_timeout_reg),
      .error_any(error_reg != {ERROR_W{1'b0}}),
      .enable(irq_enable_reg),
      .status(irq_status),
      .irq(irq)
  );

  // occasion release
  assign fw_release_valid = write_to(REG_OCC_RELEASE);
  assign fw_release_seq   = write_data[15:0];

  // control, halt and sticky errors
  wire [1:0] fetch_error = {enc_fetch_error, dec_fetch_error};
  wire [ERROR_W-1:0] error_new;

  assign error_new[ERR_DEC_FETCH] = dec_fetch_error;
  assign error_new[ERR_ENC_FETCH] = enc_fetch_error;
  assign error_new[ERR_RECORD_WRITE] = record_write_error;
  assign error_new[ERR_DOORBELL] = dec_index_error || enc_index_error || cpl_index_error;
  assign error_new[ERR_LLR_OVERFLOW] = llr_overflow;
  assign error_new[ERR_TIMING] = err_timing;

  wire [ERROR_W-1:0] error_clear = write_to(REG_ERROR) ? write_data[ERROR_W-1:0] : {ERROR_W{1'b0}};

  // A halt clears only on a CTRL write that leaves the enable low, so a halt that meets
  // the write clearing the enable stays set until firmware clears the enable again.
  wire [1:0] halt_clear = ctrl_write ? ~write_data[1:0] : 2'b00;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg <= 3'd0;
      halted_reg <= 2'd0;
      error_reg <= {ERROR_W{1'b0}};
      irq_enable_reg <= 2'd0;
      irq_count_reg <= 16'd1;
      irq_timeout_reg <= 16'd0;
    end else begin
      if (ctrl_write) begin
        ctrl_reg <= write_data[2:0];
      end
      halted_reg <= (halted_reg & ~halt_clear) | fetch_error;
      error_reg  <= (error_reg & ~error_clear) | error_new;
      if (write_to(REG_IRQ_ENABLE)) begin
        irq_enable_reg <= write_data[1:0];
      end
      if (write_to(REG_IRQ_COUNT)) begin
        irq_count_reg <= write_data[15:0];
      end
      if (write_to(REG_IRQ_TIMEOUT)) begin
        irq_timeout_reg <= write_data[15:0];
      end
    end
  end

  // read mux
  reg  [31:0] read_value;

  wire [31:0] status_value = {26'd0, strobe_seen, cpl_busy_any, enc_busy, dec_busy, halted_reg};

  function automatic [31:0] ring_value;
    input [2:0] field;
    input [57:0] base;
    input [3:0] size;
    input [15:0] prod;
    input [15:0] cons;
    begin
      case (field)
        3'd0: ring_value = {base[25:0], 6'd0};
        3'd1: ring_value = base[57:26];
        3'd2: ring_value = {28'd0, size};
        3'd3: ring_value = {16'd0, prod};
        3'd4: ring_value = {16'd0, cons};
        default: ring_value = 32'd0;
      endcase
    end
  endfunction

  always @* begin
    case (read_word)
      REG_ID: read_value = ID_VALUE;
      REG_BUILD: read_value = BUILD_VALUE;
      REG_CTRL: read_value = {29'd0, ctrl_reg};
      REG_STATUS: read_value = status_value;
      REG_ERROR: read_value = {{(32 - ERROR_W) {1'b0}}, error_reg};
      REG_IRQ_STATUS: read_value = {30'd0, irq_status};
      REG_IRQ_ENABLE: read_value = {30'd0, irq_enable_reg};
      REG_IRQ_COUNT: read_value = {16'd0, irq_count_reg};
      REG_IRQ_TIMEOUT: read_value = {16'd0, irq_timeout_reg};
      REG_CREDITS: read_value = {enc_result_free, dec_result_free, enc_queue_free, dec_queue_free};
      REG_CPL_FREE: read_value = {16'd0, cpl_free};
      REG_OCC_WATERMARK: read_value = {occ_watermark_valid, 15'd0, occ_watermark};
      REG_OCC_DROPS: read_value = occ_drops;
      REG_OCC_STATUS: read_value = {24'd0, occ_status};
      REG_OCC_SEQ: read_value = occ_seq;
      REG_SLOT_TIME: read_value = strobe_slot;
      REG_STROBE_CYCLE: read_value = strobe_cycle;
      REG_CYCLE: read_value = cycle;
      default: begin
        case (read_word[9:3])
          BLOCK_DEC:
          read_value = ring_value(read_word[2:0], dec_base, dec_size, dec_prod, dec_cons);
          BLOCK_ENC:
          read_value = ring_value(read_word[2:0], enc_base, enc_size, enc_prod, enc_cons);
          BLOCK_CPL:
          read_value =
              ring_value(read_word[2:0], cpl_base, cpl_size, cpl_prod_value, cpl_cons_value);
          default: read_value = 32'd0;
        endcase
      end
    endcase
  end

  // responses
  always @(posedge clk) begin
    if (rst) begin
      write_response_reg <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else if (write_cycle) begin
      write_response_reg <= 1'b1;
      s_axil_bresp <= (write_full && mapped(write_word)) ? RESP_OKAY : RESP_SLVERR;
    end else if (s_axil_bready) begin
      write_response_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      read_response_reg <= 1'b0;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= 32'd0;
    end else if (read_cycle) begin
      read_response_reg <= 1'b1;
      s_axil_rresp <= mapped(read_word) ? RESP_OKAY : RESP_SLVERR;
      s_axil_rdata <= read_value;
    end else if (s_axil_rready) begin
      read_response_reg <= 1'b0;
    end
  end

endmodule
