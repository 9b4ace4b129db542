// Noise variance from the LTF difference. Once the LTF estimates are known,
// we read both stored copies back pair by pair, turn Y2 back by the measured
// common phase and slope, and sum |Y1 - Y2|^2 over antennas and tones. The
// pass takes a pair of tones per cycle and ends long before MLTF4 needs the
// result. An abort ends it at once, with no result.
module ane_chest_noise
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_abort,
    input  bw_e                            i_bw,
    input  logic        [   ANT_CNT_W-1:0] i_n_act,
    input  logic signed [ICFO_SHIFT_W-1:0] i_shift,
    input  logic signed [     OMEGA_W-1:0] i_omega,
    input  logic signed [       EPS_W-1:0] i_eps,
    // Reads of the LTF1 and LTF2 stores
    output logic                           o_ltf1_rd_en,
    output logic signed [      TONE_W-1:0] o_ltf1_rd_tone,
    output logic                           o_ltf2_rd_en,
    output logic signed [      TONE_W-1:0] o_ltf2_rd_tone,
    input  ant16_pair_t                    i_ltf1,
    input  ant16_pair_t                    i_ltf2,
    output logic                           o_busy,
    output logic                           o_valid,
    output mfloat_t                        o_sigma2
);
  localparam int unsigned ROT_W = BIN_W + 1;
  localparam int unsigned DIFF_W = ROT_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W;
  localparam int unsigned N_SQUARES = N_LANES * N_ANT;
  localparam int unsigned TERM_W = SQUARE_W + 4;

  // Pair sequencer
  logic                           live_r;
  logic                           run_r;
  logic                           run_nxt;
  logic signed  [     TONE_W-1:0] tone_r;
  logic signed  [     TONE_W-1:0] tone_nxt;
  logic                           first_r;
  logic         [ TONE_MAX_W-1:0] k_max;
  logic         [            3:0] log2_n;
  logic                           last_pair;
  logic signed  [           31:0] base_r;
  logic signed  [           31:0] slope_r;
  logic                           read_valid_r;
  logic                           read_valid_rr;
  logic                           read_first_r;
  logic                           read_first_rr;
  logic                           read_last_r;
  logic                           read_last_rr;
  logic signed  [     TONE_W-1:0] read_tone_r;
  logic signed  [     TONE_W-1:0] read_tone_rr;
  logic signed  [      ROT_W-1:0] y2_re           [      N_LANES] [N_ANT];
  logic signed  [      ROT_W-1:0] y2_im           [      N_LANES] [N_ANT];
  logic                           rot_valid;
  logic                           rot_first;
  logic                           rot_last;
  logic signed  [     TONE_W-1:0] rot_tone_unused;
  logic signed  [      ROT_W-1:0] rot_re          [      N_LANES] [N_ANT];
  logic signed  [      ROT_W-1:0] rot_im          [      N_LANES] [N_ANT];
  logic signed  [     TONE_W-1:0] ltf1_tone;
  logic                           ltf1_rd_pending;
  logic signed  [     TONE_W-1:0] ltf1_rd_tone;

  // Sums
  logic         [            5:0] sum_valid_r;
  logic         [            5:0] sum_first_r;
  logic         [            5:0] sum_last_r;
  logic signed  [     DIFF_W-1:0] diff_re_r       [    N_SQUARES];
  logic signed  [     DIFF_W-1:0] diff_im_r       [    N_SQUARES];
  logic         [   SQUARE_W-1:0] square_re_r     [    N_SQUARES];
  logic         [   SQUARE_W-1:0] square_im_r     [    N_SQUARES];
  logic         [     SQUARE_W:0] power_r         [    N_SQUARES];
  logic         [   SQUARE_W+1:0] sum2_r          [N_SQUARES / 2];
  logic         [   SQUARE_W+2:0] sum4_r          [N_SQUARES / 4];
  logic         [     TERM_W-1:0] term_r;
  logic         [NOISE_ACC_W-1:0] acc_r;
  logic                           acc_done_r;
  noise_scale_t                   scale;
  logic                           sigma2_valid;

  assign k_max = tone_max(i_bw);
  assign log2_n = fft_log2(i_bw);
  assign last_pair = tone_r == signed'(TONE_W'(k_max - 11'd1));

  // Pairs from (-k_max, -k_max + 1) up to (-3, -2), then (2, 3) up to
  // (k_max - 1, k_max)
  always_comb begin
    run_nxt  = run_r;
    tone_nxt = tone_r;
    if (i_abort) begin
      run_nxt = 1'b0;
    end else if (i_start) begin
      run_nxt  = 1'b1;
      tone_nxt = -signed'(TONE_W'(k_max));
    end else if (run_r) begin
      run_nxt  = !last_pair;
      tone_nxt = (tone_r == -TONE_W'(3)) ? TONE_W'(2) : tone_r + TONE_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      tone_r <= '0;
      first_r <= 1'b0;
      read_valid_r <= 1'b0;
      read_valid_rr <= 1'b0;
    end else begin
      run_r <= run_nxt;
      tone_r <= tone_nxt;
      first_r <= i_start;
      read_valid_r <= run_r;
      read_valid_rr <= read_valid_r;
    end
  end

  // Pass of a live PPDU. Once it is cleared, the LTF1 reads and the result
  // still in flight are dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else if (i_abort) begin
      live_r <= 1'b0;
    end else if (i_start) begin
      live_r <= 1'b1;
    end
  end

  // Y2 is read now and Y1 one rotation later, so that they meet
  assign o_ltf2_rd_en = run_r;
  assign o_ltf2_rd_tone = tone_r;
  assign ltf1_tone = tone_r + (TONE_W'(i_shift) <<< 4);

  ane_delay #(
      .WIDTH(TONE_W + 1),
      .DELAY(DEROT_LATENCY)
  ) u_ltf1_read_delay (
      .i_clk(i_clk),
      .i_d  ({run_r, ltf1_tone}),
      .o_q  ({ltf1_rd_pending, ltf1_rd_tone})
  );

  assign o_ltf1_rd_en   = ltf1_rd_pending && live_r;
  assign o_ltf1_rd_tone = ltf1_rd_tone;

  // Phase between the copies: omega N and eps N per tone
  always_ff @(posedge i_clk) begin
    base_r <= i_omega <<< log2_n;
    slope_r <= 32'(i_eps) <<< (log2_n - 4'd8);
    read_first_r <= first_r;
    read_last_r <= run_r && last_pair;
    read_tone_r <= tone_r;
    read_first_rr <= read_first_r;
    read_last_rr <= read_last_r;
    read_tone_rr <= read_tone_r;
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar a = 0; a < N_ANT; a++) begin : g_y2
      assign y2_re[l][a] = ROT_W'(i_ltf2[l][a].re);
      assign y2_im[l][a] = ROT_W'(i_ltf2[l][a].im);
    end
  end

  ane_chest_derot #(
      .W(ROT_W)
  ) u_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_rr),
      .i_first(read_first_rr),
      .i_last (read_last_rr),
      .i_tone (read_tone_rr),
      .i_re   (y2_re),
      .i_im   (y2_im),
      .i_base (base_r),
      .i_slope(slope_r),
      .o_valid(rot_valid),
      .o_first(rot_first),
      .o_last (rot_last),
      .o_tone (rot_tone_unused),
      .o_re   (rot_re),
      .o_im   (rot_im)
  );

  // |Y1 - Y2|^2 over both tones and all antennas: difference, squares, then
  // a tree of one add per stage
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        diff_re_r[l*N_ANT+a] <= DIFF_W'(i_ltf1[l][a].re) - DIFF_W'(rot_re[l][a]);
        diff_im_r[l*N_ANT+a] <= DIFF_W'(i_ltf1[l][a].im) - DIFF_W'(rot_im[l][a]);
      end
    end
    for (int unsigned i = 0; i < N_SQUARES; i++) begin
      square_re_r[i] <= unsigned'(SQUARE_W'(diff_re_r[i] * diff_re_r[i]));
      square_im_r[i] <= unsigned'(SQUARE_W'(diff_im_r[i] * diff_im_r[i]));
      power_r[i] <= (SQUARE_W + 1)'(square_re_r[i]) + (SQUARE_W + 1)'(square_im_r[i]);
    end
    for (int unsigned i = 0; i < N_SQUARES / 2; i++) begin
      sum2_r[i] <= (SQUARE_W + 2)'(power_r[2*i]) + (SQUARE_W + 2)'(power_r[2*i+1]);
    end
    for (int unsigned i = 0; i < N_SQUARES / 4; i++) begin
      sum4_r[i] <= (SQUARE_W + 3)'(sum2_r[2*i]) + (SQUARE_W + 3)'(sum2_r[2*i+1]);
    end
    term_r <= TERM_W'(sum4_r[0]) + TERM_W'(sum4_r[1]);
  end

  always_ff @(posedge i_clk) begin
    sum_first_r <= {sum_first_r[4:0], rot_first};
    sum_last_r  <= {sum_last_r[4:0], rot_last};
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r[5]) begin
      acc_r <= (sum_first_r[5] ? '0 : acc_r) + NOISE_ACC_W'(term_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= '0;
      acc_done_r  <= 1'b0;
    end else begin
      sum_valid_r <= {sum_valid_r[4:0], rot_valid};
      acc_done_r  <= sum_valid_r[5] && sum_last_r[5];
    end
  end

  assign scale = ltf_noise_scale(i_bw, i_n_act);

  ane_chest_mfloat #(
      .IN_W(NOISE_ACC_W)
  ) u_sigma2 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (acc_done_r),
      .i_sum      (acc_r),
      .i_scale_man(scale.man),
      .i_scale_exp(scale.exp),
      .o_valid    (sigma2_valid),
      .o_value    (o_sigma2)
  );

  assign o_valid = sigma2_valid && live_r;

  // o_busy covers the LTF2 reads only. The LTF1 reads go on for
  // DEROT_LATENCY cycles after it falls, so a caller that guards store 0 must
  // watch o_ltf1_rd_en as well.
  assign o_busy  = run_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r && !ltf1_rd_pending)
  else $error("ane_chest_noise: start while the previous pass still reads");

  a_abort_ends_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_abort |=> !o_ltf1_rd_en && !o_ltf2_rd_en && !o_valid)
  else $error("ane_chest_noise: the pass goes on after an abort");
`endif

endmodule
