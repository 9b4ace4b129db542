// Complex multiplier with rounding and saturation. The four products are
// registered first, then summed, rounded half up at bit SHIFT and saturated
// to OUT_W bits. Latency is two cycles and there is no valid.
module ane_cmul #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned OUT_W = 16,
    parameter int unsigned SHIFT = 15,
    parameter bit CONJ_B = 1'b0
) (
    input  logic                    i_clk,
    input  logic signed [  A_W-1:0] i_a_re,
    input  logic signed [  A_W-1:0] i_a_im,
    input  logic signed [  B_W-1:0] i_b_re,
    input  logic signed [  B_W-1:0] i_b_im,
    output logic signed [OUT_W-1:0] o_p_re,
    output logic signed [OUT_W-1:0] o_p_im
);

  localparam int unsigned PROD_W = A_W + B_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = (SHIFT > 0) ? SUM_W'(1) <<< (SHIFT - 1) : '0;
  localparam logic signed [OUT_W-1:0] OUT_MAX = signed'({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam logic signed [OUT_W-1:0] OUT_MIN = signed'({1'b1, {(OUT_W - 1) {1'b0}}});

  logic signed [   PROD_W-1:0] re_re_r;
  logic signed [   PROD_W-1:0] im_im_r;
  logic signed [   PROD_W-1:0] re_im_r;
  logic signed [   PROD_W-1:0] im_re_r;
  // Bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  // Products
  always_ff @(posedge i_clk) begin
    re_re_r <= i_a_re * i_b_re;
    im_im_r <= i_a_im * i_b_im;
    re_im_r <= i_a_re * i_b_im;
    im_re_r <= i_a_im * i_b_re;
  end

  // Sums with rounding constant
  if (CONJ_B) begin : g_conj
    assign sum_re = SUM_W'(re_re_r) + SUM_W'(im_im_r) + ROUND;
    assign sum_im = SUM_W'(im_re_r) - SUM_W'(re_im_r) + ROUND;
  end else begin : g_plain
    assign sum_re = SUM_W'(re_re_r) - SUM_W'(im_im_r) + ROUND;
    assign sum_im = SUM_W'(re_im_r) + SUM_W'(im_re_r) + ROUND;
  end

  assign shifted_re = signed'(sum_re[SUM_W-1:SHIFT]);
  assign shifted_im = signed'(sum_im[SUM_W-1:SHIFT]);

  // Saturation
  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [SHIFTED_W-1:0] value);
    if (SHIFTED_W <= OUT_W) begin
      return OUT_W'(value);
    end else if (value > SHIFTED_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (value < SHIFTED_W'(OUT_MIN)) begin
      return OUT_MIN;
    end else begin
      return OUT_W'(value);
    end
  endfunction

  always_ff @(posedge i_clk) begin
    o_p_re <= saturate(shifted_re);
    o_p_im <= saturate(shifted_im);
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (SHIFT < SUM_W)
    else $error("ane_cmul: SHIFT %0d leaves no product bits", SHIFT);
  end
`endif

endmodule
