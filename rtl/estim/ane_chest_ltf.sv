// LTF statistics and the tracker prior. While the second LTF copy streams
// in as tone pairs, we form Z[k] = Y2[k] Y1*[k] summed over antennas, which carries no
// channel phase. Z[k] Z[-k] gives twice the common phase free of the slope,
// and Z[k] Z*[k-D] with D = k_max + 2 gives D times the sampling-offset
// slope, whatever the channel's weights. At the end we take both angles and
// form the prior.
module ane_chest_ltf
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic signed [ TONE_W-1:0] i_tone,
    input  ant16_pair_t               i_y1,
    input  ant16_pair_t               i_y2,
    input  bw_e                       i_bw,
    input  logic signed [ANGLE_W-1:0] i_ramp,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_phase0,
    output logic signed [OMEGA_W-1:0] o_omega,
    output logic signed [ANGLE_W-1:0] o_ramp,
    output logic signed [  EPS_W-1:0] o_eps
);
  localparam int unsigned HALF_W = PROD_W + 1;
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned PAIR_W = 2 * Z_W;
  localparam int unsigned STORE_ROW_W = N_LANES * PAIR_W;
  localparam int unsigned Z_STAGES = 6;
  localparam int unsigned SUM_STAGES = 5;
  localparam int unsigned EPS_FRAC = 16;
  localparam int unsigned EPS_WIDE_W = 16 + EPS_SCALE_W + 1;
  localparam logic signed [EPS_WIDE_W-1:0] EPS_MAX = EPS_WIDE_W'(2 ** (EPS_W - 1) - 1);
  localparam int unsigned MIRROR_DEPTH = 512;
  localparam int unsigned MIRROR_AW = $clog2(MIRROR_DEPTH);
  localparam logic signed [TERM_W-1:0] Z_ROUND = TERM_W'(1) <<< (Z_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = signed'({1'b0, {(Z_W - 1) {1'b1}}});
  localparam logic signed [Z_W-1:0] Z_MIN = signed'({1'b1, {(Z_W - 1) {1'b0}}});

  function automatic logic signed [Z_W-1:0] z_saturate(input logic signed [TERM_W-1:0] value);
    logic signed [TERM_W-1:0] shifted;
    shifted = value >>> Z_SHIFT;
    if (shifted > TERM_W'(Z_MAX)) begin
      return Z_MAX;
    end else if (shifted < TERM_W'(Z_MIN)) begin
      return Z_MIN;
    end
    return Z_W'(shifted);
  endfunction

  // Cross products and Z
  logic signed [     PROD_W-1:0] cross_re           [ N_LANES] [N_ANT];
  logic signed [     PROD_W-1:0] cross_im           [ N_LANES] [N_ANT];
  logic        [   Z_STAGES-1:0] valid_r;
  logic        [   Z_STAGES-1:0] first_r;
  logic        [   Z_STAGES-1:0] last_r;
  logic signed [     TONE_W-1:0] tone_r             [Z_STAGES];
  logic        [ TONE_MAX_W-1:0] k_max;
  logic signed [     HALF_W-1:0] half_re_r          [ N_LANES] [    2];
  logic signed [     HALF_W-1:0] half_im_r          [ N_LANES] [    2];
  logic signed [     TERM_W-1:0] z_re_r             [ N_LANES];
  logic signed [     TERM_W-1:0] z_im_r             [ N_LANES];
  logic signed [     TERM_W-1:0] z_round_re_r       [ N_LANES];
  logic signed [     TERM_W-1:0] z_round_im_r       [ N_LANES];
  logic signed [        Z_W-1:0] z_now_re_r         [ N_LANES];
  logic signed [        Z_W-1:0] z_now_im_r         [ N_LANES];
  logic signed [        Z_W-1:0] z_held_re_r        [ N_LANES];
  logic signed [        Z_W-1:0] z_held_im_r        [ N_LANES];
  logic signed [        Z_W-1:0] z_cur_re_r         [ N_LANES];
  logic signed [        Z_W-1:0] z_cur_im_r         [ N_LANES];
  logic        [STORE_ROW_W-1:0] z_store_data;

  // Lower half of Z, read back at the mirror pair and D tones below
  logic                          lower_z;
  logic                          upper_z;
  logic        [  MIRROR_AW-1:0] lower_addr;
  logic        [  MIRROR_AW-1:0] mirror_addr;
  logic        [  MIRROR_AW-1:0] below_addr;
  logic        [STORE_ROW_W-1:0] mirror_data;
  logic        [STORE_ROW_W-1:0] below_data;
  logic        [STORE_ROW_W-1:0] mirror_data_r;
  logic        [STORE_ROW_W-1:0] below_data_r;
  logic signed [        Z_W-1:0] mirror_re          [ N_LANES];
  logic signed [        Z_W-1:0] mirror_im          [ N_LANES];
  logic signed [        Z_W-1:0] below_re           [ N_LANES];
  logic signed [        Z_W-1:0] below_im           [ N_LANES];
  logic signed [     PAIR_W-1:0] phase_term_re      [ N_LANES];
  logic signed [     PAIR_W-1:0] phase_term_im      [ N_LANES];
  logic signed [     PAIR_W-1:0] slope_term_re      [ N_LANES];
  logic signed [     PAIR_W-1:0] slope_term_im      [ N_LANES];
  logic        [ SUM_STAGES-1:0] sum_valid_r;
  logic        [ SUM_STAGES-1:0] sum_first_r;
  logic        [ SUM_STAGES-1:0] sum_last_r;
  logic        [ SUM_STAGES-1:0] sum_upper_r;
  logic signed [       PAIR_W:0] phase_pair_re_r;
  logic signed [       PAIR_W:0] phase_pair_im_r;
  logic signed [       PAIR_W:0] slope_pair_re_r;
  logic signed [       PAIR_W:0] slope_pair_im_r;
  logic signed [ PAIR_ACC_W-1:0] phase_re_r;
  logic signed [ PAIR_ACC_W-1:0] phase_im_r;
  logic signed [ PAIR_ACC_W-1:0] slope_re_r;
  logic signed [ PAIR_ACC_W-1:0] slope_im_r;

  // End of symbol
  logic                          acc_valid;
  logic                          acc_first;
  logic                          acc_last;
  logic                          acc_upper;
  logic                          angles_start_r;
  logic                          phase_valid;
  logic signed [           15:0] phase_angle;
  logic                          slope_valid;
  logic signed [           15:0] slope_angle;
  logic        [   PAIR_ACC_W:0] phase_bound_r;
  logic                          bounds_valid_r;
  logic        [   PAIR_ACC_W:0] slope_bound_r;
  logic        [       NORM_W:0] phase_mag_unused;
  logic        [     NORM_W-1:0] phase_bound_unused;
  logic        [       NORM_W:0] slope_mag_unused;
  logic        [     NORM_W-1:0] slope_bound_unused;
  logic                          prior_valid_r;
  logic signed [           15:0] phase_angle_r;
  logic signed [           15:0] slope_angle_r;
  logic                          done_r;
  logic                          eps_valid_r;
  logic signed [ EPS_WIDE_W-1:0] eps_wide_r;
  logic signed [           15:0] phase0_r;
  logic signed [           31:0] omega_r;
  logic signed [           15:0] ramp_r;
  logic signed [      EPS_W-1:0] eps_r;
  logic        [            3:0] log2_n;

  assign k_max  = tone_max(i_bw);
  assign log2_n = fft_log2(i_bw);

  // Stage 1 and 2: Z = Y2 Y1* per antenna and tone
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar a = 0; a < N_ANT; a++) begin : g_cross
      ane_cmul #(
          .A_W   (BIN_W),
          .B_W   (BIN_W),
          .OUT_W (PROD_W),
          .SHIFT (0),
          .CONJ_B(1'b1)
      ) u_cross (
          .i_clk (i_clk),
          .i_a_re(i_y2[l][a].re),
          .i_a_im(i_y2[l][a].im),
          .i_b_re(i_y1[l][a].re),
          .i_b_im(i_y1[l][a].im),
          .o_p_re(cross_re[l][a]),
          .o_p_im(cross_im[l][a])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[Z_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= {first_r[Z_STAGES-2:0], i_first};
    last_r <= {last_r[Z_STAGES-2:0], i_last};
    tone_r[0] <= i_tone;
    for (int unsigned s = 1; s < Z_STAGES; s++) begin
      tone_r[s] <= tone_r[s-1];
    end
  end

  // Stages 3 and 4: sum over antennas, in two steps
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        half_re_r[l][h] <= HALF_W'(cross_re[l][2*h]) + HALF_W'(cross_re[l][2*h+1]);
        half_im_r[l][h] <= HALF_W'(cross_im[l][2*h]) + HALF_W'(cross_im[l][2*h+1]);
      end
      z_re_r[l] <= TERM_W'(half_re_r[l][0]) + TERM_W'(half_re_r[l][1]);
      z_im_r[l] <= TERM_W'(half_im_r[l][0]) + TERM_W'(half_im_r[l][1]);
    end
  end

  // Stages 5 and 6: round, then shift and saturate. The round and the
  // saturation each take a cycle, because together they built a carry chain
  // that missed the clock by far.
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      z_round_re_r[l] <= z_re_r[l] + Z_ROUND;
      z_round_im_r[l] <= z_im_r[l] + Z_ROUND;
      z_now_re_r[l]   <= z_saturate(z_round_re_r[l]);
      z_now_im_r[l]   <= z_saturate(z_round_im_r[l]);
    end
  end

  // Stage 6: the lower half is written and the upper half reads its mirror
  // pair and the pair D tones below. Lower pairs are (odd, even) and upper
  // pairs (even, odd), so the mirror of an upper pair is one lower pair with
  // its lanes swapped, and the pair D tones below is one lower pair too,
  // since D is odd.
  // Enables and rows are registered from the stage before, because each
  // drives every macro of its RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lower_z <= 1'b0;
      upper_z <= 1'b0;
    end else begin
      lower_z <= valid_r[Z_STAGES-2] && tone_r[Z_STAGES-2] < 0;
      upper_z <= valid_r[Z_STAGES-2] && tone_r[Z_STAGES-2] > 0;
    end
  end

  always_ff @(posedge i_clk) begin
    lower_addr  <= MIRROR_AW'((tone_r[Z_STAGES-2] + signed'(TONE_W'(k_max))) >>> 1);
    mirror_addr <= MIRROR_AW'((signed'(TONE_W'(k_max)) - tone_r[Z_STAGES-2] - TONE_W'(1)) >>> 1);
    below_addr  <= MIRROR_AW'((tone_r[Z_STAGES-2] - TONE_W'(2)) >>> 1);
  end

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      z_store_data[l*2*Z_W+:2*Z_W] = {z_now_re_r[l], z_now_im_r[l]};
    end
  end

  ane_ram_1r1w #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(STORE_ROW_W)
  ) u_mirror (
      .i_clk    (i_clk),
      .i_wr_en  (lower_z),
      .i_wr_addr(lower_addr),
      .i_wr_data(z_store_data),
      .i_rd_en  (upper_z),
      .i_rd_addr(mirror_addr),
      .o_rd_data(mirror_data)
  );

  ane_ram_1r1w #(
      .DEPTH(MIRROR_DEPTH),
      .WIDTH(STORE_ROW_W)
  ) u_slope_store (
      .i_clk    (i_clk),
      .i_wr_en  (lower_z),
      .i_wr_addr(lower_addr),
      .i_wr_data(z_store_data),
      .i_rd_en  (upper_z),
      .i_rd_addr(below_addr),
      .o_rd_data(below_data)
  );

  // Stages 7 and 8: the RAM data get a register of their own ahead of the
  // products, and Z waits for them
  always_ff @(posedge i_clk) begin
    mirror_data_r <= mirror_data;
    below_data_r <= below_data;
    z_held_re_r <= z_now_re_r;
    z_held_im_r <= z_now_im_r;
    z_cur_re_r <= z_held_re_r;
    z_cur_im_r <= z_held_im_r;
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_stored
    assign mirror_re[l] = signed'(mirror_data_r[(N_LANES-1-l)*2*Z_W+Z_W+:Z_W]);
    assign mirror_im[l] = signed'(mirror_data_r[(N_LANES-1-l)*2*Z_W+:Z_W]);
    assign below_re[l]  = signed'(below_data_r[l*2*Z_W+Z_W+:Z_W]);
    assign below_im[l]  = signed'(below_data_r[l*2*Z_W+:Z_W]);
  end

  // Stages 9 and 10: Z[k] Z[-k] and Z[k] Z*[k - D]
  for (genvar l = 0; l < N_LANES; l++) begin : g_product
    ane_cmul #(
        .A_W   (Z_W),
        .B_W   (Z_W),
        .OUT_W (PAIR_W),
        .SHIFT (0),
        .CONJ_B(1'b0)
    ) u_mirror_product (
        .i_clk (i_clk),
        .i_a_re(z_cur_re_r[l]),
        .i_a_im(z_cur_im_r[l]),
        .i_b_re(mirror_re[l]),
        .i_b_im(mirror_im[l]),
        .o_p_re(phase_term_re[l]),
        .o_p_im(phase_term_im[l])
    );

    ane_cmul #(
        .A_W   (Z_W),
        .B_W   (Z_W),
        .OUT_W (PAIR_W),
        .SHIFT (0),
        .CONJ_B(1'b1)
    ) u_slope_product (
        .i_clk (i_clk),
        .i_a_re(z_cur_re_r[l]),
        .i_a_im(z_cur_im_r[l]),
        .i_b_re(below_re[l]),
        .i_b_im(below_im[l]),
        .o_p_re(slope_term_re[l]),
        .o_p_im(slope_term_im[l])
    );
  end

  // Stage 11: both tones of the pair, then the sums
  always_ff @(posedge i_clk) begin
    phase_pair_re_r <= (PAIR_W + 1)'(phase_term_re[0]) + (PAIR_W + 1)'(phase_term_re[1]);
    phase_pair_im_r <= (PAIR_W + 1)'(phase_term_im[0]) + (PAIR_W + 1)'(phase_term_im[1]);
    slope_pair_re_r <= (PAIR_W + 1)'(slope_term_re[0]) + (PAIR_W + 1)'(slope_term_re[1]);
    slope_pair_im_r <= (PAIR_W + 1)'(slope_term_im[0]) + (PAIR_W + 1)'(slope_term_im[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= '0;
    end else begin
      sum_valid_r <= {sum_valid_r[SUM_STAGES-2:0], valid_r[Z_STAGES-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    sum_first_r <= {sum_first_r[SUM_STAGES-2:0], first_r[Z_STAGES-1]};
    sum_last_r  <= {sum_last_r[SUM_STAGES-2:0], last_r[Z_STAGES-1]};
    sum_upper_r <= {sum_upper_r[SUM_STAGES-2:0], tone_r[Z_STAGES-1] > 0};
  end

  assign acc_valid = sum_valid_r[SUM_STAGES-1];
  assign acc_first = sum_first_r[SUM_STAGES-1];
  assign acc_last  = sum_last_r[SUM_STAGES-1];
  assign acc_upper = sum_upper_r[SUM_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (acc_valid) begin
      if (acc_first) begin
        phase_re_r <= '0;
        phase_im_r <= '0;
        slope_re_r <= '0;
        slope_im_r <= '0;
      end else if (acc_upper) begin
        phase_re_r <= phase_re_r + PAIR_ACC_W'(phase_pair_re_r);
        phase_im_r <= phase_im_r + PAIR_ACC_W'(phase_pair_im_r);
        slope_re_r <= slope_re_r + PAIR_ACC_W'(slope_pair_re_r);
        slope_im_r <= slope_im_r + PAIR_ACC_W'(slope_pair_im_r);
      end
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angles_start_r <= 1'b0;
      bounds_valid_r <= 1'b0;
    end else begin
      angles_start_r <= acc_valid && acc_last;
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

  // Assertions
`ifndef SYNTHESIS
  a_angles_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_valid == slope_valid)
  else $error("ane_chest_ltf: phase and slope angles out of step");
`endif

endmodule
