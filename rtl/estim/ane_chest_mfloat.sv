// Scales an unsigned sum by a constant and packs it as a mini-float. The
// constant is man * 2^(-15 - exp) with man normalized to 16 bits. The
// mantissa is truncated, not rounded, so that it never overflows.
module ane_chest_mfloat
  import ane_pkg::*;
  import ane_chest_pkg::*;
#(
    parameter int unsigned IN_W = 56
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic        [   IN_W-1:0] i_sum,
    input  logic        [SCALE_W-1:0] i_scale_man,
    input  logic signed [        7:0] i_scale_exp,
    output logic                      o_valid,
    output mfloat_t                   o_value
);
  localparam int unsigned LATENCY = 4;
  localparam int unsigned LEAD_W = $clog2(IN_W);
  localparam int unsigned NORM_BITS = 16;
  localparam int unsigned PRODUCT_W = NORM_BITS + SCALE_W;
  localparam int signed EXP_MAX = 2 ** (EXP_W - 1) - 1;
  localparam int signed EXP_MIN = -(2 ** (EXP_W - 1));

  logic        [  LATENCY-1:0] valid_r;
  logic        [     IN_W-1:0] sum_r;
  logic        [   LEAD_W-1:0] lead_r;
  logic        [   LEAD_W-1:0] lead_nxt;
  logic                        zero_r;
  logic                        zero_rr;
  logic                        zero_rrr;
  logic        [NORM_BITS-1:0] norm_r;
  logic signed [          9:0] exp_r;
  logic signed [          9:0] exp_rr;
  logic        [PRODUCT_W-1:0] product_r;
  logic        [  SCALE_W-1:0] scale_man_r;
  logic signed [          9:0] exp_out;
  mfloat_t                     value_r;

  // Leading one
  always_comb begin
    lead_nxt = '0;
    for (int unsigned i = 0; i < IN_W; i++) begin
      if (i_sum[i]) begin
        lead_nxt = LEAD_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= i_sum;
    lead_r <= lead_nxt;
    zero_r <= i_sum == '0;
    scale_man_r <= i_scale_man;
    exp_r <= signed'(10'(lead_r)) - 10'(i_scale_exp);
  end

  // Normalize to 16 bits
  always_ff @(posedge i_clk) begin
    if (lead_r >= LEAD_W'(NORM_BITS - 1)) begin
      norm_r <= NORM_BITS'(sum_r >> (lead_r - LEAD_W'(NORM_BITS - 1)));
    end else begin
      norm_r <= NORM_BITS'(sum_r << (LEAD_W'(NORM_BITS - 1) - lead_r));
    end
    zero_rr <= zero_r;
    exp_rr  <= exp_r;
  end

  // Scale
  always_ff @(posedge i_clk) begin
    product_r <= PRODUCT_W'(norm_r) * PRODUCT_W'(scale_man_r);
    zero_rrr  <= zero_rr;
  end

  // Pack: value is product * 2^(lead - 30 - exp)
  assign exp_out = product_r[PRODUCT_W-1] ? exp_rr + 10'sd1 : exp_rr;

  always_ff @(posedge i_clk) begin
    if (zero_rrr || exp_out < 10'(EXP_MIN)) begin
      value_r <= '0;
    end else if (exp_out > 10'(EXP_MAX)) begin
      value_r <= '{exp: EXP_W'(EXP_MAX), man: '1};
    end else begin
      value_r.exp <= EXP_W'(exp_out);
      value_r.man <= product_r[PRODUCT_W-1] ? product_r[PRODUCT_W-1-:MAN_W] :
          product_r[PRODUCT_W-2-:MAN_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_value = value_r;

endmodule
