// Output blocks of the Hermitian inverter and the scale-out. With rA = 1/det(A)
// and rE = 1/det(E) it forms X11 = rE adj(E), X01 = -rA rE K and
// X00 = rA adj(A) + rA^2 rE L, then aligns the three blocks to one exponent.
// A singular P leaves as all zeros with the lowest exponent.
module ane_herm_inv_out
  import ane_mmse_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  logic   i_singular,
    input  mside_t i_side,
    input  mexp_t  i_exp_in,
    input  herm2_t i_a,
    input  herm2_t i_e,
    input  mexp_t  i_e_exp,
    input  cmat2_t i_k,
    input  mexp_t  i_k_exp,
    input  herm2_t i_l,
    input  mexp_t  i_l_exp,
    input  mman_t  i_ra_man,
    input  mexp_t  i_ra_exp,
    input  mman_t  i_re_man,
    input  mexp_t  i_re_exp,
    output herm_t  o_pinv
);

  localparam int unsigned T_X11 = 1 + NORM_LAT;
  localparam int unsigned T_X01 = 3 + NORM_LAT;
  localparam int unsigned T_TERM2 = 5 + NORM_LAT;
  localparam int unsigned T_X00 = T_TERM2 + 1 + NORM_LAT;
  localparam int unsigned SIDE_W = $bits(mside_t);

  typedef logic [2*M_W-1:0] mprod_t;

  // Keep the top M_W bits of a product of two normalized mantissas
  function automatic mman_t top_man(input mprod_t p);
    return p[2*M_W-1] ? p[2*M_W-1-:M_W] : p[2*M_W-2-:M_W];
  endfunction

  function automatic mexp_t top_exp(input mprod_t p);
    return p[2*M_W-1] ? mexp_t'(M_W) : mexp_t'(M_W - 1);
  endfunction

  // The top bit of the rounded value is dropped: it only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mval_t shift_round(input mval_t value, input mexp_wide_t shift);
    logic signed [M_W:0] wide;
    if (shift <= 0) begin
      return value;
    end else if (shift >= mexp_wide_t'(M_W)) begin
      return '0;
    end else begin
      wide = ((M_W + 1)'(value) + ((M_W + 1)'(1) <<< (shift - 1))) >>> shift;
      return M_W'(wide);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mexp_t max_exp(input mexp_t a, input mexp_t b);
    return (a > b) ? a : b;
  endfunction


  // Valid, reset
  logic [T_X00-1:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[T_X00-2:0], i_valid};
    end
  end

  // ---------------------------------------------------------------------
  // Scalars rA rE and rA^2 rE

  mprod_t ae_prod_r;
  mexp_t  ae_exp_r;
  mman_t  ae_man_r;
  mexp_t  ae_exp2_r;
  mman_t  ra_man_r1;
  mman_t  ra_man_r2;
  mexp_t  ra_exp_r1;
  mexp_t  ra_exp_r2;
  mprod_t aae_prod_r;
  mexp_t  aae_exp_r;
  mman_t  aae_man_r;
  mexp_t  aae_exp2_r;

  always_ff @(posedge i_clk) begin
    ae_prod_r  <= i_ra_man * i_re_man;
    ae_exp_r   <= exp_add(i_ra_exp, i_re_exp);
    ra_man_r1  <= i_ra_man;
    ra_exp_r1  <= i_ra_exp;

    ae_man_r   <= top_man(ae_prod_r);
    ae_exp2_r  <= exp_add(ae_exp_r, top_exp(ae_prod_r));
    ra_man_r2  <= ra_man_r1;
    ra_exp_r2  <= ra_exp_r1;

    aae_prod_r <= ra_man_r2 * ae_man_r;
    aae_exp_r  <= exp_add(ra_exp_r2, ae_exp2_r);

    aae_man_r  <= top_man(aae_prod_r);
    aae_exp2_r <= exp_add(aae_exp_r, top_exp(aae_prod_r));
  end

  // ---------------------------------------------------------------------
  // X11 = rE adj(E) and the first term of X00, rA adj(A)

  logic signed [INV_SUM_W-1:0] x11_raw_r[4];
  mexp_t x11_exp_r;
  logic signed [INV_SUM_W-1:0] term1_raw_r[4];
  mexp_t term1_exp_r;

  always_ff @(posedge i_clk) begin
    x11_raw_r[0] <= inv_mul_man(i_e.m11, i_re_man);
    x11_raw_r[1] <= inv_mul_man(i_e.m00, i_re_man);
    x11_raw_r[2] <= -inv_mul_man(i_e.m01.re, i_re_man);
    x11_raw_r[3] <= -inv_mul_man(i_e.m01.im, i_re_man);
    x11_exp_r <= exp_add(i_e_exp, i_re_exp);
    term1_raw_r[0] <= inv_mul_man(i_a.m11, i_ra_man);
    term1_raw_r[1] <= inv_mul_man(i_a.m00, i_ra_man);
    term1_raw_r[2] <= -inv_mul_man(i_a.m01.re, i_ra_man);
    term1_raw_r[3] <= -inv_mul_man(i_a.m01.im, i_ra_man);
    term1_exp_r <= i_ra_exp;
  end

  logic signed [M_W-1:0] x11_norm_out[4];
  mexp_t x11_exp;
  logic signed [M_W-1:0] term1_norm_out[4];
  mexp_t term1_exp;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_x11_norm (
      .i_clk(i_clk),
      .i_val(x11_raw_r),
      .i_exp(x11_exp_r),
      .o_val(x11_norm_out),
      .o_exp(x11_exp)
  );

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_term1_norm (
      .i_clk(i_clk),
      .i_val(term1_raw_r),
      .i_exp(term1_exp_r),
      .o_val(term1_norm_out),
      .o_exp(term1_exp)
  );

  // ---------------------------------------------------------------------
  // X01 = -rA rE K

  cmat2_t k_ae;
  mexp_t k_exp_ae;
  logic signed [INV_SUM_W-1:0] x01_raw_r[8];
  mexp_t x01_exp_r;

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(2)
  ) u_k_ae (
      .i_clk(i_clk),
      .i_d  ({i_k, i_k_exp}),
      .o_q  ({k_ae, k_exp_ae})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        x01_raw_r[4*i+2*j]   <= -inv_mul_man(k_ae[i][j].re, ae_man_r);
        x01_raw_r[4*i+2*j+1] <= -inv_mul_man(k_ae[i][j].im, ae_man_r);
      end
    end
    x01_exp_r <= exp_add(k_exp_ae, ae_exp2_r);
  end

  logic signed [M_W-1:0] x01_norm_out[8];
  mexp_t x01_exp;

  ane_mmse_norm #(
      .N_VAL(8),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_x01_norm (
      .i_clk(i_clk),
      .i_val(x01_raw_r),
      .i_exp(x01_exp_r),
      .o_val(x01_norm_out),
      .o_exp(x01_exp)
  );

  // ---------------------------------------------------------------------
  // Second term of X00, rA^2 rE L, and the sum

  herm2_t l_aae;
  mexp_t l_exp_aae;
  logic signed [INV_SUM_W-1:0] term2_raw_r[4];
  mexp_t term2_exp_r;

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(4)
  ) u_l_aae (
      .i_clk(i_clk),
      .i_d  ({i_l, i_l_exp}),
      .o_q  ({l_aae, l_exp_aae})
  );

  always_ff @(posedge i_clk) begin
    term2_raw_r[0] <= inv_mul_man(l_aae.m00, aae_man_r);
    term2_raw_r[1] <= inv_mul_man(l_aae.m11, aae_man_r);
    term2_raw_r[2] <= inv_mul_man(l_aae.m01.re, aae_man_r);
    term2_raw_r[3] <= inv_mul_man(l_aae.m01.im, aae_man_r);
    term2_exp_r <= exp_add(l_exp_aae, aae_exp2_r);
  end

  logic signed [M_W-1:0] term2_norm_out[4];
  mexp_t term2_exp;
  logic signed [M_W-1:0] term1_sum[4];
  mexp_t term1_exp_sum;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_term2_norm (
      .i_clk(i_clk),
      .i_val(term2_raw_r),
      .i_exp(term2_exp_r),
      .o_val(term2_norm_out),
      .o_exp(term2_exp)
  );

  ane_delay #(
      .WIDTH(4 * M_W + MEXP_W),
      .DELAY(T_TERM2 - T_X11)
  ) u_term1_sum (
      .i_clk(i_clk),
      .i_d({term1_norm_out[0], term1_norm_out[1], term1_norm_out[2], term1_norm_out[3], term1_exp}),
      .o_q({term1_sum[0], term1_sum[1], term1_sum[2], term1_sum[3], term1_exp_sum})
  );

  logic signed [M_W:0] x00_raw_nxt[4];
  logic signed [M_W:0] x00_raw_r[4];
  mexp_t x00_exp_nxt;
  mexp_t x00_exp_r;

  always_comb begin
    x00_exp_nxt = max_exp(term1_exp_sum, term2_exp);
    for (int k = 0; k < 4; k++) begin
      x00_raw_nxt[k] = (M_W + 1)'(shift_round(term1_sum[k], exp_diff(x00_exp_nxt, term1_exp_sum))) +
          (M_W + 1)'(shift_round(term2_norm_out[k], exp_diff(x00_exp_nxt, term2_exp)));
    end
  end

  always_ff @(posedge i_clk) begin
    x00_raw_r <= x00_raw_nxt;
    x00_exp_r <= x00_exp_nxt;
  end

  logic signed [M_W-1:0] x00_norm_out[4];
  mexp_t x00_exp;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (M_W + 1),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_x00_norm (
      .i_clk(i_clk),
      .i_val(x00_raw_r),
      .i_exp(x00_exp_r),
      .o_val(x00_norm_out),
      .o_exp(x00_exp)
  );

  // ---------------------------------------------------------------------
  // Scale-out

  logic signed [M_W-1:0] x11_out[4];
  mexp_t x11_exp_out;
  logic signed [M_W-1:0] x01_out[8];
  mexp_t x01_exp_out;
  mside_t side_out;
  mexp_t exp_in_out;
  logic singular_out;
  herm_t pinv_nxt;

  ane_delay #(
      .WIDTH(4 * M_W + MEXP_W),
      .DELAY(T_X00 - T_X11)
  ) u_x11_out (
      .i_clk(i_clk),
      .i_d  ({x11_norm_out[0], x11_norm_out[1], x11_norm_out[2], x11_norm_out[3], x11_exp}),
      .o_q  ({x11_out[0], x11_out[1], x11_out[2], x11_out[3], x11_exp_out})
  );

  ane_delay #(
      .WIDTH(8 * M_W + MEXP_W),
      .DELAY(T_X00 - T_X01)
  ) u_x01_out (
      .i_clk(i_clk),
      .i_d({
        x01_norm_out[0],
        x01_norm_out[1],
        x01_norm_out[2],
        x01_norm_out[3],
        x01_norm_out[4],
        x01_norm_out[5],
        x01_norm_out[6],
        x01_norm_out[7],
        x01_exp
      }),
      .o_q({
        x01_out[0],
        x01_out[1],
        x01_out[2],
        x01_out[3],
        x01_out[4],
        x01_out[5],
        x01_out[6],
        x01_out[7],
        x01_exp_out
      })
  );

  ane_delay #(
      .WIDTH(SIDE_W + MEXP_W + 1),
      .DELAY(T_X00)
  ) u_side_out (
      .i_clk(i_clk),
      .i_d  ({i_side, i_exp_in, i_singular}),
      .o_q  ({side_out, exp_in_out, singular_out})
  );

  always_comb begin
    mexp_t exp_out;
    mexp_wide_t shift00;
    mexp_wide_t shift01;
    mexp_wide_t shift11;

    exp_out = max_exp(max_exp(x00_exp, x01_exp_out), x11_exp_out);
    shift00 = exp_diff(exp_out, x00_exp);
    shift01 = exp_diff(exp_out, x01_exp_out);
    shift11 = exp_diff(exp_out, x11_exp_out);

    pinv_nxt.side = side_out;
    pinv_nxt.side.valid = valid_pipe_r[T_X00-1];
    pinv_nxt.exp = exp_sat(exp_diff(exp_out, exp_in_out));
    pinv_nxt.diag[0] = shift_round(x00_norm_out[0], shift00);
    pinv_nxt.diag[1] = shift_round(x00_norm_out[1], shift00);
    pinv_nxt.off[0].re = shift_round(x00_norm_out[2], shift00);
    pinv_nxt.off[0].im = shift_round(x00_norm_out[3], shift00);
    pinv_nxt.diag[2] = shift_round(x11_out[0], shift11);
    pinv_nxt.diag[3] = shift_round(x11_out[1], shift11);
    pinv_nxt.off[5].re = shift_round(x11_out[2], shift11);
    pinv_nxt.off[5].im = shift_round(x11_out[3], shift11);
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        pinv_nxt.off[off_index(i, 2+j)].re = shift_round(x01_out[4*i+2*j], shift01);
        pinv_nxt.off[off_index(i, 2+j)].im = shift_round(x01_out[4*i+2*j+1], shift01);
      end
    end

    // Singular P
    if (singular_out) begin
      pinv_nxt.exp  = MEXP_MIN;
      pinv_nxt.diag = '0;
      pinv_nxt.off  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pinv <= '0;
    end else begin
      o_pinv <= pinv_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (T_X00 + 1 == INV_OUT_LAT)
    else
      $error(
          "ane_herm_inv_out: schedule gives %0d cycles, package says %0d", T_X00 + 1, INV_OUT_LAT
      );
  end

  a_ra_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_ra_man[M_W-1])
  else $error("ane_herm_inv_out: 1/det(A) mantissa not normalized");

  a_re_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_re_man[M_W-1])
  else $error("ane_herm_inv_out: 1/det(E) mantissa not normalized");
`endif

endmodule
