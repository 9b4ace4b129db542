// Hermitian 4x4 inverter by 2x2 blocks. With P = [A B; B^H D] we form
// C = adj(A) B, the Schur complement E = D - B^H C / det(A), K = C adj(E) and
// L = K C^H, and the output blocks follow from these with one reciprocal of
// det(A) and one of det(E). Every intermediate matrix is renormalized to its
// own block exponent, and the three output blocks are aligned to one exponent
// at the end. One tone per cycle, fixed latency INV_LAT, no stall.
module ane_herm_inv
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  herm_t i_p,
    output herm_t o_pinv
);

  localparam int unsigned PR_W = 2 * M_W;
  localparam int unsigned SUM_W = 2 * M_W + 2;
  localparam int unsigned E_FRAC = 8;
  localparam int unsigned AL_W = M_W + E_FRAC + 2;
  localparam int unsigned SIDE_W = $bits(mside_t);

  // Schedule
  localparam int unsigned ST_CN = 2 + NORM_LAT;
  localparam int unsigned ST_FN = ST_CN + 2 + NORM_LAT;
  localparam int unsigned ST_RA = ST_CN + RECIP_LAT;
  localparam int unsigned ST_Q = (ST_FN > ST_RA) ? ST_FN : ST_RA;
  localparam int unsigned ST_EN = ST_Q + 3 + NORM_LAT;
  localparam int unsigned ST_DE = ST_EN + 2 + NORM_LAT;
  localparam int unsigned ST_RE = ST_DE + RECIP_LAT;
  localparam int unsigned ST_KN = ST_EN + 2 + NORM_LAT;
  localparam int unsigned ST_LN = ST_KN + 2 + NORM_LAT;
  localparam int unsigned ST_F = (ST_RE > ST_LN) ? ST_RE : ST_LN;
  localparam int unsigned LATENCY = 1 + ST_F + INV_OUT_LAT;

  typedef logic signed [PR_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [M_W-1:0] mman_t;

  typedef struct packed {
    prod_t rr;
    prod_t ii;
    prod_t ri;
    prod_t ir;
  } cprod_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } scplx_t;

  function automatic cprod_t cmul_parts(input mcplx_t a, input mcplx_t b);
    cprod_t p;
    p.rr = a.re * b.re;
    p.ii = a.im * b.im;
    p.ri = a.re * b.im;
    p.ir = a.im * b.re;
    return p;
  endfunction

  function automatic prod_t mul(input mval_t a, input mval_t b);
    return a * b;
  endfunction

  // Scalar mantissa times a signed entry
  function automatic sum_t mul_man(input mval_t a, input mman_t m);
    return SUM_W'(a) * $signed({1'b0, m});
  endfunction

  // ---------------------------------------------------------------------
  // Input and identity padding

  herm2_t a_nxt;
  herm2_t a_r;
  herm2_t d_nxt;
  herm2_t d_r;
  cmat2_t b_nxt;
  cmat2_t b_r;
  mside_t side_r;
  mexp_t  exp_in_r;

  always_comb begin
    mval_t [N_SS_MAX-1:0] diag;
    mcplx_t [5:0] off;
    logic [N_SS_MAX-1:0] active;

    for (int s = 0; s < N_SS_MAX; s++) begin
      active[s] = 2'(s) <= i_p.side.n_ss_m1;
    end
    diag = i_p.diag;
    off  = i_p.off;
    for (int s = 0; s < N_SS_MAX; s++) begin
      if (!active[s]) begin
        diag[s] = PAD_ONE;
      end
    end
    for (int row = 0; row < N_SS_MAX; row++) begin
      for (int col = row + 1; col < N_SS_MAX; col++) begin
        if (!active[col]) begin
          off[off_index(row, col)] = '0;
        end
      end
    end

    a_nxt.m00   = diag[0];
    a_nxt.m11   = diag[1];
    a_nxt.m01   = off[0];
    d_nxt.m00   = diag[2];
    d_nxt.m11   = diag[3];
    d_nxt.m01   = off[5];
    b_nxt[0][0] = off[1];
    b_nxt[0][1] = off[2];
    b_nxt[1][0] = off[3];
    b_nxt[1][1] = off[4];
  end

  always_ff @(posedge i_clk) begin
    a_r <= a_nxt;
    d_r <= d_nxt;
    b_r <= b_nxt;
    exp_in_r <= i_p.exp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= '0;
    end else begin
      side_r <= i_p.side;
    end
  end

  // Valid along the schedule, reset so that no stale tone leaves
  logic [ST_F:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[ST_F-1:0], i_p.side.valid};
    end
  end

  // ---------------------------------------------------------------------
  // det(A) and C = adj(A) B

  prod_t det_a_aa_r;
  prod_t det_a_rr_r;
  prod_t det_a_ii_r;
  cprod_t [1:0] c_a11_b0_r;
  cprod_t [1:0] c_a00_b1_r;
  cprod_t [1:0] c_a01_b1_r;
  cprod_t [1:0] c_a01_b0_r;
  sum_t det_a_r;
  scplx_t [1:0][1:0] c_r;

  always_ff @(posedge i_clk) begin
    det_a_aa_r <= mul(a_r.m00, a_r.m11);
    det_a_rr_r <= mul(a_r.m01.re, a_r.m01.re);
    det_a_ii_r <= mul(a_r.m01.im, a_r.m01.im);
    for (int j = 0; j < 2; j++) begin
      c_a11_b0_r[j] <= cmul_parts('{re: a_r.m11, im: '0}, b_r[0][j]);
      c_a00_b1_r[j] <= cmul_parts('{re: a_r.m00, im: '0}, b_r[1][j]);
      c_a01_b1_r[j] <= cmul_parts(a_r.m01, b_r[1][j]);
      c_a01_b0_r[j] <= cmul_parts(a_r.m01, b_r[0][j]);
    end
  end

  // c0j = a11 b0j - a01 b1j, c1j = a00 b1j - conj(a01) b0j
  always_ff @(posedge i_clk) begin
    det_a_r <= SUM_W'(det_a_aa_r) - SUM_W'(det_a_rr_r) - SUM_W'(det_a_ii_r);
    for (int j = 0; j < 2; j++) begin
      c_r[0][j].re <= SUM_W'(c_a11_b0_r[j].rr) - SUM_W'(c_a01_b1_r[j].rr)
          + SUM_W'(c_a01_b1_r[j].ii);
      c_r[0][j].im <= SUM_W'(c_a11_b0_r[j].ri) - SUM_W'(c_a01_b1_r[j].ri)
          - SUM_W'(c_a01_b1_r[j].ir);
      c_r[1][j].re <= SUM_W'(c_a00_b1_r[j].rr) - SUM_W'(c_a01_b0_r[j].rr)
          - SUM_W'(c_a01_b0_r[j].ii);
      c_r[1][j].im <= SUM_W'(c_a00_b1_r[j].ri) - SUM_W'(c_a01_b0_r[j].ri)
          + SUM_W'(c_a01_b0_r[j].ir);
    end
  end

  // Normalize C and det(A)
  logic signed [SUM_W-1:0] c_norm_in[8];
  logic signed [M_W-1:0] c_norm_out[8];
  mexp_t c_exp;
  cmat2_t c_n;
  logic signed [SUM_W-1:0] det_a_norm_in[1];
  logic signed [M_W:0] det_a_norm_out[1];
  mexp_t det_a_exp;
  mman_t det_a_x;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        c_norm_in[4*i+2*j] = c_r[i][j].re;
        c_norm_in[4*i+2*j+1] = c_r[i][j].im;
        c_n[i][j].re = c_norm_out[4*i+2*j];
        c_n[i][j].im = c_norm_out[4*i+2*j+1];
      end
    end
    det_a_norm_in[0] = det_a_r;
  end

  ane_mmse_norm #(
      .N_VAL(8),
      .IN_W (SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_c_norm (
      .i_clk(i_clk),
      .i_val(c_norm_in),
      .i_exp('0),
      .o_val(c_norm_out),
      .o_exp(c_exp)
  );

  ane_mmse_norm #(
      .N_VAL(1),
      .IN_W (SUM_W),
      .OUT_W(M_W + 1),
      .EXP_W(MEXP_W)
  ) u_det_a_norm (
      .i_clk(i_clk),
      .i_val(det_a_norm_in),
      .i_exp('0),
      .o_val(det_a_norm_out),
      .o_exp(det_a_exp)
  );

  // A determinant that rounding made negative is taken as zero
  assign det_a_x = det_a_norm_out[0][M_W] ? '0 : det_a_norm_out[0][M_W-1:0];

  // ---------------------------------------------------------------------
  // 1 / det(A)

  logic recip_a_valid;
  mman_t recip_a_man;
  logic signed [7:0] recip_a_exp;
  logic recip_a_zero;

  ane_recip #(
      .IN_W (M_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pipe_r[ST_CN]),
      .i_x    (det_a_x),
      .o_valid(recip_a_valid),
      .o_man  (recip_a_man),
      .o_exp  (recip_a_exp),
      .o_zero (recip_a_zero)
  );

  // rA = man * 2^x_a
  mexp_t det_a_exp_ra;
  mexp_t x_a_nxt;

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(RECIP_LAT)
  ) u_det_a_exp (
      .i_clk(i_clk),
      .i_d  (det_a_exp),
      .o_q  (det_a_exp_ra)
  );

  assign x_a_nxt = mexp_t'(recip_a_exp) - mexp_t'(RECIP_OUT_W - 1) - det_a_exp_ra;

  // ---------------------------------------------------------------------
  // F = B^H C

  cmat2_t b_cn;
  prod_t [1:0][3:0] f_diag_p_r;
  cprod_t [1:0] f_off_p_r;
  sum_t [1:0] f_diag_r;
  scplx_t f_off_r;
  mexp_t c_exp_fs;

  ane_delay #(
      .WIDTH($bits(cmat2_t)),
      .DELAY(ST_CN)
  ) u_b_cn (
      .i_clk(i_clk),
      .i_d  (b_r),
      .o_q  (b_cn)
  );

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      for (int k = 0; k < 2; k++) begin
        f_diag_p_r[j][2*k]   <= mul(b_cn[k][j].re, c_n[k][j].re);
        f_diag_p_r[j][2*k+1] <= mul(b_cn[k][j].im, c_n[k][j].im);
      end
    end
    for (int k = 0; k < 2; k++) begin
      f_off_p_r[k] <= cmul_parts(b_cn[k][0], c_n[k][1]);
    end
  end

  // Re(conj(b) c) = rr + ii, Im(conj(b) c) = ri - ir
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      f_diag_r[j] <= SUM_W'(f_diag_p_r[j][0]) + SUM_W'(f_diag_p_r[j][1])
          + SUM_W'(f_diag_p_r[j][2]) + SUM_W'(f_diag_p_r[j][3]);
    end
    f_off_r.re <= SUM_W'(f_off_p_r[0].rr) + SUM_W'(f_off_p_r[0].ii)
        + SUM_W'(f_off_p_r[1].rr) + SUM_W'(f_off_p_r[1].ii);
    f_off_r.im <= SUM_W'(f_off_p_r[0].ri) - SUM_W'(f_off_p_r[0].ir)
        + SUM_W'(f_off_p_r[1].ri) - SUM_W'(f_off_p_r[1].ir);
  end

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(2)
  ) u_c_exp_fs (
      .i_clk(i_clk),
      .i_d  (c_exp),
      .o_q  (c_exp_fs)
  );

  logic signed [SUM_W-1:0] f_norm_in[4];
  logic signed [M_W-1:0] f_norm_out[4];
  mexp_t f_exp;

  assign f_norm_in[0] = f_diag_r[0];
  assign f_norm_in[1] = f_diag_r[1];
  assign f_norm_in[2] = f_off_r.re;
  assign f_norm_in[3] = f_off_r.im;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_f_norm (
      .i_clk(i_clk),
      .i_val(f_norm_in),
      .i_exp(c_exp_fs),
      .o_val(f_norm_out),
      .o_exp(f_exp)
  );

  // ---------------------------------------------------------------------
  // E = D - F / det(A)

  herm2_t f_q;
  mexp_t  f_exp_q;
  mman_t  ra_man_q;
  mexp_t  ra_exp_q;

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(ST_Q - ST_FN)
  ) u_f_q (
      .i_clk(i_clk),
      .i_d  ({f_norm_out[0], f_norm_out[1], f_norm_out[2], f_norm_out[3], f_exp}),
      .o_q  ({f_q, f_exp_q})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W),
      .DELAY(ST_Q - ST_RA)
  ) u_ra_q (
      .i_clk(i_clk),
      .i_d  ({recip_a_man, x_a_nxt}),
      .o_q  ({ra_man_q, ra_exp_q})
  );

  sum_t [3:0] fra_r;
  mexp_t fra_exp_r;
  logic signed [AL_W-1:0] fra_align_nxt[4];
  logic signed [AL_W-1:0] fra_align_r[4];
  herm2_t d_al;
  logic signed [AL_W:0] e_raw_r[4];

  always_ff @(posedge i_clk) begin
    fra_r[0]  <= mul_man(f_q.m00, ra_man_q);
    fra_r[1]  <= mul_man(f_q.m11, ra_man_q);
    fra_r[2]  <= mul_man(f_q.m01.re, ra_man_q);
    fra_r[3]  <= mul_man(f_q.m01.im, ra_man_q);
    fra_exp_r <= f_exp_q + ra_exp_q;
  end

  localparam sum_t AL_MAX = sum_t'({1'b0, {(AL_W - 1) {1'b1}}});
  localparam sum_t AL_MIN = -AL_MAX - sum_t'(1);

  // Align F rA to the grid of D with E_FRAC extra bits. F rA never exceeds D
  // for a positive definite P, so a left shift only happens on a broken input
  // and saturates.
  always_comb begin
    mexp_t shift;
    sum_t  shifted;

    shifted = '0;
    shift   = fra_exp_r + mexp_t'(E_FRAC);
    for (int k = 0; k < 4; k++) begin
      if (shift >= 0) begin
        if (fra_r[k] == '0) begin
          fra_align_nxt[k] = '0;
        end else begin
          fra_align_nxt[k] = fra_r[k][SUM_W-1] ? AL_W'(AL_MIN) : AL_W'(AL_MAX);
        end
      end else begin
        if (-shift >= mexp_t'(SUM_W)) begin
          shifted = fra_r[k][SUM_W-1] ? -sum_t'(1) : '0;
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

  ane_delay #(
      .WIDTH($bits(herm2_t)),
      .DELAY(ST_Q + 2)
  ) u_d_al (
      .i_clk(i_clk),
      .i_d  (d_r),
      .o_q  (d_al)
  );

  always_ff @(posedge i_clk) begin
    e_raw_r[0] <= ((AL_W + 1)'(d_al.m00) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[0]);
    e_raw_r[1] <= ((AL_W + 1)'(d_al.m11) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[1]);
    e_raw_r[2] <= ((AL_W + 1)'(d_al.m01.re) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[2]);
    e_raw_r[3] <= ((AL_W + 1)'(d_al.m01.im) <<< E_FRAC) - (AL_W + 1)'(fra_align_r[3]);
  end

  logic signed [M_W-1:0] e_norm_out[4];
  mexp_t e_exp;
  herm2_t e_n;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (AL_W + 1),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_e_norm (
      .i_clk(i_clk),
      .i_val(e_raw_r),
      .i_exp(-mexp_t'(E_FRAC)),
      .o_val(e_norm_out),
      .o_exp(e_exp)
  );

  assign e_n = {e_norm_out[0], e_norm_out[1], e_norm_out[2], e_norm_out[3]};

  // ---------------------------------------------------------------------
  // det(E) and 1 / det(E)

  prod_t det_e_ee_r;
  prod_t det_e_rr_r;
  prod_t det_e_ii_r;
  sum_t  det_e_r;

  always_ff @(posedge i_clk) begin
    det_e_ee_r <= mul(e_n.m00, e_n.m11);
    det_e_rr_r <= mul(e_n.m01.re, e_n.m01.re);
    det_e_ii_r <= mul(e_n.m01.im, e_n.m01.im);
    det_e_r <= SUM_W'(det_e_ee_r) - SUM_W'(det_e_rr_r) - SUM_W'(det_e_ii_r);
  end

  logic signed [SUM_W-1:0] det_e_norm_in[1];
  logic signed [M_W:0] det_e_norm_out[1];
  mexp_t det_e_exp;
  mman_t det_e_x;
  logic recip_e_valid;
  mman_t recip_e_man;
  logic signed [7:0] recip_e_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  // A zero det(E) already gives the largest mantissa
  logic recip_e_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  mexp_t det_e_exp_re;
  mexp_t e_exp_de;

  assign det_e_norm_in[0] = det_e_r;

  // det(E) is in units of 2^(2 e_exp)
  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(2)
  ) u_e_exp_de (
      .i_clk(i_clk),
      .i_d  (e_exp),
      .o_q  (e_exp_de)
  );

  ane_mmse_norm #(
      .N_VAL(1),
      .IN_W (SUM_W),
      .OUT_W(M_W + 1),
      .EXP_W(MEXP_W)
  ) u_det_e_norm (
      .i_clk(i_clk),
      .i_val(det_e_norm_in),
      .i_exp(e_exp_de + e_exp_de),
      .o_val(det_e_norm_out),
      .o_exp(det_e_exp)
  );

  assign det_e_x = det_e_norm_out[0][M_W] ? '0 : det_e_norm_out[0][M_W-1:0];

  ane_recip #(
      .IN_W (M_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip_e (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pipe_r[ST_DE]),
      .i_x    (det_e_x),
      .o_valid(recip_e_valid),
      .o_man  (recip_e_man),
      .o_exp  (recip_e_exp),
      .o_zero (recip_e_zero)
  );

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(RECIP_LAT)
  ) u_det_e_exp (
      .i_clk(i_clk),
      .i_d  (det_e_exp),
      .o_q  (det_e_exp_re)
  );

  // ---------------------------------------------------------------------
  // K = C adj(E)

  cmat2_t c_en;
  mexp_t c_exp_en;
  cprod_t [1:0] k_c0_e11_r;
  cprod_t [1:0] k_c1_e01_r;
  cprod_t [1:0] k_c1_e00_r;
  cprod_t [1:0] k_c0_e01_r;
  scplx_t [1:0][1:0] k_r;
  mexp_t ce_exp_r;
  mexp_t ce_exp_kr;

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(ST_EN - ST_CN)
  ) u_c_en (
      .i_clk(i_clk),
      .i_d  ({c_n, c_exp}),
      .o_q  ({c_en, c_exp_en})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      k_c0_e11_r[i] <= cmul_parts(c_en[i][0], '{re: e_n.m11, im: '0});
      k_c1_e01_r[i] <= cmul_parts(c_en[i][1], e_n.m01);
      k_c1_e00_r[i] <= cmul_parts(c_en[i][1], '{re: e_n.m00, im: '0});
      k_c0_e01_r[i] <= cmul_parts(c_en[i][0], e_n.m01);
    end
    ce_exp_r  <= c_exp_en + e_exp;
    ce_exp_kr <= ce_exp_r;
  end

  // k_i0 = c_i0 e11 - c_i1 conj(e01), k_i1 = c_i1 e00 - c_i0 e01
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      k_r[i][0].re <= SUM_W'(k_c0_e11_r[i].rr) - SUM_W'(k_c1_e01_r[i].rr)
          - SUM_W'(k_c1_e01_r[i].ii);
      k_r[i][0].im <= SUM_W'(k_c0_e11_r[i].ir) - SUM_W'(k_c1_e01_r[i].ir)
          + SUM_W'(k_c1_e01_r[i].ri);
      k_r[i][1].re <= SUM_W'(k_c1_e00_r[i].rr) - SUM_W'(k_c0_e01_r[i].rr)
          + SUM_W'(k_c0_e01_r[i].ii);
      k_r[i][1].im <= SUM_W'(k_c1_e00_r[i].ir) - SUM_W'(k_c0_e01_r[i].ri)
          - SUM_W'(k_c0_e01_r[i].ir);
    end
  end

  logic signed [SUM_W-1:0] k_norm_in[8];
  logic signed [M_W-1:0] k_norm_out[8];
  mexp_t k_exp;
  cmat2_t k_n;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        k_norm_in[4*i+2*j] = k_r[i][j].re;
        k_norm_in[4*i+2*j+1] = k_r[i][j].im;
        k_n[i][j].re = k_norm_out[4*i+2*j];
        k_n[i][j].im = k_norm_out[4*i+2*j+1];
      end
    end
  end

  ane_mmse_norm #(
      .N_VAL(8),
      .IN_W (SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_k_norm (
      .i_clk(i_clk),
      .i_val(k_norm_in),
      .i_exp(ce_exp_kr),
      .o_val(k_norm_out),
      .o_exp(k_exp)
  );

  // ---------------------------------------------------------------------
  // L = K C^H

  cmat2_t c_kn;
  mexp_t c_exp_kn;
  prod_t [1:0][3:0] l_diag_p_r;
  cprod_t [1:0] l_off_p_r;
  sum_t [1:0] l_diag_r;
  scplx_t l_off_r;
  mexp_t kc_exp_r;
  mexp_t kc_exp_lr;

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(ST_KN - ST_EN)
  ) u_c_kn (
      .i_clk(i_clk),
      .i_d  ({c_en, c_exp_en}),
      .o_q  ({c_kn, c_exp_kn})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        l_diag_p_r[i][2*j]   <= mul(k_n[i][j].re, c_kn[i][j].re);
        l_diag_p_r[i][2*j+1] <= mul(k_n[i][j].im, c_kn[i][j].im);
      end
    end
    for (int j = 0; j < 2; j++) begin
      l_off_p_r[j] <= cmul_parts(k_n[0][j], c_kn[1][j]);
    end
    kc_exp_r  <= k_exp + c_exp_kn;
    kc_exp_lr <= kc_exp_r;
  end

  // k conj(c): re = rr + ii, im = ir - ri
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      l_diag_r[i] <= SUM_W'(l_diag_p_r[i][0]) + SUM_W'(l_diag_p_r[i][1])
          + SUM_W'(l_diag_p_r[i][2]) + SUM_W'(l_diag_p_r[i][3]);
    end
    l_off_r.re <= SUM_W'(l_off_p_r[0].rr) + SUM_W'(l_off_p_r[0].ii)
        + SUM_W'(l_off_p_r[1].rr) + SUM_W'(l_off_p_r[1].ii);
    l_off_r.im <= SUM_W'(l_off_p_r[0].ir) - SUM_W'(l_off_p_r[0].ri)
        + SUM_W'(l_off_p_r[1].ir) - SUM_W'(l_off_p_r[1].ri);
  end

  logic signed [SUM_W-1:0] l_norm_in[4];
  logic signed [M_W-1:0] l_norm_out[4];
  mexp_t l_exp;

  assign l_norm_in[0] = l_diag_r[0];
  assign l_norm_in[1] = l_diag_r[1];
  assign l_norm_in[2] = l_off_r.re;
  assign l_norm_in[3] = l_off_r.im;

  ane_mmse_norm #(
      .N_VAL(4),
      .IN_W (SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_l_norm (
      .i_clk(i_clk),
      .i_val(l_norm_in),
      .i_exp(kc_exp_lr),
      .o_val(l_norm_out),
      .o_exp(l_exp)
  );

  // ---------------------------------------------------------------------
  // Output blocks

  herm2_t a_f;
  herm2_t e_f;
  mexp_t  e_exp_f;
  cmat2_t k_f;
  mexp_t  k_exp_f;
  herm2_t l_f;
  mexp_t  l_exp_f;
  mman_t  ra_man_f;
  mexp_t  ra_exp_f;
  mman_t  re_man_f;
  mexp_t  re_exp_f;
  mside_t side_f;
  mexp_t  exp_in_f;

  ane_delay #(
      .WIDTH($bits(herm2_t)),
      .DELAY(ST_F)
  ) u_a_f (
      .i_clk(i_clk),
      .i_d  (a_r),
      .o_q  (a_f)
  );

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(ST_F - ST_EN)
  ) u_e_f (
      .i_clk(i_clk),
      .i_d  ({e_n, e_exp}),
      .o_q  ({e_f, e_exp_f})
  );

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(ST_F - ST_KN)
  ) u_k_f (
      .i_clk(i_clk),
      .i_d  ({k_n, k_exp}),
      .o_q  ({k_f, k_exp_f})
  );

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(ST_F - ST_LN)
  ) u_l_f (
      .i_clk(i_clk),
      .i_d  ({l_norm_out[0], l_norm_out[1], l_norm_out[2], l_norm_out[3], l_exp}),
      .o_q  ({l_f, l_exp_f})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W),
      .DELAY(ST_F - ST_RA)
  ) u_ra_f (
      .i_clk(i_clk),
      .i_d  ({recip_a_man, x_a_nxt}),
      .o_q  ({ra_man_f, ra_exp_f})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W),
      .DELAY(ST_F - ST_RE)
  ) u_re_f (
      .i_clk(i_clk),
      .i_d  ({recip_e_man, mexp_t'(recip_e_exp) - mexp_t'(RECIP_OUT_W - 1) - det_e_exp_re}),
      .o_q  ({re_man_f, re_exp_f})
  );

  ane_delay #(
      .WIDTH(SIDE_W + MEXP_W),
      .DELAY(ST_F)
  ) u_side_f (
      .i_clk(i_clk),
      .i_d  ({side_r, exp_in_r}),
      .o_q  ({side_f, exp_in_f})
  );

  ane_herm_inv_out u_out (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_pipe_r[ST_F]),
      .i_side  (side_f),
      .i_exp_in(exp_in_f),
      .i_a     (a_f),
      .i_e     (e_f),
      .i_e_exp (e_exp_f),
      .i_k     (k_f),
      .i_k_exp (k_exp_f),
      .i_l     (l_f),
      .i_l_exp (l_exp_f),
      .i_ra_man(ra_man_f),
      .i_ra_exp(ra_exp_f),
      .i_re_man(re_man_f),
      .i_re_exp(re_exp_f),
      .o_pinv  (o_pinv)
  );

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == INV_LAT)
    else $error("ane_herm_inv: schedule gives %0d cycles, package says %0d", LATENCY, INV_LAT);
  end

  a_recip_a_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[ST_RA] |-> recip_a_valid)
  else $error("ane_herm_inv: reciprocal of det(A) out of step");

  a_recip_e_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[ST_RE] |-> recip_e_valid)
  else $error("ane_herm_inv: reciprocal of det(E) out of step");

  a_zero_det_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recip_a_valid && !recip_a_zero |-> recip_a_man[RECIP_OUT_W-1])
  else $error("ane_herm_inv: reciprocal mantissa not normalized");
`endif

endmodule
