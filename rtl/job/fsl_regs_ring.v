module fsl_regs_ring #(
    parameter COMPLETION = 0
) (
    input wire clk,
    input wire rst,

    input wire enable,
    input wire busy,

    input wire write,
    input wire [2:0] write_field,
    input wire [31:0] write_data,

    input wire advance,

    output wire [57:0] base,
    output wire [3:0] size,
    output wire [15:0] prod,
    output wire [15:0] cons,
    output reg index_error
);

  localparam [2:0] FIELD_BASE_LO = 3'd0;
  localparam [2:0] FIELD_BASE_HI = 3'd1;
  localparam [2:0] FIELD_SIZE = 3'd2;
  localparam [2:0] FIELD_PROD = 3'd3;
  localparam [2:0] FIELD_CONS = 3'd4;

  reg [25:0] base_lo_reg;
  reg [31:0] base_hi_reg;
  reg [3:0] size_reg;
  reg [15:0] prod_reg;
  reg [15:0] cons_reg;
  reg [15:0] prod_next;
  reg [15:0] cons_next;

  wire open = !enable && !busy;
  wire [15:0] value = write_data[15:0];

  // firmware index check, against the indices at the start of the cycle
  wire [15:0] held = prod_reg - cons_reg;
  wire [15:0] offered = value - cons_reg;
  wire [15:0] capacity = 16'd1 << size_reg;
  wire submit_legal = (held <= offered) && (offered <= capacity);
  wire consume_legal = (offered <= held);

  wire write_prod = write && (write_field == FIELD_PROD);
  wire write_cons = write && (write_field == FIELD_CONS);

  assign base = {base_hi_reg, base_lo_reg};
  assign size = size_reg;
  assign prod = prod_reg;
  assign cons = cons_reg;

  always @* begin
    prod_next   = prod_reg;
    cons_next   = cons_reg;
    index_error = 1'b0;
    if (COMPLETION != 0) begin
      if (advance) begin
        prod_next = prod_reg + 1'b1;
      end else if (write_prod && open) begin
        prod_next = value;
      end
      if (write_cons) begin
        if (enable) begin
          if (consume_legal) begin
            cons_next = value;
          end else begin
            index_error = 1'b1;
          end
        end else if (!busy) begin
          cons_next = value;
        end
      end
    end else begin
      if (advance) begin
        cons_next = cons_reg + 1'b1;
      end else if (write_cons && open) begin
        cons_next = value;
      end
      if (write_prod) begin
        if (enable) begin
          if (submit_legal) begin
            prod_next = value;
          end else begin
            index_error = 1'b1;
          end
        end else if (!busy) begin
          prod_next = value;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      base_lo_reg <= 26'd0;
      base_hi_reg <= 32'd0;
      size_reg <= 4'd0;
      prod_reg <= 16'd0;
      cons_reg <= 16'd0;
    end else begin
      if (write && open) begin
        case (write_field)
          FIELD_BASE_LO: base_lo_reg <= write_data[31:6];
          FIELD_BASE_HI: base_hi_reg <= write_data;
          FIELD_SIZE: size_reg <= write_data[3:0];
          default: ;
        endcase
      end
      prod_reg <= prod_next;
      cons_reg <= cons_next;
    end
  end

endmodule
