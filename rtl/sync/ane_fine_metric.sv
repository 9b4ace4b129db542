// Timing metrics of fine timing. Each antenna is correlated against the two
// turned LTF references, once per hypothesis, and the CORDIC magnitudes of the
// active antennas are summed for each reference. Both metrics leave with the
// label of the first sample of their correlation window, so the second one
// belongs to the label N/8 earlier. The primary metric also carries the
// correlation vectors it was formed from.
module ane_fine_metric
  import ane_pkg::*;
#(
    parameter int unsigned TAPS = FFT_N_MAX / 8,
    parameter int unsigned GROUPS = TAPS / 8,
    parameter int unsigned HYPS = 2,
    parameter int unsigned CORR_W = 20,
    parameter int unsigned METRIC_W = CORR_W + 3
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic  [ N_ANT-1:0]                             i_ant_mask,
    input  live_t                                          i_live,
    input  logic  [  TAPS-1:0]                             i_neg_re,
    input  logic  [  TAPS-1:0]                             i_neg_im,
    input  logic  [  TAPS-1:0]                             i_second_neg_re,
    input  logic  [  TAPS-1:0]                             i_second_neg_im,
    input  logic                                           i_alt_en,
    input  logic  [GROUPS-1:0][         1:0]               i_alt_rot,
    output logic                                           o_tap_valid,
    output logic  [SCNT_W-1:0]                             o_tap_label,
    output logic                                           o_valid,
    output logic  [  HYPS-1:0][METRIC_W-1:0]               o_metric,
    output logic  [  HYPS-1:0][METRIC_W-1:0]               o_metric2,
    output logic  [SCNT_W-1:0]                             o_label,
    output logic  [  HYPS-1:0][   N_ANT-1:0][2*CORR_W-1:0] o_vec
);

  localparam int unsigned CORR_LAT = 5;
  localparam int unsigned MAG_ITER = 12;
  localparam int unsigned MAG_LAT = MAG_ITER + 3;
  localparam int unsigned MAG_W = CORR_W + 1;
  localparam int unsigned VEC_W = N_ANT * 2 * CORR_W;
  localparam int unsigned REFS = 2;

  typedef logic [METRIC_W-1:0] metric_t;

  // Input register with antenna mask
  logic live_valid_r;
  logic [SCNT_W-1:0] label_r;
  ant12_t live_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
    end else begin
      live_valid_r <= i_live.valid;
    end
  end

  // A metric is labelled with the first sample of its correlation window
  always_ff @(posedge i_clk) begin
    label_r <= i_live.cnt - SCNT_W'(TAPS - 1);
    for (int unsigned a = 0; a < N_ANT; a++) begin
      live_s_r[a] <= i_ant_mask[a] ? i_live.s[a] : '0;
    end
  end

  assign o_tap_valid = live_valid_r;
  assign o_tap_label = label_r;

  // Correlation and magnitude per antenna, reference and hypothesis
  logic [N_ANT-1:0] corr_valid;
  logic [REFS-1:0][CORR_W-1:0] corr_re[N_ANT];
  logic [REFS-1:0][CORR_W-1:0] corr_im[N_ANT];
  logic [REFS-1:0][CORR_W-1:0] alt_re[N_ANT];
  logic [REFS-1:0][CORR_W-1:0] alt_im[N_ANT];
  logic [HYPS-1:0][N_ANT-1:0] mag_valid;
  logic [HYPS-1:0][N_ANT-1:0] second_mag_valid;
  logic [HYPS-1:0][N_ANT-1:0][2*CORR_W-1:0] corr;
  logic [HYPS-1:0][N_ANT-1:0][2*CORR_W-1:0] second_corr;
  logic [MAG_W-1:0] mag[HYPS][N_ANT];
  logic [MAG_W-1:0] second_mag[HYPS][N_ANT];
  wire signed [ANGLE_W-1:0] unused_angle[HYPS][N_ANT];
  wire signed [ANGLE_W-1:0] unused_second_angle[HYPS][N_ANT];

  for (genvar a = 0; a < N_ANT; a++) begin : g_ant
    ane_ltf_corr #(
        .TAPS  (TAPS),
        .GROUPS(GROUPS),
        .OUT_W (CORR_W),
        .REFS  (REFS)
    ) u_corr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (live_valid_r),
        .i_sample (live_s_r[a]),
        .i_neg_re ({i_second_neg_re, i_neg_re}),
        .i_neg_im ({i_second_neg_im, i_neg_im}),
        .i_alt_en (i_alt_en),
        .i_alt_rot(i_alt_rot),
        .o_valid  (corr_valid[a]),
        .o_corr_re(corr_re[a]),
        .o_corr_im(corr_im[a]),
        .o_alt_re (alt_re[a]),
        .o_alt_im (alt_im[a])
    );

    // Coarse hypothesis from the plain tails, the other one from the alt tails
    assign corr[0][a] = {corr_re[a][0], corr_im[a][0]};
    assign corr[1][a] = {alt_re[a][0], alt_im[a][0]};
    assign second_corr[0][a] = {corr_re[a][1], corr_im[a][1]};
    assign second_corr[1][a] = {alt_re[a][1], alt_im[a][1]};

    for (genvar h = 0; h < HYPS; h++) begin : g_hyp
      ane_cordic_vec #(
          .IN_W(CORR_W),
          .ITER(MAG_ITER)
      ) u_mag (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(corr_valid[a]),
          .i_x    (corr[h][a][2*CORR_W-1:CORR_W]),
          .i_y    (corr[h][a][CORR_W-1:0]),
          .o_valid(mag_valid[h][a]),
          .o_mag  (mag[h][a]),
          .o_angle(unused_angle[h][a])
      );

      ane_cordic_vec #(
          .IN_W(CORR_W),
          .ITER(MAG_ITER)
      ) u_second_mag (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(corr_valid[a]),
          .i_x    (second_corr[h][a][2*CORR_W-1:CORR_W]),
          .i_y    (second_corr[h][a][CORR_W-1:0]),
          .o_valid(second_mag_valid[h][a]),
          .o_mag  (second_mag[h][a]),
          .o_angle(unused_second_angle[h][a])
      );
    end
  end

  // Vectors and labels alongside the magnitudes
  logic [ VEC_W-1:0] corr_dly  [HYPS];
  logic [SCNT_W-1:0] label_dly;

  for (genvar h = 0; h < HYPS; h++) begin : g_vec_delay
    ane_delay #(
        .WIDTH(VEC_W),
        .DELAY(MAG_LAT)
    ) u_vec_delay (
        .i_clk(i_clk),
        .i_d  (VEC_W'(corr[h])),
        .o_q  (corr_dly[h])
    );
  end

  ane_delay #(
      .WIDTH(SCNT_W),
      .DELAY(CORR_LAT + MAG_LAT)
  ) u_label_delay (
      .i_clk(i_clk),
      .i_d  (label_r),
      .o_q  (label_dly)
  );

  // Metric sums
  metric_t metric_sum[HYPS];
  metric_t second_sum[HYPS];

  always_comb begin
    for (int unsigned h = 0; h < HYPS; h++) begin
      metric_sum[h] = '0;
      second_sum[h] = '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        metric_sum[h] = metric_sum[h] + METRIC_W'(mag[h][a]);
        second_sum[h] = second_sum[h] + METRIC_W'(second_mag[h][a]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= mag_valid[0][0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < HYPS; h++) begin
      o_metric[h] <= metric_sum[h];
      o_metric2[h] <= second_sum[h];
      o_vec[h] <= corr_dly[h];
    end
    o_label <= label_dly;
  end

  // Assertions
`ifndef SYNTHESIS
  a_antennas_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mag_valid == {HYPS * N_ANT{mag_valid[0][0]}} && second_mag_valid == mag_valid)
  else $error("ane_fine_metric: antenna or reference pipes out of step");
`endif

endmodule
