// Schur complement E = D - B^H C / det(A) of the block inverter. We scale
// F = B^H C by the reciprocal of det(A) and align it to the grid of D with
// E_FRAC extra bits before the subtraction. Every input arrives at its own
// stage of the inverter schedule in the package.
module ane_herm_inv_schur
  import ane_mmse_pkg::*;
(
    input  logic   i_clk,
    input  cmat2_t i_b,
    input  herm2_t i_d,
    input  cmat2_t i_c,
    input  mexp_t  i_c_exp,
    input  mman_t  i_ra_man,
    input  mexp_t  i_ra_exp,
    output herm2_t o_e,
    output mexp_t  o_e_exp
);

  localparam int unsigned E_FRAC = 8;
  localparam int unsigned AL_W = M_W + E_FRAC + 2;
  localparam int unsigned N_VAL = 4;
  localparam int unsigned SUM_LAT = 4;
  localparam int unsigned LOW_W = INV_SUM_W / 2;
  localparam int unsigned HIGH_W = INV_SUM_W - LOW_W;
  localparam int unsigned SCALE_LAT = 2;

  // F = B^H C
  cmat2_t b_cn;
  inv_prod_t [1:0][3:0] f_diag_p_r;
  inv_cprod_t [1:0] f_off_p_r;
  inv_sum_t [1:0][1:0] f_diag_half_r;
  inv_csum_t [1:0] f_off_half_r;
  logic [3:0][LOW_W:0] f_low_r;
  logic [3:0][1:0][HIGH_W-1:0] f_high_r;
  inv_sum_t [3:0][1:0] f_pair;
  inv_sum_t [3:0] f_sum_r;
  mexp_t c_exp_fs;

  ane_delay #(
      .WIDTH($bits(cmat2_t)),
      .DELAY(INV_ST_C)
  ) u_b_cn (
      .i_clk(i_clk),
      .i_d  (i_b),
      .o_q  (b_cn)
  );

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      for (int k = 0; k < 2; k++) begin
        f_diag_p_r[j][2*k]   <= inv_mul(b_cn[k][j].re, i_c[k][j].re);
        f_diag_p_r[j][2*k+1] <= inv_mul(b_cn[k][j].im, i_c[k][j].im);
      end
    end
    for (int k = 0; k < 2; k++) begin
      f_off_p_r[k] <= inv_cmul_parts(b_cn[k][0], i_c[k][1]);
    end
  end

  // Re(conj(b) c) = rr + ii, Im(conj(b) c) = ri - ir
  // The four terms are added in two stages, a pair each first, because one
  // four-term sum of these widths missed the clock. The sums wrap alike, so
  // the result is the same. F still arrives before the reciprocal.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      f_diag_half_r[j][0] <= INV_SUM_W'(f_diag_p_r[j][0]) + INV_SUM_W'(f_diag_p_r[j][1]);
      f_diag_half_r[j][1] <= INV_SUM_W'(f_diag_p_r[j][2]) + INV_SUM_W'(f_diag_p_r[j][3]);
    end
    for (int k = 0; k < 2; k++) begin
      f_off_half_r[k].re <= INV_SUM_W'(f_off_p_r[k].rr) + INV_SUM_W'(f_off_p_r[k].ii);
      f_off_half_r[k].im <= INV_SUM_W'(f_off_p_r[k].ri) - INV_SUM_W'(f_off_p_r[k].ir);
    end
  end

  // The last sum is split at LOW_W too, the high half a stage later with the
  // low half's carry, because as one add it still missed the clock in the
  // block. F arrives at INV_ST_FN, which is no later than the reciprocal.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      f_pair[j][0] = f_diag_half_r[j][0];
      f_pair[j][1] = f_diag_half_r[j][1];
    end
    f_pair[2][0] = f_off_half_r[0].re;
    f_pair[2][1] = f_off_half_r[1].re;
    f_pair[3][0] = f_off_half_r[0].im;
    f_pair[3][1] = f_off_half_r[1].im;
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 4; v++) begin
      f_low_r[v] <= (LOW_W + 1)'(f_pair[v][0][LOW_W-1:0]) + (LOW_W + 1)'(f_pair[v][1][LOW_W-1:0]);
      f_high_r[v][0] <= f_pair[v][0][INV_SUM_W-1:LOW_W];
      f_high_r[v][1] <= f_pair[v][1][INV_SUM_W-1:LOW_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 4; v++) begin
      f_sum_r[v] <= {
        f_high_r[v][0] + f_high_r[v][1] + HIGH_W'(f_low_r[v][LOW_W]), f_low_r[v][LOW_W-1:0]
      };
    end
  end

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(SUM_LAT)
  ) u_c_exp_fs (
      .i_clk(i_clk),
      .i_d  (i_c_exp),
      .o_q  (c_exp_fs)
  );

  logic signed [INV_SUM_W-1:0] f_norm_in[N_VAL];
  logic signed [M_W-1:0] f_norm_out[N_VAL];
  mexp_t f_exp;

  assign f_norm_in[0] = f_sum_r[0];
  assign f_norm_in[1] = f_sum_r[1];
  assign f_norm_in[2] = f_sum_r[2];
  assign f_norm_in[3] = f_sum_r[3];

  ane_mmse_norm #(
      .N_VAL(N_VAL),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_f_norm (
      .i_clk(i_clk),
      .i_val(f_norm_in),
      .i_exp(c_exp_fs),
      .o_val(f_norm_out),
      .o_exp(f_exp)
  );

  // Meet the reciprocal
  herm2_t f_q;
  mexp_t  f_exp_q;
  mman_t  ra_man_q;
  mexp_t  ra_exp_q;

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(INV_ST_Q - INV_ST_FN)
  ) u_f_q (
      .i_clk(i_clk),
      .i_d  ({f_norm_out[0], f_norm_out[1], f_norm_out[2], f_norm_out[3], f_exp}),
      .o_q  ({f_q, f_exp_q})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W),
      .DELAY(INV_ST_Q - INV_ST_RA)
  ) u_ra_q (
      .i_clk(i_clk),
      .i_d  ({i_ra_man, i_ra_exp}),
      .o_q  ({ra_man_q, ra_exp_q})
  );

  // F / det(A)
  inv_sum_t [3:0] fra_r;
  mexp_t fra_exp_r;
  logic signed [AL_W-1:0] fra_align_nxt[N_VAL];
  logic signed [AL_W-1:0] fra_align_r[N_VAL];

  always_ff @(posedge i_clk) begin
    fra_r[0]  <= inv_mul_man(f_q.m00, ra_man_q);
    fra_r[1]  <= inv_mul_man(f_q.m11, ra_man_q);
    fra_r[2]  <= inv_mul_man(f_q.m01.re, ra_man_q);
    fra_r[3]  <= inv_mul_man(f_q.m01.im, ra_man_q);
    fra_exp_r <= exp_add(f_exp_q, ra_exp_q);
  end

  localparam inv_sum_t AL_MAX = inv_sum_t'({1'b0, {(AL_W - 1) {1'b1}}});
  localparam inv_sum_t AL_MIN = -AL_MAX - inv_sum_t'(1);

  // F rA never exceeds D for a positive definite P, so a left shift only
  // happens on a broken input and saturates
  always_comb begin
    mexp_wide_t shift;
    inv_sum_t   shifted;

    shifted = '0;
    shift   = mexp_wide_t'(fra_exp_r) + mexp_wide_t'(E_FRAC);
    for (int k = 0; k < N_VAL; k++) begin
      if (shift >= 0) begin
        if (fra_r[k] == '0) begin
          fra_align_nxt[k] = '0;
        end else begin
          fra_align_nxt[k] = fra_r[k][INV_SUM_W-1] ? AL_W'(AL_MIN) : AL_W'(AL_MAX);
        end
      end else begin
        if (shift <= -mexp_wide_t'(INV_SUM_W)) begin
          shifted = fra_r[k][INV_SUM_W-1] ? -inv_sum_t'(1) : '0;
        end else begin
          shifted = fra_r[k] >>> (-shift);
        end
        if (shifted > AL_MAX) begin
          fra_align_nxt[k] = AL_W'(AL_MAX);
        end else if (shifted < AL_MIN) begin
          fra_align_nxt[k] = AL_W'(AL_MIN);
        end else begin
          fra_align_nxt[k] = AL_W'(shifted);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fra_align_r <= fra_align_nxt;
  end

  // E = D - F rA
  herm2_t d_al;
  logic signed [AL_W:0] e_raw_r[N_VAL];
  logic signed [M_W-1:0] e_norm_out[N_VAL];

  ane_delay #(
      .WIDTH($bits(herm2_t)),
      .DELAY(INV_ST_Q + SCALE_LAT)
  ) u_d_al (
      .i_clk(i_clk),
      .i_d  (i_d),
      .o_q  (d_al)
  );

  always_ff @(posedge i_clk) begin
    e_raw_r[0] <= ((AL_W + 1)'(d_al.m00) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[0]);
    e_raw_r[1] <= ((AL_W + 1)'(d_al.m11) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[1]);
    e_raw_r[2] <= ((AL_W + 1)'(d_al.m01.re) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[2]);
    e_raw_r[3] <= ((AL_W + 1)'(d_al.m01.im) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[3]);
  end

  ane_mmse_norm #(
      .N_VAL(N_VAL),
      .IN_W (AL_W + 1),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_e_norm (
      .i_clk(i_clk),
      .i_val(e_raw_r),
      .i_exp(-mexp_t'(E_FRAC)),
      .o_val(e_norm_out),
      .o_exp(o_e_exp)
  );

  assign o_e = {e_norm_out[0], e_norm_out[1], e_norm_out[2], e_norm_out[3]};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (INV_ST_FN == INV_ST_C + SUM_LAT + NORM_LAT)
    else $error("ane_herm_inv_schur: F is not ready at INV_ST_FN");
    assert (INV_ST_EN == INV_ST_Q + SCALE_LAT + 1 + NORM_LAT)
    else $error("ane_herm_inv_schur: E is not ready at INV_ST_EN");
  end
`endif

endmodule
