// Noise variance from the LTF difference. Once the LTF estimates are known,
// we read both stored copies back tone by tone, turn Y2 back by the measured
// common phase and slope, and sum |Y1 - Y2|^2 over antennas and tones. The
// pass takes one tone per cycle and ends long before MLTF4 needs the result.
module ane_chest_noise
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  bw_e                        i_bw,
    input  logic        [         2:0] i_n_act,
    input  logic signed [         1:0] i_shift,
    input  logic signed [        31:0] i_omega,
    input  logic signed [        23:0] i_eps,
    // Reads of the LTF1 and LTF2 stores
    output logic                       o_ltf1_rd_en,
    output logic        [STORE_AW-1:0] o_ltf1_rd_addr,
    output logic                       o_ltf2_rd_en,
    output logic        [STORE_AW-1:0] o_ltf2_rd_addr,
    input  ant16_t                     i_ltf1,
    input  ant16_t                     i_ltf2,
    output logic                       o_busy,
    output logic                       o_valid,
    output mfloat_t                    o_sigma2
);
  localparam int unsigned ROT_W = BIN_W + 1;
  localparam int unsigned DIFF_W = ROT_W + 1;
  localparam int unsigned SQUARE_W = 2 * DIFF_W;
  localparam int unsigned TERM_W = SQUARE_W + 3;
  localparam int unsigned ROT_LATENCY = ROT_ITER + 5;

  // Tone sequencer
  logic                           run_r;
  logic                           run_nxt;
  logic signed  [     TONE_W-1:0] tone_r;
  logic signed  [     TONE_W-1:0] tone_nxt;
  logic         [   STORE_AW-1:0] index_r;
  logic                           first_r;
  logic         [           10:0] k_max;
  logic         [            3:0] log2_n;
  logic                           last_tone;
  logic signed  [           31:0] base_r;
  logic signed  [           31:0] slope_r;
  logic                           read_valid_r;
  logic                           read_first_r;
  logic                           read_last_r;
  logic signed  [     TONE_W-1:0] read_tone_r;
  logic signed  [      ROT_W-1:0] y2_re           [N_ANT];
  logic signed  [      ROT_W-1:0] y2_im           [N_ANT];
  logic                           rot_valid;
  logic                           rot_first;
  logic                           rot_last;
  logic signed  [     TONE_W-1:0] rot_tone_unused;
  logic signed  [      ROT_W-1:0] rot_re          [N_ANT];
  logic signed  [      ROT_W-1:0] rot_im          [N_ANT];
  logic         [   STORE_AW-1:0] ltf1_addr;

  // Sums
  logic                           diff_valid_r;
  logic                           diff_first_r;
  logic                           diff_last_r;
  logic         [   SQUARE_W-1:0] square_r        [N_ANT];
  logic                           term_valid_r;
  logic                           term_first_r;
  logic                           term_last_r;
  logic         [     TERM_W-1:0] term_r;
  logic         [NOISE_ACC_W-1:0] acc_r;
  logic                           acc_done_r;
  noise_scale_t                   scale;

  assign k_max = tone_max(i_bw);
  assign log2_n = fft_log2(i_bw);
  assign last_tone = tone_r == signed'(TONE_W'(k_max));

  always_comb begin
    run_nxt  = run_r;
    tone_nxt = tone_r;
    if (i_start) begin
      run_nxt  = 1'b1;
      tone_nxt = -signed'(TONE_W'(k_max));
    end else if (run_r) begin
      run_nxt  = !last_tone;
      tone_nxt = (tone_r == -TONE_W'(2)) ? TONE_W'(2) : tone_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      tone_r <= '0;
      index_r <= '0;
      first_r <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      run_r <= run_nxt;
      tone_r <= tone_nxt;
      index_r <= i_start ? '0 : index_r + STORE_AW'(run_r);
      first_r <= i_start;
      read_valid_r <= run_r;
    end
  end

  // Y2 is read now and Y1 one rotation later, so that they meet
  assign o_ltf2_rd_en = run_r;
  assign o_ltf2_rd_addr = index_r;
  assign ltf1_addr = STORE_AW'(tone_r + (TONE_W'(i_shift) <<< 4) + signed'(TONE_W'(k_max)) +
                               signed'(TONE_W'(ICFO_TONES)));

  ane_delay #(
      .WIDTH(STORE_AW + 1),
      .DELAY(ROT_LATENCY)
  ) u_ltf1_read_delay (
      .i_clk(i_clk),
      .i_d  ({run_r, ltf1_addr}),
      .o_q  ({o_ltf1_rd_en, o_ltf1_rd_addr})
  );

  // Phase between the copies: omega N and eps N per tone
  always_ff @(posedge i_clk) begin
    base_r <= i_omega <<< log2_n;
    slope_r <= 32'(i_eps) <<< (log2_n - 4'd8);
    read_first_r <= first_r;
    read_last_r <= run_r && last_tone;
    read_tone_r <= tone_r;
  end

  for (genvar a = 0; a < N_ANT; a++) begin : g_y2
    assign y2_re[a] = ROT_W'(i_ltf2[a].re);
    assign y2_im[a] = ROT_W'(i_ltf2[a].im);
  end

  ane_chest_derot #(
      .W(ROT_W)
  ) u_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .i_first(read_first_r),
      .i_last (read_last_r),
      .i_tone (read_tone_r),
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

  // |Y1 - Y2|^2 summed over antennas
  always_ff @(posedge i_clk) begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      logic signed [DIFF_W-1:0] diff_re;
      logic signed [DIFF_W-1:0] diff_im;
      diff_re = DIFF_W'(i_ltf1[a].re) - DIFF_W'(rot_re[a]);
      diff_im = DIFF_W'(i_ltf1[a].im) - DIFF_W'(rot_im[a]);
      square_r[a] <= unsigned'(SQUARE_W'(diff_re * diff_re)) +
          unsigned'(SQUARE_W'(diff_im * diff_im));
    end
    diff_first_r <= rot_first;
    diff_last_r <= rot_last;
    term_r <= TERM_W'(square_r[0]) + TERM_W'(square_r[1]) + TERM_W'(square_r[2]) +
        TERM_W'(square_r[3]);
    term_first_r <= diff_first_r;
    term_last_r <= diff_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      acc_r <= (term_first_r ? '0 : acc_r) + NOISE_ACC_W'(term_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      term_valid_r <= 1'b0;
      acc_done_r   <= 1'b0;
    end else begin
      diff_valid_r <= rot_valid;
      term_valid_r <= diff_valid_r;
      acc_done_r   <= term_valid_r && term_last_r;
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
      .o_valid    (o_valid),
      .o_value    (o_sigma2)
  );

  assign o_busy = run_r;

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);

endmodule
