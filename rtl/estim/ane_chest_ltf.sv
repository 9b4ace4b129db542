// LTF statistics and the tracker prior. While the second LTF copy streams
// in, we form Z[k] = Y2[k] Y1*[k] summed over antennas, which carries no
// channel phase. Z[k] Z[-k] gives twice the common phase free of the slope,
// and Z[k] Z*[k-D] with D = k_max + 2 gives D times the sampling-offset
// slope, whatever the channel's weights. At the end we take both angles and
// form the prior.
module ane_chest_ltf
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic                     i_last,
    input  logic signed [TONE_W-1:0] i_tone,
    input  ant16_t                   i_y1,
    input  ant16_t                   i_y2,
    input  bw_e                      i_bw,
    input  logic signed [      15:0] i_ramp,
    output logic                     o_done,
    output logic signed [      15:0] o_phase0,
    output logic signed [      31:0] o_omega,
    output logic signed [      15:0] o_ramp,
    output logic signed [      23:0] o_eps
);
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned PAIR_W = 2 * Z_W;
  localparam int unsigned EPS_W = 24;
  localparam int unsigned EPS_FRAC = 16;
  localparam int unsigned EPS_WIDE_W = 16 + EPS_SCALE_W + 1;
  localparam logic signed [EPS_WIDE_W-1:0] EPS_MAX = EPS_WIDE_W'(2 ** (EPS_W - 1) - 1);
  localparam int unsigned MIRROR_DEPTH = 1024;
  localparam int unsigned MIRROR_AW = $clog2(MIRROR_DEPTH);
  localparam logic signed [TERM_W-1:0] Z_ROUND = TERM_W'(1) <<< (Z_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = signed'({1'b0, {(Z_W - 1) {1'b1}}});
  localparam logic signed [Z_W-1:0] Z_MIN = signed'({1'b1, {(Z_W - 1) {1'b0}}});

  function automatic logic signed [Z_W-1:0] z_scale(input logic signed [TERM_W-1:0] value);
    logic signed [TERM_W-1:0] shifted;
    shifted = (value + Z_ROUND) >>> Z_SHIFT;
    if (shifted > TERM_W'(Z_MAX)) begin
      return Z_MAX;
    end else if (shifted < TERM_W'(Z_MIN)) begin
      return Z_MIN;
    end
    return Z_W'(shifted);
  endfunction

  // Cross products
  logic signed [    PROD_W-1:0] cross_re           [N_ANT];
  logic signed [    PROD_W-1:0] cross_im           [N_ANT];
  logic                         valid_s1_r;
  logic                         valid_s2_r;
  logic                         valid_s3_r;
  logic                         valid_s4_r;
  logic                         first_s1_r;
  logic                         first_s2_r;
  logic                         first_s3_r;
  logic                         first_s4_r;
  logic                         last_s1_r;
  logic                         last_s2_r;
  logic                         last_s3_r;
  logic                         last_s4_r;
  logic signed [    TONE_W-1:0] tone_s1_r;
  logic signed [    TONE_W-1:0] tone_s2_r;
  logic signed [    TONE_W-1:0] tone_s3_r;
  logic        [          10:0] k_max;
  logic signed [    TERM_W-1:0] z_re_r;
  logic signed [    TERM_W-1:0] z_im_r;
  logic                         valid_s5_r;
  logic                         valid_s6_r;
  logic                         first_s5_r;
  logic                         first_s6_r;
  logic                         last_s5_r;
  logic                         last_s6_r;
  logic        [    PAIR_W-1:0] z_below;
  logic        [ MIRROR_AW-1:0] slope_rd_addr;
  logic signed [       Z_W-1:0] z_now_re_r;
  logic signed [       Z_W-1:0] z_now_im_r;
  logic signed [    PAIR_W-1:0] slope_term_re;
  logic signed [    PAIR_W-1:0] slope_term_im;
  logic        [ MIRROR_AW-1:0] mirror_wr_addr;
  logic        [ MIRROR_AW-1:0] mirror_rd_addr;
  logic                         lower_s3_r;
  logic                         upper_s3_r;
  logic                         upper_s4_r;
  logic                         upper_s5_r;
  logic                         upper_s6_r;
  logic        [    PAIR_W-1:0] z_mirror;
  logic signed [    PAIR_W-1:0] mirror_re;
  logic signed [    PAIR_W-1:0] mirror_im;
  logic signed [PAIR_ACC_W-1:0] phase_re_r;
  logic signed [PAIR_ACC_W-1:0] phase_im_r;
  logic signed [PAIR_ACC_W-1:0] slope_re_r;
  logic signed [PAIR_ACC_W-1:0] slope_im_r;

  // End of symbol
  logic                         angles_start_r;
  logic                         phase_valid;
  logic signed [          15:0] phase_angle;
  logic                         slope_valid;
  logic signed [          15:0] slope_angle;
  logic        [  PAIR_ACC_W:0] phase_bound_r;
  logic                         bounds_valid_r;
  logic        [  PAIR_ACC_W:0] slope_bound_r;
  logic        [      NORM_W:0] phase_mag_unused;
  logic        [    NORM_W-1:0] phase_bound_unused;
  logic        [      NORM_W:0] slope_mag_unused;
  logic        [    NORM_W-1:0] slope_bound_unused;
  logic                         prior_valid_r;
  logic signed [          15:0] phase_angle_r;
  logic signed [          15:0] slope_angle_r;
  logic                         done_r;
  logic                         eps_valid_r;
  logic signed [EPS_WIDE_W-1:0] eps_wide_r;
  logic signed [          15:0] phase0_r;
  logic signed [          31:0] omega_r;
  logic signed [          15:0] ramp_r;
  logic signed [     EPS_W-1:0] eps_r;
  logic        [           3:0] log2_n;

  assign k_max  = tone_max(i_bw);
  assign log2_n = fft_log2(i_bw);

  // Z = Y2 Y1* per antenna
  for (genvar a = 0; a < N_ANT; a++) begin : g_cross
    ane_cmul #(
        .A_W   (BIN_W),
        .B_W   (BIN_W),
        .OUT_W (PROD_W),
        .SHIFT (0),
        .CONJ_B(1'b1)
    ) u_cross (
        .i_clk (i_clk),
        .i_a_re(i_y2[a].re),
        .i_a_im(i_y2[a].im),
        .i_b_re(i_y1[a].re),
        .i_b_im(i_y1[a].im),
        .o_p_re(cross_re[a]),
        .o_p_im(cross_im[a])
    );
  end

  always_ff @(posedge i_clk) begin
    first_s1_r <= i_first;
    first_s2_r <= first_s1_r;
    first_s3_r <= first_s2_r;
    first_s4_r <= first_s3_r;
    first_s5_r <= first_s4_r;
    first_s6_r <= first_s5_r;
    last_s1_r  <= i_last;
    last_s2_r  <= last_s1_r;
    last_s3_r  <= last_s2_r;
    last_s4_r  <= last_s3_r;
    last_s5_r  <= last_s4_r;
    last_s6_r  <= last_s5_r;
    tone_s1_r  <= i_tone;
    tone_s2_r  <= tone_s1_r;
    tone_s3_r  <= tone_s2_r;
  end

  // Sum over antennas at stage 3
  always_ff @(posedge i_clk) begin
    z_re_r <= TERM_W'(cross_re[0]) + TERM_W'(cross_re[1]) + TERM_W'(cross_re[2]) +
        TERM_W'(cross_re[3]);
    z_im_r <= TERM_W'(cross_im[0]) + TERM_W'(cross_im[1]) + TERM_W'(cross_im[2]) +
        TERM_W'(cross_im[3]);
  end

  // Lower half of Z, read back at the mirror tone of the upper half
  always_ff @(posedge i_clk) begin
    lower_s3_r <= tone_s2_r < 0;
    upper_s3_r <= tone_s2_r > 0;
    upper_s4_r <= upper_s3_r;
    upper_s5_r <= upper_s4_r;
    upper_s6_r <= upper_s5_r;
  end

  assign mirror_wr_addr = MIRROR_AW'(tone_s3_r + signed'(TONE_W'(k_max)));
  assign mirror_rd_addr = MIRROR_AW'(signed'(TONE_W'(k_max)) - tone_s3_r);

  ane_ram_1r1w #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(PAIR_W)
  ) u_mirror (
      .i_clk    (i_clk),
      .i_wr_en  (valid_s3_r && lower_s3_r),
      .i_wr_addr(mirror_wr_addr),
      .i_wr_data({z_scale(z_re_r), z_scale(z_im_r)}),
      .i_rd_en  (valid_s3_r && upper_s3_r),
      .i_rd_addr(mirror_rd_addr),
      .o_rd_data(z_mirror)
  );

  ane_cmul #(
      .A_W   (Z_W),
      .B_W   (Z_W),
      .OUT_W (PAIR_W),
      .SHIFT (0),
      .CONJ_B(1'b0)
  ) u_mirror_product (
      .i_clk (i_clk),
      .i_a_re(z_now_re_r),
      .i_a_im(z_now_im_r),
      .i_b_re(signed'(z_mirror[PAIR_W-1:Z_W])),
      .i_b_im(signed'(z_mirror[Z_W-1:0])),
      .o_p_re(mirror_re),
      .o_p_im(mirror_im)
  );

  // Twice the common phase
  always_ff @(posedge i_clk) begin
    if (valid_s6_r) begin
      if (first_s6_r) begin
        phase_re_r <= '0;
        phase_im_r <= '0;
      end else if (upper_s6_r) begin
        phase_re_r <= phase_re_r + PAIR_ACC_W'(mirror_re);
        phase_im_r <= phase_im_r + PAIR_ACC_W'(mirror_im);
      end
    end
  end

  // The same lower half, read back k_max + 2 tones below the upper-half tone
  assign slope_rd_addr = MIRROR_AW'(tone_s3_r - signed'(TONE_W'(2)));

  ane_ram_1r1w #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(PAIR_W)
  ) u_slope_store (
      .i_clk    (i_clk),
      .i_wr_en  (valid_s3_r && lower_s3_r),
      .i_wr_addr(mirror_wr_addr),
      .i_wr_data({z_scale(z_re_r), z_scale(z_im_r)}),
      .i_rd_en  (valid_s3_r && upper_s3_r),
      .i_rd_addr(slope_rd_addr),
      .o_rd_data(z_below)
  );

  always_ff @(posedge i_clk) begin
    z_now_re_r <= z_scale(z_re_r);
    z_now_im_r <= z_scale(z_im_r);
  end

  ane_cmul #(
      .A_W   (Z_W),
      .B_W   (Z_W),
      .OUT_W (PAIR_W),
      .SHIFT (0),
      .CONJ_B(1'b1)
  ) u_slope_product (
      .i_clk (i_clk),
      .i_a_re(z_now_re_r),
      .i_a_im(z_now_im_r),
      .i_b_re(signed'(z_below[PAIR_W-1:Z_W])),
      .i_b_im(signed'(z_below[Z_W-1:0])),
      .o_p_re(slope_term_re),
      .o_p_im(slope_term_im)
  );

  // Slope
  always_ff @(posedge i_clk) begin
    if (valid_s6_r) begin
      if (first_s6_r) begin
        slope_re_r <= '0;
        slope_im_r <= '0;
      end else if (upper_s6_r) begin
        slope_re_r <= slope_re_r + PAIR_ACC_W'(slope_term_re);
        slope_im_r <= slope_im_r + PAIR_ACC_W'(slope_term_im);
      end
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      valid_s5_r <= 1'b0;
      valid_s6_r <= 1'b0;
      angles_start_r <= 1'b0;
      bounds_valid_r <= 1'b0;
    end else begin
      valid_s1_r <= i_valid;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      valid_s5_r <= valid_s4_r;
      valid_s6_r <= valid_s5_r;
      angles_start_r <= valid_s6_r && last_s6_r;
      bounds_valid_r <= angles_start_r;
    end
  end

  // Angles of the common phase and of the slope
  // The bounds take a cycle of their own, ahead of the leading-one search
  always_ff @(posedge i_clk) begin
    phase_bound_r <= (PAIR_ACC_W + 1)'(phase_re_r[PAIR_ACC_W-1] ? -phase_re_r : phase_re_r) +
        (PAIR_ACC_W + 1)'(phase_im_r[PAIR_ACC_W-1] ? -phase_im_r : phase_im_r);
    slope_bound_r <= (PAIR_ACC_W + 1)'(slope_re_r[PAIR_ACC_W-1] ? -slope_re_r : slope_re_r) +
        (PAIR_ACC_W + 1)'(slope_im_r[PAIR_ACC_W-1] ? -slope_im_r : slope_im_r);
  end

  ane_chest_angle #(
      .IN_W(PAIR_ACC_W)
  ) u_phase_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bounds_valid_r),
      .i_re   (phase_re_r),
      .i_im   (phase_im_r),
      .i_bound(phase_bound_r),
      .o_valid(phase_valid),
      .o_angle(phase_angle),
      .o_mag  (phase_mag_unused),
      .o_bound(phase_bound_unused)
  );

  ane_chest_angle #(
      .IN_W(PAIR_ACC_W)
  ) u_slope_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bounds_valid_r),
      .i_re   (slope_re_r),
      .i_im   (slope_im_r),
      .i_bound(slope_bound_r),
      .o_valid(slope_valid),
      .o_angle(slope_angle),
      .o_mag  (slope_mag_unused),
      .o_bound(slope_bound_unused)
  );

  // Prior. In turns, the mirror angle is 2 omega N and the slope angle is
  // eps N D. H refers to the middle of the two copies (offset N/2).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_valid_r <= 1'b0;
      eps_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      prior_valid_r <= phase_valid;
      eps_valid_r <= prior_valid_r;
      done_r <= eps_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_valid) begin
      phase_angle_r <= phase_angle >>> 1;
      slope_angle_r <= slope_angle;
    end
  end

  // eps = slope angle * 2^24 / (N D), by a constant per bandwidth
  always_ff @(posedge i_clk) begin
    if (prior_valid_r) begin
      phase0_r <= -(phase_angle_r >>> 1);
      omega_r <= 32'(phase_angle_r) <<< (5'd16 - 5'(log2_n));
      eps_wide_r <= EPS_WIDE_W'(slope_angle_r * signed'({1'b0, eps_scale(i_bw)})) >>> EPS_FRAC;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eps_valid_r) begin
      ramp_r <= i_ramp - 16'(eps_wide_r >>> (5'd25 - 5'(log2_n)));
      if (eps_wide_r > EPS_MAX) begin
        eps_r <= EPS_W'(EPS_MAX);
      end else if (eps_wide_r < -EPS_MAX) begin
        eps_r <= EPS_W'(-EPS_MAX);
      end else begin
        eps_r <= EPS_W'(eps_wide_r);
      end
    end
  end

  assign o_done = done_r;
  assign o_phase0 = phase0_r;
  assign o_omega = omega_r;
  assign o_ramp = ramp_r;
  assign o_eps = eps_r;

  a_angles_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_valid == slope_valid);

endmodule
