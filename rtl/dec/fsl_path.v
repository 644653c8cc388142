`include "fsl_defs.vh"

module fsl_path #(
    parameter LIST_SIZE = 8
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   dec_init,
    input  wire                                   upd_valid,
    input  wire [       LIST_SIZE*`FSL_PEN_W-1:0] upd_delta,
    input  wire                                   split_valid,
    input  wire [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen0,
    input  wire [       LIST_SIZE*`FSL_PEN_W-1:0] split_pen1,
    output wire                                   sel_valid,
    output wire [LIST_SIZE*$clog2(LIST_SIZE)-1:0] sel_parent,
    output wire [                  LIST_SIZE-1:0] sel_branch,
    output wire [                  LIST_SIZE-1:0] sel_live,
    output wire [                  LIST_SIZE-1:0] live,
    output wire [        LIST_SIZE*`FSL_PM_W-1:0] metric
);

  localparam PM_W = `FSL_PM_W;
  localparam PEN_W = `FSL_PEN_W;
  localparam SUM_W = PEN_W + 1;
  localparam [PM_W-1:0] PM_MAX = `FSL_PM_MAX;

  integer l;
  integer k;

  reg [LIST_SIZE-1:0] live_reg;
  reg [LIST_SIZE*PM_W-1:0] metric_reg;

  assign live   = live_reg;
  assign metric = metric_reg;

  // selection pipeline
  wire [LIST_SIZE*PM_W-1:0] sel_metric;

  fsl_path_sel #(
      .LIST_SIZE(LIST_SIZE)
  ) u_sel (
      .clk(clk),
      .rst(rst),
      .split_valid(split_valid),
      .live(live_reg),
      .metric(metric_reg),
      .split_pen0(split_pen0),
      .split_pen1(split_pen1),
      .sel_valid(sel_valid),
      .sel_parent(sel_parent),
      .sel_branch(sel_branch),
      .sel_live(sel_live),
      .sel_metric(sel_metric)
  );

  // metric update, saturating add
  reg [SUM_W-1:0] upd_sum;
  reg [LIST_SIZE*PM_W-1:0] upd_added;
  reg upd_stage_reg;
  reg [LIST_SIZE*PM_W-1:0] upd_added_reg;

  always @* begin
    upd_added = {LIST_SIZE * PM_W{1'b0}};
    upd_sum   = {SUM_W{1'b0}};
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      upd_sum = {{(SUM_W - PM_W) {1'b0}}, metric_reg[l*PM_W+:PM_W]} + {1'b0, upd_delta[l*PEN_W+:PEN_W]};
      if (!live_reg[l]) begin
        upd_added[l*PM_W+:PM_W] = {PM_W{1'b0}};
      end else if (|upd_sum[SUM_W-1:PM_W]) begin
        upd_added[l*PM_W+:PM_W] = PM_MAX;
      end else begin
        upd_added[l*PM_W+:PM_W] = upd_sum[PM_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      upd_stage_reg <= 1'b0;
    end else begin
      upd_stage_reg <= upd_valid;
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      upd_added_reg <= upd_added;
    end
  end

  // metric update, normalization
  reg [LIST_SIZE-1:0] lowest;
  reg [PM_W-1:0] upd_floor;
  reg [LIST_SIZE*PM_W-1:0] upd_norm;

  always @* begin
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      lowest[l] = live_reg[l];
      for (k = 0; k < LIST_SIZE; k = k + 1) begin
        if (k < l) begin
          if (live_reg[k] && upd_added_reg[k*PM_W+:PM_W] <= upd_added_reg[l*PM_W+:PM_W]) begin
            lowest[l] = 1'b0;
          end
        end else if (k > l) begin
          if (live_reg[k] && upd_added_reg[k*PM_W+:PM_W] < upd_added_reg[l*PM_W+:PM_W]) begin
            lowest[l] = 1'b0;
          end
        end
      end
    end
    upd_floor = {PM_W{1'b0}};
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      if (lowest[l]) begin
        upd_floor = upd_floor | upd_added_reg[l*PM_W+:PM_W];
      end
    end
    for (l = 0; l < LIST_SIZE; l = l + 1) begin
      if (live_reg[l]) begin
        upd_norm[l*PM_W+:PM_W] = upd_added_reg[l*PM_W+:PM_W] - upd_floor;
      end else begin
        upd_norm[l*PM_W+:PM_W] = {PM_W{1'b0}};
      end
    end
  end

  // slot state
  always @(posedge clk) begin
    if (rst) begin
      live_reg   <= {LIST_SIZE{1'b0}};
      metric_reg <= {LIST_SIZE * PM_W{1'b0}};
    end else if (dec_init) begin
      live_reg   <= {{(LIST_SIZE - 1) {1'b0}}, 1'b1};
      metric_reg <= {LIST_SIZE * PM_W{1'b0}};
    end else if (sel_valid) begin
      live_reg   <= sel_live;
      metric_reg <= sel_metric;
    end else if (upd_stage_reg) begin
      metric_reg <= upd_norm;
    end
  end

endmodule
