// Gram matrix with noise regularization, P = H^H H + sigma^2 I, for the first
// n_ss streams (one stream and no regularization on the header pass). The
// ten unique entries are summed at full precision with P_FRAC fraction bits
// and then normalized to one exponent per tone (scale-in).
module ane_gram
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  hrec_t i_hrec,
    output herm_t o_p
);

  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned HALF_W = PROD_W + 2;
  localparam int unsigned N_VAL = N_SS_MAX + 12;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [P_RAW_W-1:0] raw_t;

  typedef struct packed {
    prod_t rr;
    prod_t ii;
    prod_t ri;
    prod_t ir;
  } cprod_t;

  // Column mask
  hrow_t [N_ANT-1:0] h_masked;
  logic [N_SS_MAX-1:0] active;
  logic [1:0] n_ss_m1;

  always_comb begin
    n_ss_m1 = (i_hrec.pass == PASS_HDR) ? 2'd0 : i_hrec.n_ss_m1;
    for (int s = 0; s < N_SS_MAX; s++) begin
      active[s] = 2'(s) <= n_ss_m1;
    end
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        h_masked[r][s] = active[s] ? i_hrec.h[r][s] : '0;
      end
    end
  end

  // Noise on the diagonal, in units of 2^-P_FRAC
  raw_t sigma_nxt;

  always_comb begin
    int shift;
    shift = int'(i_hrec.sigma2.exp) - (MAN_W - 1) + P_FRAC;
    if (i_hrec.pass == PASS_HDR) begin
      sigma_nxt = '0;
    end else if (shift >= 0) begin
      sigma_nxt = raw_t'(i_hrec.sigma2.man) << shift;
    end else if (shift > -MAN_W) begin
      sigma_nxt = raw_t'(i_hrec.sigma2.man) >> (-shift);
    end else begin
      sigma_nxt = '0;
    end
  end

  // Products
  prod_t [N_SS_MAX-1:0][N_ANT-1:0][1:0] diag_p_r;
  cprod_t [5:0][N_ANT-1:0] off_p_r;
  raw_t sigma_r1;
  logic [N_SS_MAX-1:0] active_r1;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      for (int r = 0; r < N_ANT; r++) begin
        diag_p_r[s][r][0] <= h_masked[r][s].re * h_masked[r][s].re;
        diag_p_r[s][r][1] <= h_masked[r][s].im * h_masked[r][s].im;
      end
    end
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int j = i + 1; j < N_SS_MAX; j++) begin
        for (int r = 0; r < N_ANT; r++) begin
          off_p_r[off_index(i, j)][r].rr <= h_masked[r][i].re * h_masked[r][j].re;
          off_p_r[off_index(i, j)][r].ii <= h_masked[r][i].im * h_masked[r][j].im;
          off_p_r[off_index(i, j)][r].ri <= h_masked[r][i].re * h_masked[r][j].im;
          off_p_r[off_index(i, j)][r].ir <= h_masked[r][i].im * h_masked[r][j].re;
        end
      end
    end
    sigma_r1  <= sigma_nxt;
    active_r1 <= active;
  end

  // Sums over antenna pairs: conj(h_i) h_j = (rr + ii) + j (ri - ir)
  half_t [N_SS_MAX-1:0][1:0] diag_half_r;
  half_t [5:0][1:0] off_re_half_r;
  half_t [5:0][1:0] off_im_half_r;
  raw_t sigma_r2;
  logic [N_SS_MAX-1:0] active_r2;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        diag_half_r[s][k] <= half_t'(diag_p_r[s][2*k][0]) + half_t'(diag_p_r[s][2*k][1])
            + half_t'(diag_p_r[s][2*k+1][0]) + half_t'(diag_p_r[s][2*k+1][1]);
      end
      for (int e = 0; e < 6; e++) begin
        off_re_half_r[e][k] <= half_t'(off_p_r[e][2*k].rr) + half_t'(off_p_r[e][2*k].ii)
            + half_t'(off_p_r[e][2*k+1].rr) + half_t'(off_p_r[e][2*k+1].ii);
        off_im_half_r[e][k] <= half_t'(off_p_r[e][2*k].ri) - half_t'(off_p_r[e][2*k].ir)
            + half_t'(off_p_r[e][2*k+1].ri) - half_t'(off_p_r[e][2*k+1].ir);
      end
    end
    sigma_r2  <= sigma_r1;
    active_r2 <= active_r1;
  end

  // Totals with the regularization
  logic signed [P_RAW_W-1:0] total_r[N_VAL];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      total_r[s] <= ((raw_t'(diag_half_r[s][0]) + raw_t'(diag_half_r[s][1])) <<< P_FRAC)
          + (active_r2[s] ? sigma_r2 : '0);
    end
    for (int e = 0; e < 6; e++) begin
      total_r[N_SS_MAX+2*e] <= (raw_t'(off_re_half_r[e][0]) + raw_t'(off_re_half_r[e][1]))
          <<< P_FRAC;
      total_r[N_SS_MAX+2*e+1] <= (raw_t'(off_im_half_r[e][0]) + raw_t'(off_im_half_r[e][1]))
          <<< P_FRAC;
    end
  end

  // Scale-in
  logic signed [M_W-1:0] norm_out[N_VAL];
  mexp_t norm_exp;

  ane_mmse_norm #(
      .N_VAL(N_VAL),
      .IN_W (P_RAW_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_val(total_r),
      .i_exp(-mexp_t'(P_FRAC)),
      .o_val(norm_out),
      .o_exp(norm_exp)
  );

  // Side information
  mside_t side_in;
  mside_t side_r  [GRAM_LAT];

  always_comb begin
    side_in.valid = i_hrec.valid;
    side_in.pass = i_hrec.pass;
    side_in.first = i_hrec.first;
    side_in.last = i_hrec.last;
    side_in.ppdu = i_hrec.ppdu;
    side_in.n_ss_m1 = n_ss_m1;
    side_in.tone = i_hrec.tone;
    side_in.sigma2 = i_hrec.sigma2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < GRAM_LAT; k++) begin
        side_r[k] <= '0;
      end
    end else begin
      side_r[0] <= side_in;
      for (int k = 1; k < GRAM_LAT; k++) begin
        side_r[k] <= side_r[k-1];
      end
    end
  end

  always_comb begin
    o_p.side = side_r[GRAM_LAT-1];
    o_p.exp  = norm_exp;
    for (int s = 0; s < N_SS_MAX; s++) begin
      o_p.diag[s] = norm_out[s];
    end
    for (int e = 0; e < 6; e++) begin
      o_p.off[e].re = norm_out[N_SS_MAX+2*e];
      o_p.off[e].im = norm_out[N_SS_MAX+2*e+1];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_diag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p.side.valid |-> !o_p.diag[0][M_W-1] && !o_p.diag[1][M_W-1]
      && !o_p.diag[2][M_W-1] && !o_p.diag[3][M_W-1])
  else $error("ane_gram: negative diagonal");

  a_pass_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hrec.valid && i_hrec.pass == PASS_HDR |-> i_hrec.n_ss_m1 == 2'd0)
  else $error("ane_gram: header pass with more than one stream");
`endif

endmodule
