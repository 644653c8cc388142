module fsl_sched_timer #(
    parameter CYCLE_W  = 32,
    parameter N_STROBE = 4,
    parameter C_SCH    = 32
) (
    input clk,
    input rst,
    input [31:0] slot_time,
    input symbol_strobe,
    output reg [CYCLE_W-1:0] cycle,
    output reg [CYCLE_W-1:0] cycle_plus_adm,
    output reg [CYCLE_W-1:0] cycle_plus_sch,
    output reg strobe_seen,
    output reg [CYCLE_W-1:0] strobe_cycle,
    output reg [31:0] strobe_slot,
    output latest_seen,
    output [CYCLE_W-1:0] latest_cycle,
    output [31:0] latest_slot,

    // kept strobes, newest first, none of them on this cycle
    output reg [N_STROBE-1:0] kept_valid,
    output reg [N_STROBE-1:0] kept_held,
    output [CYCLE_W*N_STROBE-1:0] kept_cycle,
    output [CYCLE_W*N_STROBE-1:0] kept_cycle_adm,
    output [32*N_STROBE-1:0] kept_slot
);

  localparam [CYCLE_W-1:0] D_ADM = 4;
  localparam [CYCLE_W-1:0] SCH_SPACING = C_SCH;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= {CYCLE_W{1'b0}};
      cycle_plus_adm <= D_ADM;
      cycle_plus_sch <= SCH_SPACING;
      strobe_seen <= 1'b0;
      strobe_cycle <= {CYCLE_W{1'b0}};
      strobe_slot <= 32'd0;
    end else begin
      cycle <= cycle + 1'b1;
      cycle_plus_adm <= cycle_plus_adm + 1'b1;
      cycle_plus_sch <= cycle_plus_sch + 1'b1;
      if (symbol_strobe) begin
        strobe_seen  <= 1'b1;
        strobe_cycle <= cycle;
        strobe_slot  <= slot_time;
      end
    end
  end

  // a strobe counts from its own cycle
  assign latest_seen  = strobe_seen || symbol_strobe;
  assign latest_cycle = symbol_strobe ? cycle : strobe_cycle;
  assign latest_slot  = symbol_strobe ? slot_time : strobe_slot;

  // strobe history, shifted at the end of each strobe cycle
  reg [CYCLE_W-1:0] kept_cycle_reg[0:N_STROBE-1];
  reg [CYCLE_W-1:0] kept_adm_reg[0:N_STROBE-1];
  reg [31:0] kept_slot_reg[0:N_STROBE-1];
  reg [N_STROBE-1:0] held_keep;
  integer i;

  // an entry is held through the cycle on which the counter is its cycle + 2^(CYCLE_W-2)
  always @(*) begin
    for (i = 0; i < N_STROBE; i = i + 1) begin
      held_keep[i] = kept_held[i] && (cycle != {
        kept_cycle_reg[i][CYCLE_W-1:CYCLE_W-2] + 2'd1, kept_cycle_reg[i][CYCLE_W-3:0]
      });
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      kept_valid <= {N_STROBE{1'b0}};
      kept_held  <= {N_STROBE{1'b0}};
    end else if (symbol_strobe) begin
      kept_valid <= {kept_valid[N_STROBE-2:0], 1'b1};
      kept_held  <= {held_keep[N_STROBE-2:0], 1'b1};
    end else begin
      kept_held <= held_keep;
    end
  end

  always @(posedge clk) begin
    if (symbol_strobe) begin
      kept_cycle_reg[0] <= cycle;
      kept_adm_reg[0]   <= cycle_plus_adm;
      kept_slot_reg[0]  <= slot_time;
      for (i = 1; i < N_STROBE; i = i + 1) begin
        kept_cycle_reg[i] <= kept_cycle_reg[i-1];
        kept_adm_reg[i]   <= kept_adm_reg[i-1];
        kept_slot_reg[i]  <= kept_slot_reg[i-1];
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < N_STROBE; entry = entry + 1) begin : g_kept
      assign kept_cycle[CYCLE_W*entry+:CYCLE_W] = kept_cycle_reg[entry];
      assign kept_cycle_adm[CYCLE_W*entry+:CYCLE_W] = kept_adm_reg[entry];
      assign kept_slot[32*entry+:32] = kept_slot_reg[entry];
    end
  endgenerate

endmodule
