// K = C adj(E) and L = K C^H of the block inverter, each normalized to its
// own exponent. C waits in a delay line for E.
module ane_herm_inv_kl
  import ane_mmse_pkg::*;
(
    input  logic   i_clk,
    input  cmat2_t i_c,
    input  mexp_t  i_c_exp,
    input  herm2_t i_e,
    input  mexp_t  i_e_exp,
    output cmat2_t o_k,
    output mexp_t  o_k_exp,
    output herm2_t o_l,
    output mexp_t  o_l_exp
);

  localparam int unsigned N_K = 8;
  localparam int unsigned N_L = 4;
  localparam int unsigned K_LAT = 4;
  localparam int unsigned L_LAT = 3;

  // K = C adj(E)
  cmat2_t c_en;
  mexp_t c_exp_en;
  inv_cprod_t [1:0] c0_e11_r;
  inv_cprod_t [1:0] c1_e01_r;
  inv_cprod_t [1:0] c1_e00_r;
  inv_cprod_t [1:0] c0_e01_r;
  inv_split_diff_t [1:0][1:0][1:0] k_split_r;
  inv_csum_t [1:0][1:0] k_last_early_r;
  inv_csum_t [1:0][1:0] k_part_r;
  inv_csum_t [1:0][1:0] k_last_r;
  inv_csum_t [1:0][1:0] k_r;
  mexp_t ce_exp_r;
  mexp_t ce_exp_sr;
  mexp_t ce_exp_pr;
  mexp_t ce_exp_kr;

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(INV_ST_EN - INV_ST_C)
  ) u_c_en (
      .i_clk(i_clk),
      .i_d  ({i_c, i_c_exp}),
      .o_q  ({c_en, c_exp_en})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      c0_e11_r[i] <= inv_cmul_parts(c_en[i][0], '{re: i_e.m11, im: '0});
      c1_e01_r[i] <= inv_cmul_parts(c_en[i][1], i_e.m01);
      c1_e00_r[i] <= inv_cmul_parts(c_en[i][1], '{re: i_e.m00, im: '0});
      c0_e01_r[i] <= inv_cmul_parts(c_en[i][0], i_e.m01);
    end
    ce_exp_r  <= exp_add(c_exp_en, i_e_exp);
    ce_exp_sr <= ce_exp_r;
    ce_exp_pr <= ce_exp_sr;
    ce_exp_kr <= ce_exp_pr;
  end

  // k_i0 = c_i0 e11 - c_i1 conj(e01), k_i1 = c_i1 e00 - c_i0 e01, each a
  // three-term sum. The first difference is split at its middle borrow
  // because as one 50-bit subtraction it missed the clock in synthesis of
  // the block.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      k_split_r[i][0][0] <= inv_diff_low(c0_e11_r[i].rr, c1_e01_r[i].rr);
      k_split_r[i][0][1] <= inv_diff_low(c0_e11_r[i].ir, c1_e01_r[i].ir);
      k_split_r[i][1][0] <= inv_diff_low(c1_e00_r[i].rr, c0_e01_r[i].rr);
      k_split_r[i][1][1] <= inv_diff_low(c1_e00_r[i].ir, c0_e01_r[i].ri);
      k_last_early_r[i][0].re <= INV_SUM_W'(c1_e01_r[i].ii);
      k_last_early_r[i][0].im <= INV_SUM_W'(c1_e01_r[i].ri);
      k_last_early_r[i][1].re <= INV_SUM_W'(c0_e01_r[i].ii);
      k_last_early_r[i][1].im <= INV_SUM_W'(c0_e01_r[i].ir);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        k_part_r[i][j].re <= inv_diff_high(k_split_r[i][j][0]);
        k_part_r[i][j].im <= inv_diff_high(k_split_r[i][j][1]);
      end
    end
    k_last_r <= k_last_early_r;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      k_r[i][0].re <= k_part_r[i][0].re - k_last_r[i][0].re;
      k_r[i][0].im <= k_part_r[i][0].im + k_last_r[i][0].im;
      k_r[i][1].re <= k_part_r[i][1].re + k_last_r[i][1].re;
      k_r[i][1].im <= k_part_r[i][1].im - k_last_r[i][1].im;
    end
  end

  logic signed [INV_SUM_W-1:0] k_norm_in[N_K];
  logic signed [M_W-1:0] k_norm_out[N_K];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        k_norm_in[4*i+2*j] = k_r[i][j].re;
        k_norm_in[4*i+2*j+1] = k_r[i][j].im;
        o_k[i][j].re = k_norm_out[4*i+2*j];
        o_k[i][j].im = k_norm_out[4*i+2*j+1];
      end
    end
  end

  ane_mmse_norm #(
      .N_VAL(N_K),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_k_norm (
      .i_clk(i_clk),
      .i_val(k_norm_in),
      .i_exp(ce_exp_kr),
      .o_val(k_norm_out),
      .o_exp(o_k_exp)
  );

  // L = K C^H
  cmat2_t c_kn;
  mexp_t c_exp_kn;
  inv_prod_t [1:0][3:0] l_diag_p_r;
  inv_cprod_t [1:0] l_off_p_r;
  inv_sum_t [1:0][1:0] l_diag_half_r;
  inv_csum_t [1:0] l_off_half_r;
  inv_sum_t [1:0] l_diag_r;
  inv_csum_t l_off_r;
  mexp_t kc_exp_r;
  mexp_t kc_exp_hr;
  mexp_t kc_exp_lr;

  ane_delay #(
      .WIDTH($bits(cmat2_t) + MEXP_W),
      .DELAY(INV_ST_KN - INV_ST_EN)
  ) u_c_kn (
      .i_clk(i_clk),
      .i_d  ({c_en, c_exp_en}),
      .o_q  ({c_kn, c_exp_kn})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        l_diag_p_r[i][2*j]   <= inv_mul(o_k[i][j].re, c_kn[i][j].re);
        l_diag_p_r[i][2*j+1] <= inv_mul(o_k[i][j].im, c_kn[i][j].im);
      end
    end
    for (int j = 0; j < 2; j++) begin
      l_off_p_r[j] <= inv_cmul_parts(o_k[0][j], c_kn[1][j]);
    end
    kc_exp_r  <= exp_add(o_k_exp, c_exp_kn);
    kc_exp_lr <= kc_exp_hr;
  end

  // k conj(c): re = rr + ii, im = ir - ri, the four terms a pair at a time
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      l_diag_half_r[i][0] <= INV_SUM_W'(l_diag_p_r[i][0]) + INV_SUM_W'(l_diag_p_r[i][1]);
      l_diag_half_r[i][1] <= INV_SUM_W'(l_diag_p_r[i][2]) + INV_SUM_W'(l_diag_p_r[i][3]);
    end
    for (int j = 0; j < 2; j++) begin
      l_off_half_r[j].re <= INV_SUM_W'(l_off_p_r[j].rr) + INV_SUM_W'(l_off_p_r[j].ii);
      l_off_half_r[j].im <= INV_SUM_W'(l_off_p_r[j].ir) - INV_SUM_W'(l_off_p_r[j].ri);
    end
    kc_exp_hr <= kc_exp_r;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      l_diag_r[i] <= l_diag_half_r[i][0] + l_diag_half_r[i][1];
    end
    l_off_r.re <= l_off_half_r[0].re + l_off_half_r[1].re;
    l_off_r.im <= l_off_half_r[0].im + l_off_half_r[1].im;
  end

  logic signed [INV_SUM_W-1:0] l_norm_in[N_L];
  logic signed [M_W-1:0] l_norm_out[N_L];

  assign l_norm_in[0] = l_diag_r[0];
  assign l_norm_in[1] = l_diag_r[1];
  assign l_norm_in[2] = l_off_r.re;
  assign l_norm_in[3] = l_off_r.im;

  ane_mmse_norm #(
      .N_VAL(N_L),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_l_norm (
      .i_clk(i_clk),
      .i_val(l_norm_in),
      .i_exp(kc_exp_lr),
      .o_val(l_norm_out),
      .o_exp(o_l_exp)
  );

  assign o_l = {l_norm_out[0], l_norm_out[1], l_norm_out[2], l_norm_out[3]};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (INV_ST_KN == INV_ST_EN + K_LAT + NORM_LAT && INV_ST_LN == INV_ST_KN + L_LAT + NORM_LAT)
    else $error("ane_herm_inv_kl: latency does not match the inverter schedule");
  end
`endif

endmodule
