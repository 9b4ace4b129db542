// Determinant of a 2x2 Hermitian block, normalized to one exponent
module ane_herm_inv_det
  import ane_mmse_pkg::*;
(
    input  logic   i_clk,
    input  herm2_t i_m,
    input  mexp_t  i_exp,
    output mman_t  o_det,
    output mexp_t  o_exp
);

  localparam int unsigned PROD_LAT = 2;

  inv_prod_t diag_r;
  inv_prod_t off_re_r;
  inv_prod_t off_im_r;
  inv_sum_t det_r;
  mexp_t exp_d;

  // m00 m11 - |m01|^2
  always_ff @(posedge i_clk) begin
    diag_r   <= inv_mul(i_m.m00, i_m.m11);
    off_re_r <= inv_mul(i_m.m01.re, i_m.m01.re);
    off_im_r <= inv_mul(i_m.m01.im, i_m.m01.im);
    det_r    <= INV_SUM_W'(diag_r) - INV_SUM_W'(off_re_r) - INV_SUM_W'(off_im_r);
  end

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(PROD_LAT)
  ) u_exp (
      .i_clk(i_clk),
      .i_d  (i_exp),
      .o_q  (exp_d)
  );

  // Normalize
  logic signed [INV_SUM_W-1:0] norm_in[1];
  logic signed [M_W:0] norm_out[1];

  assign norm_in[0] = det_r;

  ane_mmse_norm #(
      .N_VAL(1),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W + 1),
      .EXP_W(MEXP_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_val(norm_in),
      .i_exp(exp_d),
      .o_val(norm_out),
      .o_exp(o_exp)
  );

  // A determinant that rounding made negative is taken as zero
  assign o_det = norm_out[0][M_W] ? '0 : norm_out[0][M_W-1:0];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (INV_ST_CN == PROD_LAT + NORM_LAT && INV_ST_DE == INV_ST_EN + PROD_LAT + NORM_LAT)
    else $error("ane_herm_inv_det: latency does not match the inverter schedule");
  end
`endif

endmodule
