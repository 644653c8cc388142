// instruction costs in cycles, tabulated per stage
function automatic logic [9:0] node_cost(logic [3:0] op, logic [3:0] s);
    case (op)
      `FSL_OP_C: return 10'd1;
      `FSL_OP_R0, `FSL_OP_PC: return 10'd3;
      `FSL_OP_LEAF: return 10'd5;
      `FSL_OP_REP:
      case (s)
        4'd1, 4'd2: return 10'd8;
        4'd3: return 10'd8;
        4'd4: return 10'd9;
        4'd5: return 10'd11;
        default: return 10'd15;
      endcase
      `FSL_OP_R1:
      case (s)
        4'd1: return 10'd11;
        4'd2: return 10'd19;
        4'd3: return 10'd35;
        4'd4: return 10'd68;
        4'd5: return 10'd134;
        default: return 10'd266;
      endcase
      `FSL_OP_SPC:
      case (s)
        4'd2: return 10'd17;
        4'd3: return 10'd33;
        4'd4: return 10'd66;
        4'd5: return 10'd132;
        default: return 10'd264;
      endcase
      default: return 10'd0;
    endcase
endfunction

function automatic logic [9:0] cost(logic [31:0] w, logic [3:0] n);
    logic [3:0] op;
    logic [3:0] s;
    logic [9:0] beats;
    op = w[3:0];
    s  = w[7:4];
    beats = (s >= 4'd8) ? (10'd1 << (s - 4'd7)) : 10'd1;
    if (op == `FSL_OP_F || op == `FSL_OP_G) begin
      if (s == n) return 10'd2 + beats;
      if (s >= 4'd7) return 10'd2 + 10'd3 * beats;
      return 10'd2;
    end
    return node_cost(op, s);
endfunction

// word shapes a legal schedule can hold at code length 2^n
function automatic logic shape_ok(logic [31:0] w, logic [3:0] n);
  logic [3:0] op;
  logic [3:0] s;
  op = w[3:0];
  s  = w[7:4];
  if (w[31:29] != 3'b000) return 1'b0;
  case (op)
    `FSL_OP_F, `FSL_OP_G, `FSL_OP_C: return s >= 4'd1 && s <= n;
    `FSL_OP_REP, `FSL_OP_R1: return s >= 4'd1 && s <= n && s <= 4'd6;
    `FSL_OP_R0: return s <= n && s <= 4'd6;
    `FSL_OP_SPC: return s >= 4'd2 && s <= n && s <= 4'd6;
    `FSL_OP_LEAF, `FSL_OP_PC: return s == 4'd0;
    `FSL_OP_END: return 1'b1;
    default: return 1'b0;
  endcase
endfunction
