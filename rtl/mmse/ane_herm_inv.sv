// Hermitian 4x4 inverter by 2x2 blocks. With P = [A B; B^H D] we form
// C = adj(A) B, the Schur complement E = D - B^H C / det(A), K = C adj(E) and
// L = K C^H, and the output blocks follow from these with one reciprocal of
// det(A) and one of det(E). Every intermediate matrix is renormalized to its
// own block exponent, and the three output blocks are aligned to one exponent
// at the end. One tone per cycle, fixed latency INV_LAT, no stall. A zero
// det(A) or det(E) marks P as singular, and its inverse comes out as zero.
module ane_herm_inv
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  herm_t i_p,
    output herm_t o_pinv
);

  localparam int unsigned SIDE_W = $bits(mside_t);
  localparam int unsigned N_OFF = 6;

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
    mcplx_t [N_OFF-1:0] off;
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
  logic [INV_ST_F:0] valid_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[INV_ST_F-1:0], i_p.side.valid};
    end
  end

  // det(A) and C = adj(A) B
  mman_t  det_a;
  mexp_t  det_a_exp;
  cmat2_t c_n;
  mexp_t  c_exp;

  ane_herm_inv_det u_det_a (
      .i_clk(i_clk),
      .i_m  (a_r),
      .i_exp('0),
      .o_det(det_a),
      .o_exp(det_a_exp)
  );

  ane_herm_inv_cmat u_cmat (
      .i_clk  (i_clk),
      .i_a    (a_r),
      .i_b    (b_r),
      .o_c    (c_n),
      .o_c_exp(c_exp)
  );

  // 1 / det(A) = recip_a_man * 2^ra_exp
  logic recip_a_valid;
  mman_t recip_a_man;
  logic signed [RECIP_EXP_W-1:0] recip_a_exp;
  logic recip_a_zero;
  mexp_t det_a_exp_ra;
  mexp_t ra_exp;

  ane_recip #(
      .IN_W (M_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pipe_r[INV_ST_CN]),
      .i_x    (det_a),
      .o_valid(recip_a_valid),
      .o_man  (recip_a_man),
      .o_exp  (recip_a_exp),
      .o_zero (recip_a_zero)
  );

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(RECIP_LAT)
  ) u_det_a_exp (
      .i_clk(i_clk),
      .i_d  (det_a_exp),
      .o_q  (det_a_exp_ra)
  );

  assign ra_exp = exp_sat(
      mexp_wide_t'(recip_a_exp) - mexp_wide_t'(RECIP_OUT_W - 1) - mexp_wide_t'(det_a_exp_ra)
  );

  // Schur complement E
  herm2_t e_n;
  mexp_t  e_exp;

  ane_herm_inv_schur u_schur (
      .i_clk   (i_clk),
      .i_b     (b_r),
      .i_d     (d_r),
      .i_c     (c_n),
      .i_c_exp (c_exp),
      .i_ra_man(recip_a_man),
      .i_ra_exp(ra_exp),
      .o_e     (e_n),
      .o_e_exp (e_exp)
  );

  // det(E) and 1 / det(E), det(E) in units of 2^(2 e_exp)
  mman_t det_e;
  mexp_t det_e_exp;
  logic recip_e_valid;
  mman_t recip_e_man;
  logic signed [RECIP_EXP_W-1:0] recip_e_exp;
  logic recip_e_zero;
  mexp_t det_e_exp_re;
  mexp_t re_exp;

  ane_herm_inv_det u_det_e (
      .i_clk(i_clk),
      .i_m  (e_n),
      .i_exp(exp_add(e_exp, e_exp)),
      .o_det(det_e),
      .o_exp(det_e_exp)
  );

  ane_recip #(
      .IN_W (M_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip_e (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pipe_r[INV_ST_DE]),
      .i_x    (det_e),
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

  assign re_exp = exp_sat(
      mexp_wide_t'(recip_e_exp) - mexp_wide_t'(RECIP_OUT_W - 1) - mexp_wide_t'(det_e_exp_re)
  );

  // K and L
  cmat2_t k_n;
  mexp_t  k_exp;
  herm2_t l_n;
  mexp_t  l_exp;

  ane_herm_inv_kl u_kl (
      .i_clk  (i_clk),
      .i_c    (c_n),
      .i_c_exp(c_exp),
      .i_e    (e_n),
      .i_e_exp(e_exp),
      .o_k    (k_n),
      .o_k_exp(k_exp),
      .o_l    (l_n),
      .o_l_exp(l_exp)
  );

  // Align the blocks for the output stage
  herm2_t a_f;
  herm2_t e_f;
  mexp_t  e_exp_f;
  cmat2_t k_f;
  mexp_t  k_exp_f;
  herm2_t l_f;
  mexp_t  l_exp_f;
  mman_t  ra_man_f;
  mexp_t  ra_exp_f;
  logic   ra_zero_f;
  mman_t  re_man_f;
  mexp_t  re_exp_f;
  logic   re_zero_f;
  mside_t side_f;
  mexp_t  exp_in_f;

  ane_delay #(
      .WIDTH($bits(herm2_t)),
      .DELAY(INV_ST_F)
  ) u_a_f (
      .i_clk(i_clk),
      .i_d  (a_r),
      .o_q  (a_f)
  );

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(INV_ST_F - INV_ST_EN)
  ) u_e_f (
      .i_clk(i_clk),
      .i_d  ({e_n, e_exp}),
      .o_q  ({e_f, e_exp_f})
  );

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(INV_ST_F - INV_ST_KN)
  ) u_k_f (
      .i_clk(i_clk),
      .i_d  ({k_n, k_exp}),
      .o_q  ({k_f, k_exp_f})
  );

  ane_delay #(
      .WIDTH($bits(herm2_t) + MEXP_W),
      .DELAY(INV_ST_F - INV_ST_LN)
  ) u_l_f (
      .i_clk(i_clk),
      .i_d  ({l_n, l_exp}),
      .o_q  ({l_f, l_exp_f})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W + 1),
      .DELAY(INV_ST_F - INV_ST_RA)
  ) u_ra_f (
      .i_clk(i_clk),
      .i_d  ({recip_a_man, ra_exp, recip_a_zero}),
      .o_q  ({ra_man_f, ra_exp_f, ra_zero_f})
  );

  ane_delay #(
      .WIDTH(M_W + MEXP_W + 1),
      .DELAY(INV_ST_F - INV_ST_RE)
  ) u_re_f (
      .i_clk(i_clk),
      .i_d  ({recip_e_man, re_exp, recip_e_zero}),
      .o_q  ({re_man_f, re_exp_f, re_zero_f})
  );

  ane_delay #(
      .WIDTH(SIDE_W + MEXP_W),
      .DELAY(INV_ST_F)
  ) u_side_f (
      .i_clk(i_clk),
      .i_d  ({side_r, exp_in_r}),
      .o_q  ({side_f, exp_in_f})
  );

  ane_herm_inv_out u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (valid_pipe_r[INV_ST_F]),
      .i_singular(ra_zero_f || re_zero_f),
      .i_side    (side_f),
      .i_exp_in  (exp_in_f),
      .i_a       (a_f),
      .i_e       (e_f),
      .i_e_exp   (e_exp_f),
      .i_k       (k_f),
      .i_k_exp   (k_exp_f),
      .i_l       (l_f),
      .i_l_exp   (l_exp_f),
      .i_ra_man  (ra_man_f),
      .i_ra_exp  (ra_exp_f),
      .i_re_man  (re_man_f),
      .i_re_exp  (re_exp_f),
      .o_pinv    (o_pinv)
  );

  // Assertions
`ifndef SYNTHESIS
  a_recip_a_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[INV_ST_RA] |-> recip_a_valid)
  else $error("ane_herm_inv: reciprocal of det(A) out of step");

  a_recip_e_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[INV_ST_RE] |-> recip_e_valid)
  else $error("ane_herm_inv: reciprocal of det(E) out of step");

  a_zero_det_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recip_a_valid && !recip_a_zero |-> recip_a_man[RECIP_OUT_W-1])
  else $error("ane_herm_inv: reciprocal mantissa not normalized");
`endif

endmodule
