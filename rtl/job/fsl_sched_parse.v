`include "fsl_defs.vh"

module fsl_sched_parse (
    input [351:0] desc,
    output [15:0] tag,
    output [`FSL_MODE_W-1:0] mode,
    output last_of_occasion,
    output descramble,
    output pdcch,
    output [`FSL_A_W-1:0] a,
    output [`FSL_E_W-1:0] e,
    output [31:0] start,
    output [29:0] budget,
    output [15:0] occasion,
    output [2:0] rnti_count,
    output [13:0] llr_offset,
    output [7:0] first_cce,
    output [2:0] al_log2,
    output [1:0] duration,
    output interleaved,
    output [7:0] coreset_cces,
    output [1:0] bundle,
    output [1:0] il_size,
    output [8:0] shift,
    output [30:0] c_init,
    output [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] rnti,
    output bad
);

  localparam [7:0] OPCODE_DECODE = 8'h01;
  localparam [15:0] BUFFER_LLRS = 16'd16384;
  localparam [8:0] SHIFT_MAX = 9'd274;

  // reserved descriptor bits are ignored
  wire [75:0] reserved_unused = {
    desc[287],
    desc[255:233],
    desc[223:220],
    desc[215],
    desc[211],
    desc[191:174],
    desc[159:147],
    desc[127:126],
    desc[63:54],
    desc[15:13]
  };

  wire [7:0] opcode = desc[7:0];

  assign mode = desc[9:8];
  assign last_of_occasion = desc[10];
  assign descramble = desc[11];
  assign pdcch = desc[12];
  assign tag = desc[31:16];
  assign a = desc[32+:8];
  assign e = desc[32+8+:14];
  assign start = desc[32*2+:32];
  assign budget = desc[32*3+:30];
  assign occasion = desc[32*4+:16];
  assign rnti_count = desc[32*4+16+:3];
  assign llr_offset = desc[32*5+:14];
  assign first_cce = desc[32*6+:8];
  assign al_log2 = desc[32*6+16+:3];
  assign duration = desc[32*6+20+:2];
  assign interleaved = desc[32*6+22];
  assign coreset_cces = desc[32*6+8+:8];
  assign bundle = desc[32*6+24+:2];
  assign il_size = desc[32*6+26+:2];
  assign shift = desc[32*7+:9];
  assign c_init = desc[32*8+:31];
  assign rnti = desc[32*9+:64];

  // residue of the coreset size modulo 3
  function [1:0] mod3;
    input [7:0] value;
    integer i;
    begin
      mod3 = 2'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        case ({
          mod3, value[i]
        })
          3'b000:  mod3 = 2'd0;
          3'b001:  mod3 = 2'd1;
          3'b010:  mod3 = 2'd2;
          3'b011:  mod3 = 2'd0;
          3'b100:  mod3 = 2'd1;
          3'b101:  mod3 = 2'd2;
          default: mod3 = 2'd0;
        endcase
      end
    end
  endfunction

  wire [7:0] level = 8'd1 << al_log2;
  wire [15:0] e_llrs = {2'b00, e};
  wire [15:0] level_llrs = {8'd0, level} * 16'd108;
  wire [15:0] coreset_llrs = {8'd0, coreset_cces} * 16'd108;

  // descriptor fields
  wire bad_code = (opcode != OPCODE_DECODE) || (mode == `FSL_MODE_RAW);
  wire bad_rnti = (mode == `FSL_MODE_DCI) && ((rnti_count == 3'd0) || (rnti_count > 3'd4));
  wire bad_range = !pdcch && ({2'b00, llr_offset} + e_llrs > BUFFER_LLRS);

  // pdcch candidate
  wire bad_candidate = pdcch && ((mode != `FSL_MODE_DCI) || (al_log2 > 3'd4) || (duration == 2'd0)
      || (coreset_cces == 8'd0) || ({1'b0, first_cce} + {1'b0, level} > {1'b0, coreset_cces})
      || (e_llrs != level_llrs) || ({2'b00, llr_offset} + coreset_llrs > BUFFER_LLRS));

  // interleaved mapping
  wire bundle_even = (bundle != 2'd1);
  wire size_even = (il_size != 2'd1);
  wire bundle_three = (bundle != 2'd0);
  wire size_three = (il_size != 2'd0);
  wire bundle_allowed = (duration == 2'd3) ? (bundle != 2'd0) : (bundle != 2'd1);
  wire divides = !(bundle_even && size_even && coreset_cces[0])
      && !(bundle_three && size_three && (mod3(
      coreset_cces
  ) != 2'd0));
  wire bad_interleave = pdcch && interleaved && ((bundle == 2'd3) || (il_size == 2'd3)
      || !bundle_allowed || !divides || (shift > SHIFT_MAX));

  assign bad = bad_code || bad_rnti || bad_range || bad_candidate || bad_interleave;

endmodule
