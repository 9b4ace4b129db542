// Scales one max-log metric to a soft bit: round(metric * scale * 2^-shift),
// saturated to +-127. A non-positive shift saturates every non-zero metric,
// because the smallest non-zero metric times the smallest scale exceeds 127.
module ane_demap_llr
  import ane_pkg::*;
#(
    parameter int unsigned D_W = 25,
    parameter int unsigned SCALE_W = 16,
    parameter int unsigned SHIFT_W = 8
) (
    input  logic                      i_clk,
    input  logic signed [    D_W-1:0] i_metric,
    input  logic        [SCALE_W-1:0] i_scale,
    input  logic signed [SHIFT_W-1:0] i_shift,
    output logic signed [  LLR_W-1:0] o_llr,
    output logic                      o_sat
);

  localparam int unsigned Q_W = D_W + SCALE_W;
  localparam int unsigned SHIFT_MAX = Q_W;
  localparam logic signed [Q_W-1:0] LLR_MAX = Q_W'(127);

  // Product
  logic signed [Q_W-1:0] product_r;
  logic signed [SHIFT_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    product_r <= Q_W'(i_metric) * $signed({1'b0, i_scale});
    shift_r   <= i_shift;
  end

  // Shift all but the rounding bit
  logic signed [Q_W-1:0] coarse_nxt;
  logic signed [Q_W-1:0] coarse_r;
  logic huge_nxt;
  logic huge_r;

  always_comb begin
    logic [SHIFT_W-1:0] amount;
    huge_nxt = shift_r <= 0;
    amount   = SHIFT_W'(shift_r - 1);
    if (huge_nxt) begin
      coarse_nxt = product_r;
    end else if (amount >= SHIFT_W'(SHIFT_MAX)) begin
      coarse_nxt = '0;
    end else begin
      coarse_nxt = product_r >>> amount;
    end
  end

  always_ff @(posedge i_clk) begin
    coarse_r <= coarse_nxt;
    huge_r   <= huge_nxt;
  end

  // Round and saturate
  logic signed [Q_W-1:0] rounded;
  logic signed [LLR_W-1:0] llr_nxt;
  logic sat_nxt;

  always_comb begin
    rounded = (coarse_r + Q_W'(1)) >>> 1;
    if (huge_r) begin
      sat_nxt = coarse_r != '0;
      llr_nxt = coarse_r < 0 ? -LLR_W'(127) : LLR_W'(127);
      if (coarse_r == '0) begin
        llr_nxt = '0;
      end
    end else if (rounded > LLR_MAX) begin
      sat_nxt = 1'b1;
      llr_nxt = LLR_W'(127);
    end else if (rounded < -LLR_MAX) begin
      sat_nxt = 1'b1;
      llr_nxt = -LLR_W'(127);
    end else begin
      sat_nxt = 1'b0;
      llr_nxt = rounded[LLR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr <= llr_nxt;
    o_sat <= sat_nxt;
  end

endmodule
