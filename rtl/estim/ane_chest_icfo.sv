// Integer CFO check and delay-ramp measurement on the first LTF copy, read
// as ascending tone pairs. Each tone's product with the next one, summed
// over antennas, is correlated with the known L[k] L[k+1] at shifts of -16,
// 0 and +16 tones, and the shift with the largest |re| + |im| wins. A pair
// brings two products, the one across from the previous pair and the one
// inside it. The winning correlation also gives the delay ramp (its negated
// angle) and the coherence that decides on smoothing.
module ane_chest_icfo
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic                              i_first,
    input  logic                              i_last,
    input  logic signed [         TONE_W-1:0] i_tone,
    input  ant16_pair_t                       i_y,
    input  logic        [     TONE_MAX_W-1:0] i_k_max,
    input  logic        [SMOOTH_THRESH_W-1:0] i_smooth_thresh,
    input  logic                              i_smooth_off,
    output logic                              o_done,
    output logic signed [   ICFO_SHIFT_W-1:0] o_shift,
    output logic signed [        ANGLE_W-1:0] o_ramp,
    output logic                              o_smooth
);
  localparam int unsigned N_SHIFT = 3;
  localparam int unsigned SHIFT_PAIRS = ICFO_TONES / 2;
  localparam int unsigned HIST = 2 * SHIFT_PAIRS;
  localparam int unsigned HALF_W = PROD_W + 1;
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned LANE_SUM_W = TERM_W + 1;
  localparam int unsigned MAG_W = ACC_W + 1;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  // Weight of a tone product: zero, plus one or minus one
  typedef struct packed {
    logic used;
    logic neg;
  } weight_t;
  typedef weight_t [N_LANES-1:0] weight_pair_t;

  // Stage 1: input, upper tone of the previous pair, weights
  logic                          valid_r;
  logic                          first_r;
  logic                          last_r;
  ant16_pair_t                   y_r;
  ant16_t                        y_prev_r;
  weight_pair_t                  weight_new_r;
  weight_pair_t                  weight_hist_r     [   HIST];
  logic         [   N_LANES-1:0] occ_r             [N_SHIFT];
  logic         [           2:0] lseq_occ;
  logic         [           2:0] lseq_neg;
  weight_pair_t                  weight_s1         [N_SHIFT];

  // Products: lane 0 is (tone - 1, tone), lane 1 is (tone, tone + 1)
  logic signed  [    PROD_W-1:0] pair_re           [N_LANES] [  N_ANT];
  logic signed  [    PROD_W-1:0] pair_im           [N_LANES] [  N_ANT];
  logic         [    PROD_W-1:0] square_re_r       [N_LANES] [  N_ANT];
  logic         [    PROD_W-1:0] square_im_r       [N_LANES] [  N_ANT];
  logic         [      PROD_W:0] power_r           [N_LANES] [  N_ANT];
  logic                          valid_s2_r;
  logic                          valid_s3_r;
  logic                          valid_s4_r;
  logic                          valid_s5_r;
  logic                          valid_s6_r;
  logic                          first_s2_r;
  logic                          first_s3_r;
  logic                          first_s4_r;
  logic                          first_s5_r;
  logic                          first_s6_r;
  logic                          last_s2_r;
  logic                          last_s3_r;
  logic                          last_s4_r;
  logic                          last_s5_r;
  logic                          last_s6_r;
  weight_pair_t                  weight_s2_r       [N_SHIFT];
  weight_pair_t                  weight_s3_r       [N_SHIFT];
  weight_pair_t                  weight_s4_r       [N_SHIFT];
  weight_pair_t                  weight_s5_r       [N_SHIFT];
  logic         [   N_LANES-1:0] occ_s2_r          [N_SHIFT];
  logic         [   N_LANES-1:0] occ_s3_r          [N_SHIFT];
  logic         [   N_LANES-1:0] occ_s4_r          [N_SHIFT];
  logic         [   N_LANES-1:0] occ_s5_r          [N_SHIFT];
  logic signed  [    HALF_W-1:0] half_re_r         [N_LANES] [      2];
  logic signed  [    HALF_W-1:0] half_im_r         [N_LANES] [      2];
  logic         [    HALF_W-1:0] half_power_r      [N_LANES] [      2];
  logic signed  [    TERM_W-1:0] pair_sum_re_r     [N_LANES];
  logic signed  [    TERM_W-1:0] pair_sum_im_r     [N_LANES];
  logic         [    TERM_W-1:0] power_sum_r       [N_LANES];

  // Accumulators
  logic                          valid_s7_r;
  logic                          first_s7_r;
  logic                          last_s7_r;
  logic signed  [    TERM_W-1:0] term_re_r         [N_SHIFT] [N_LANES];
  logic signed  [    TERM_W-1:0] term_im_r         [N_SHIFT] [N_LANES];
  logic         [    TERM_W-1:0] term_power_r      [N_SHIFT] [N_LANES];
  logic signed  [LANE_SUM_W-1:0] lane_re_r         [N_SHIFT];
  logic signed  [LANE_SUM_W-1:0] lane_im_r         [N_SHIFT];
  logic         [LANE_SUM_W-1:0] lane_power_r      [N_SHIFT];
  logic signed  [     ACC_W-1:0] corr_re_r         [N_SHIFT];
  logic signed  [     ACC_W-1:0] corr_im_r         [N_SHIFT];
  logic         [     ACC_W-1:0] energy_r          [N_SHIFT];
  logic                          acc_done_r;

  // Decision
  logic         [     MAG_W-1:0] metric_r          [N_SHIFT];
  logic                          metric_valid_r;
  logic                          magnitude_valid_r;
  logic         [     ACC_W-1:0] folded_re         [N_SHIFT];
  logic         [     ACC_W-1:0] folded_im         [N_SHIFT];
  logic         [     LOW_W+1:0] metric_low_r      [N_SHIFT];
  logic         [    HIGH_W-1:0] high_re_r         [N_SHIFT];
  logic         [    HIGH_W-1:0] high_im_r         [N_SHIFT];
  logic signed  [           1:0] best_shift;
  logic signed  [     ACC_W-1:0] best_re;
  logic signed  [     ACC_W-1:0] best_im;
  logic         [     ACC_W-1:0] best_energy;
  logic                          decide_valid_r;
  logic signed  [           1:0] shift_r;
  logic signed  [     ACC_W-1:0] best_re_r;
  logic signed  [     ACC_W-1:0] best_im_r;
  logic         [     ACC_W-1:0] best_energy_r;

  // Ramp and coherence
  logic                          angle_valid;
  logic signed  [          15:0] angle;
  logic         [      NORM_W:0] coherent_mag;
  logic         [    NORM_W-1:0] energy_norm;
  logic                          done_r;
  logic signed  [          15:0] ramp_r;
  logic                          smooth_r;

  // The sign generator runs 15 tones ahead, so that it gives L[k] L[k+1]
  // for k = tone + 15 and tone + 16, the weights of both products at shift
  // -16. Delaying them by 8 and 16 pairs gives the other shifts.
  ane_chest_lseq u_lseq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_tone (i_tone + signed'(TONE_W'(ICFO_TONES - 1))),
      .i_k_max(i_k_max),
      .o_occ  (lseq_occ),
      .o_neg  (lseq_neg)
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y_r <= i_y;
      y_prev_r <= y_r[1];
      for (int unsigned l = 0; l < N_LANES; l++) begin
        weight_new_r[l] <= '{
            used: lseq_occ[l] && lseq_occ[l+1],
            neg: lseq_neg[l] ^ lseq_neg[l+1]
        };
        occ_r[0][l] <= is_occupied(i_tone + TONE_W'(l) + signed'(TONE_W'(ICFO_TONES)), i_k_max);
        occ_r[1][l] <= is_occupied(i_tone + TONE_W'(l), i_k_max);
        occ_r[2][l] <= is_occupied(i_tone + TONE_W'(l) - signed'(TONE_W'(ICFO_TONES)), i_k_max);
      end
      weight_hist_r[0] <= i_first ? '0 : weight_new_r;
      for (int unsigned i = 1; i < HIST; i++) begin
        weight_hist_r[i] <= i_first ? '0 : weight_hist_r[i-1];
      end
    end
  end

  // Index 0 is shift -16
  assign weight_s1[0] = weight_new_r;
  assign weight_s1[1] = weight_hist_r[SHIFT_PAIRS-1];
  assign weight_s1[2] = weight_hist_r[HIST-1];

  // Tone products and powers
  for (genvar a = 0; a < N_ANT; a++) begin : g_ant
    ane_cmul #(
        .A_W   (BIN_W),
        .B_W   (BIN_W),
        .OUT_W (PROD_W),
        .SHIFT (0),
        .CONJ_B(1'b1)
    ) u_cross (
        .i_clk (i_clk),
        .i_a_re(y_prev_r[a].re),
        .i_a_im(y_prev_r[a].im),
        .i_b_re(y_r[0][a].re),
        .i_b_im(y_r[0][a].im),
        .o_p_re(pair_re[0][a]),
        .o_p_im(pair_im[0][a])
    );

    ane_cmul #(
        .A_W   (BIN_W),
        .B_W   (BIN_W),
        .OUT_W (PROD_W),
        .SHIFT (0),
        .CONJ_B(1'b1)
    ) u_inner (
        .i_clk (i_clk),
        .i_a_re(y_r[0][a].re),
        .i_a_im(y_r[0][a].im),
        .i_b_re(y_r[1][a].re),
        .i_b_im(y_r[1][a].im),
        .o_p_re(pair_re[1][a]),
        .o_p_im(pair_im[1][a])
    );

    // Power of each input tone: lane 0 the lower, lane 1 the upper
    for (genvar l = 0; l < N_LANES; l++) begin : g_lane
      always_ff @(posedge i_clk) begin
        square_re_r[l][a] <= unsigned'(PROD_W'(y_r[l][a].re * y_r[l][a].re));
        square_im_r[l][a] <= unsigned'(PROD_W'(y_r[l][a].im * y_r[l][a].im));
        power_r[l][a] <= (PROD_W + 1)'(square_re_r[l][a]) + (PROD_W + 1)'(square_im_r[l][a]);
      end
    end
  end

  // Sums over antennas, in two steps
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        half_re_r[l][h] <= HALF_W'(pair_re[l][2*h]) + HALF_W'(pair_re[l][2*h+1]);
        half_im_r[l][h] <= HALF_W'(pair_im[l][2*h]) + HALF_W'(pair_im[l][2*h+1]);
        half_power_r[l][h] <= HALF_W'(power_r[l][2*h]) + HALF_W'(power_r[l][2*h+1]);
      end
      pair_sum_re_r[l] <= TERM_W'(half_re_r[l][0]) + TERM_W'(half_re_r[l][1]);
      pair_sum_im_r[l] <= TERM_W'(half_im_r[l][0]) + TERM_W'(half_im_r[l][1]);
      power_sum_r[l]   <= TERM_W'(half_power_r[l][0]) + TERM_W'(half_power_r[l][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    first_s2_r <= first_r;
    first_s3_r <= first_s2_r;
    first_s4_r <= first_s3_r;
    first_s5_r <= first_s4_r;
    first_s6_r <= first_s5_r;
    first_s7_r <= first_s6_r;
    last_s2_r <= last_r;
    last_s3_r <= last_s2_r;
    last_s4_r <= last_s3_r;
    last_s5_r <= last_s4_r;
    last_s6_r <= last_s5_r;
    last_s7_r <= last_s6_r;
    occ_s2_r <= occ_r;
    occ_s3_r <= occ_s2_r;
    occ_s4_r <= occ_s3_r;
    occ_s5_r <= occ_s4_r;
    weight_s2_r <= weight_s1;
    weight_s3_r <= weight_s2_r;
    weight_s4_r <= weight_s3_r;
    weight_s5_r <= weight_s4_r;
  end

  // Signed terms, the two lanes summed, then accumulated
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < N_SHIFT; s++) begin
      for (int unsigned l = 0; l < N_LANES; l++) begin
        term_re_r[s][l] <= '0;
        term_im_r[s][l] <= '0;
        if (weight_s5_r[s][l].used) begin
          term_re_r[s][l] <= weight_s5_r[s][l].neg ? -TERM_W'(pair_sum_re_r[l]) : pair_sum_re_r[l];
          term_im_r[s][l] <= weight_s5_r[s][l].neg ? -TERM_W'(pair_sum_im_r[l]) : pair_sum_im_r[l];
        end
      end
      for (int unsigned l = 0; l < N_LANES; l++) begin
        term_power_r[s][l] <= occ_s5_r[s][l] ? power_sum_r[l] : '0;
      end
      lane_power_r[s] <= LANE_SUM_W'(term_power_r[s][0]) + LANE_SUM_W'(term_power_r[s][1]);
      lane_re_r[s] <= LANE_SUM_W'(term_re_r[s][0]) + LANE_SUM_W'(term_re_r[s][1]);
      lane_im_r[s] <= LANE_SUM_W'(term_im_r[s][0]) + LANE_SUM_W'(term_im_r[s][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s7_r) begin
      for (int unsigned s = 0; s < N_SHIFT; s++) begin
        if (first_s7_r) begin
          corr_re_r[s] <= ACC_W'(lane_re_r[s]);
          corr_im_r[s] <= ACC_W'(lane_im_r[s]);
          energy_r[s]  <= ACC_W'(lane_power_r[s]);
        end else begin
          corr_re_r[s] <= corr_re_r[s] + ACC_W'(lane_re_r[s]);
          corr_im_r[s] <= corr_im_r[s] + ACC_W'(lane_im_r[s]);
          energy_r[s]  <= energy_r[s] + ACC_W'(lane_power_r[s]);
        end
      end
    end
  end

  // |re| + |im| over two cycles. Each magnitude is the ones' complement plus
  // its sign as a carry-in, and the low half's carry (0 to 2) goes into the
  // high half a cycle later, so no stage holds more than a 26-bit add.
  always_comb begin
    for (int unsigned s = 0; s < N_SHIFT; s++) begin
      folded_re[s] = corr_re_r[s] ^ {ACC_W{corr_re_r[s][ACC_W-1]}};
      folded_im[s] = corr_im_r[s] ^ {ACC_W{corr_im_r[s][ACC_W-1]}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < N_SHIFT; s++) begin
      metric_low_r[s] <= (LOW_W + 2)'(folded_re[s][LOW_W-1:0])
          + (LOW_W + 2)'(folded_im[s][LOW_W-1:0]) + (LOW_W + 2)'(corr_re_r[s][ACC_W-1])
          + (LOW_W + 2)'(corr_im_r[s][ACC_W-1]);
      high_re_r[s] <= folded_re[s][ACC_W-1:LOW_W];
      high_im_r[s] <= folded_im[s][ACC_W-1:LOW_W];
      metric_r[s] <= {
        (HIGH_W + 1)'(high_re_r[s]) + (HIGH_W + 1)'(high_im_r[s])
            + (HIGH_W + 1)'(metric_low_r[s][LOW_W+1:LOW_W]),
        metric_low_r[s][LOW_W-1:0]
      };
    end
  end

  // Pick the shift, 0 on a tie
  always_comb begin
    best_shift = 2'sd0;
    best_re = corr_re_r[1];
    best_im = corr_im_r[1];
    best_energy = energy_r[1];
    if (metric_r[0] > metric_r[1] && metric_r[0] >= metric_r[2]) begin
      best_shift = -2'sd1;
      best_re = corr_re_r[0];
      best_im = corr_im_r[0];
      best_energy = energy_r[0];
    end else if (metric_r[2] > metric_r[1] && metric_r[2] > metric_r[0]) begin
      best_shift = 2'sd1;
      best_re = corr_re_r[2];
      best_im = corr_im_r[2];
      best_energy = energy_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (metric_valid_r) begin
      shift_r <= best_shift;
      best_re_r <= best_re;
      best_im_r <= best_im;
      best_energy_r <= best_energy;
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      first_r <= 1'b0;
      last_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      valid_s5_r <= 1'b0;
      valid_s6_r <= 1'b0;
      valid_s7_r <= 1'b0;
      acc_done_r <= 1'b0;
      magnitude_valid_r <= 1'b0;
      metric_valid_r <= 1'b0;
      decide_valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      first_r <= i_valid && i_first;
      last_r <= i_valid && i_last;
      valid_s2_r <= valid_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      valid_s5_r <= valid_s4_r;
      valid_s6_r <= valid_s5_r;
      valid_s7_r <= valid_s6_r;
      acc_done_r <= valid_s7_r && last_s7_r;
      magnitude_valid_r <= acc_done_r;
      metric_valid_r <= magnitude_valid_r;
      decide_valid_r <= metric_valid_r;
    end
  end

  // Ramp is the negated angle of sum H[k] H*[k+1]
  ane_chest_angle #(
      .IN_W(ACC_W)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(decide_valid_r),
      .i_re   (best_re_r),
      .i_im   (best_im_r),
      .i_bound({1'b0, best_energy_r}),
      .o_valid(angle_valid),
      .o_angle(angle),
      .o_mag  (coherent_mag),
      .o_bound(energy_norm)
  );

  // Smoothing stays on while 2^16 |C| >= (2^16 - thresh) E
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      ramp_r   <= '0;
      smooth_r <= 1'b0;
      o_shift  <= '0;
    end else begin
      done_r <= angle_valid;
      if (angle_valid) begin
        ramp_r <= -angle;
        smooth_r <= !i_smooth_off && ((38'(coherent_mag) << 16) >=
            38'(17'h10000 - 17'(i_smooth_thresh)) * 38'(energy_norm));
        o_shift <= shift_r;
      end
    end
  end

  assign o_done   = done_r;
  assign o_ramp   = ramp_r;
  assign o_smooth = smooth_r;

  // Assertions
`ifndef SYNTHESIS
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && done_r |=> !done_r)
  else $error("ane_chest_icfo: verdict longer than one cycle");
`endif

endmodule
