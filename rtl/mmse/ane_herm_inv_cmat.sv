// C = adj(A) B of the block inverter, normalized to one exponent
module ane_herm_inv_cmat
  import ane_mmse_pkg::*;
(
    input  logic   i_clk,
    input  herm2_t i_a,
    input  cmat2_t i_b,
    output cmat2_t o_c,
    output mexp_t  o_c_exp
);

  localparam int unsigned N_VAL = 8;
  localparam int unsigned PROD_LAT = 4;

  inv_cprod_t [1:0] a11_b0_r;
  inv_cprod_t [1:0] a00_b1_r;
  inv_cprod_t [1:0] a01_b1_r;
  inv_cprod_t [1:0] a01_b0_r;
  inv_split_diff_t [1:0][1:0][1:0] c_split_r;
  inv_csum_t [1:0][1:0] c_last_early_r;
  inv_csum_t [1:0][1:0] c_part_r;
  inv_csum_t [1:0][1:0] c_last_r;
  inv_csum_t [1:0][1:0] c_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      a11_b0_r[j] <= inv_cmul_parts('{re: i_a.m11, im: '0}, i_b[0][j]);
      a00_b1_r[j] <= inv_cmul_parts('{re: i_a.m00, im: '0}, i_b[1][j]);
      a01_b1_r[j] <= inv_cmul_parts(i_a.m01, i_b[1][j]);
      a01_b0_r[j] <= inv_cmul_parts(i_a.m01, i_b[0][j]);
    end
  end

  // c0j = a11 b0j - a01 b1j, c1j = a00 b1j - conj(a01) b0j. Each three-term
  // sum takes three stages, because in one it missed the clock in the block
  // and the first difference as one 50-bit subtraction missed it alone. That
  // difference is split at its middle borrow.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      c_split_r[0][j][0] <= inv_diff_low(a11_b0_r[j].rr, a01_b1_r[j].rr);
      c_split_r[0][j][1] <= inv_diff_low(a11_b0_r[j].ri, a01_b1_r[j].ri);
      c_split_r[1][j][0] <= inv_diff_low(a00_b1_r[j].rr, a01_b0_r[j].rr);
      c_split_r[1][j][1] <= inv_diff_low(a00_b1_r[j].ri, a01_b0_r[j].ri);
      c_last_early_r[0][j].re <= INV_SUM_W'(a01_b1_r[j].ii);
      c_last_early_r[0][j].im <= INV_SUM_W'(a01_b1_r[j].ir);
      c_last_early_r[1][j].re <= INV_SUM_W'(a01_b0_r[j].ii);
      c_last_early_r[1][j].im <= INV_SUM_W'(a01_b0_r[j].ir);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        c_part_r[i][j].re <= inv_diff_high(c_split_r[i][j][0]);
        c_part_r[i][j].im <= inv_diff_high(c_split_r[i][j][1]);
      end
    end
    c_last_r <= c_last_early_r;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      c_r[0][j].re <= c_part_r[0][j].re + c_last_r[0][j].re;
      c_r[0][j].im <= c_part_r[0][j].im - c_last_r[0][j].im;
      c_r[1][j].re <= c_part_r[1][j].re - c_last_r[1][j].re;
      c_r[1][j].im <= c_part_r[1][j].im + c_last_r[1][j].im;
    end
  end

  // Normalize
  logic signed [INV_SUM_W-1:0] norm_in[N_VAL];
  logic signed [M_W-1:0] norm_out[N_VAL];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        norm_in[4*i+2*j] = c_r[i][j].re;
        norm_in[4*i+2*j+1] = c_r[i][j].im;
        o_c[i][j].re = norm_out[4*i+2*j];
        o_c[i][j].im = norm_out[4*i+2*j+1];
      end
    end
  end

  ane_mmse_norm #(
      .N_VAL(N_VAL),
      .IN_W (INV_SUM_W),
      .OUT_W(M_W),
      .EXP_W(MEXP_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_val(norm_in),
      .i_exp('0),
      .o_val(norm_out),
      .o_exp(o_c_exp)
  );

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (INV_ST_C == PROD_LAT + NORM_LAT)
    else $error("ane_herm_inv_cmat: latency does not match the inverter schedule");
  end
`endif

endmodule
