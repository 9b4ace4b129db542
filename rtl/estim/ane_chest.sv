// Channel estimator, two adjacent tones per cycle. LTF1 is stored and
// checked for an integer CFO of -16, 0 or +16 tones, which also yields the
// delay ramp and the smoothing decision. While LTF2 streams in, the header
// pass averages the two copies and the residual CFO and sampling-offset slope
// are summed, and a second pass over both stored copies then gives the noise
// variance. MLTF1 to MLTF4, and later the symbols of each midamble, are
// derotated by the predicted phase and slope, and the MIMO and midamble
// passes despread them while the last symbol of the group streams in.
module ane_chest
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  carrier_t                          i_carrier,
    input  train_t                            i_train,
    input  ctx_table_t                        i_ctx,
    input  logic        [SMOOTH_THRESH_W-1:0] i_smooth_thresh,
    input  logic                              i_smooth_off,
    output icfo_t                             o_icfo,
    output hrec_lanes_t                       o_hrec,
    output prior_t                            o_prior
);
  localparam int unsigned HDR_W = BIN_W + 2;

  // Input stage
  logic                           ctx_valid;
  logic        [      PPDU_W-1:0] ctx_ppdu;
  logic                           ctx_aborted;
  logic                           in_ok;
  logic                           valid_r;
  logic                           first_r;
  logic                           last_r;
  logic signed [      TONE_W-1:0] tone_r;
  kind_e                          kind_r;
  logic        [      PPDU_W-1:0] ppdu_r;
  logic        [    OFFSET_W-1:0] offset_r;
  logic        [   MID_IDX_W-1:0] in_symbol;
  logic        [   MID_IDX_W-1:0] in_last_symbol;
  logic        [   MID_IDX_W-1:0] symbol_r;
  logic        [   MID_IDX_W-1:0] last_symbol_r;
  ant16_pair_t                    y_r;
  logic        [   ANT_CNT_W-1:0] n_act;
  logic        [  TONE_MAX_W-1:0] k_max;
  logic                           ltf1_valid;
  logic                           ltf2_valid;
  logic                           mltf_valid;
  logic                           mid_valid;
  logic                           cover_valid;
  logic                           despread_first;

  // LTF1
  logic                           icfo_done;
  logic signed [ICFO_SHIFT_W-1:0] icfo_shift;
  logic signed [     ANGLE_W-1:0] icfo_ramp;
  logic                           icfo_smooth;
  logic        [      PPDU_W-1:0] ltf1_ppdu_r;
  logic signed [ICFO_SHIFT_W-1:0] shift_r;
  logic signed [     ANGLE_W-1:0] ramp_r;
  logic                           smooth_r;
  icfo_t                          icfo_r;

  // LTF2
  logic signed [      TONE_W-1:0] ltf2_ltf1_tone;
  logic                           noise_ltf1_rd_en;
  logic signed [      TONE_W-1:0] noise_ltf1_rd_tone;
  logic                           noise_ltf2_rd_en;
  logic signed [      TONE_W-1:0] noise_ltf2_rd_tone;
  logic                           noise_busy;
  logic                           noise_valid;
  mfloat_t                        noise_sigma2;
  mfloat_t                        sigma2_r;
  logic                           sigma2_ready_r;
  logic                           ltf2_s1_r;
  logic                           first_s1_r;
  logic                           last_s1_r;
  logic signed [      TONE_W-1:0] tone_s1_r;
  ant16_pair_t                    y2_s1_r;
  logic                           ltf2_s2_r;
  logic                           first_s2_r;
  logic                           last_s2_r;
  logic signed [      TONE_W-1:0] tone_s2_r;
  ant16_pair_t                    y2_s2_r;
  logic                           ltf2_s3_r;
  logic                           first_s3_r;
  logic                           last_s3_r;
  logic signed [      TONE_W-1:0] tone_s3_r;
  ant16_pair_t                    y1_s3_r;
  ant16_pair_t                    y2_s3_r;
  logic        [             2:0] lseq_occ_unused;
  logic        [             2:0] lseq_neg;
  logic                           hsum_valid_r;
  logic                           hsum_first_r;
  logic                           hsum_last_r;
  logic signed [      TONE_W-1:0] hsum_tone_r;
  logic signed [       HDR_W-1:0] hsum_re_r          [N_LANES] [N_ANT];
  logic signed [       HDR_W-1:0] hsum_im_r          [N_LANES] [N_ANT];
  logic                           hrot_valid;
  logic                           hrot_first;
  logic                           hrot_last;
  logic signed [      TONE_W-1:0] hrot_tone;
  logic signed [       HDR_W-1:0] hrot_re            [N_LANES] [N_ANT];
  logic signed [       HDR_W-1:0] hrot_im            [N_LANES] [N_ANT];
  logic                           hdr_valid;
  logic                           hdr_first;
  logic                           hdr_last;
  logic signed [      TONE_W-1:0] hdr_tone;
  logic signed [       BIN_W-1:0] hdr_re             [N_LANES] [N_ANT];
  logic signed [       BIN_W-1:0] hdr_im             [N_LANES] [N_ANT];
  hrow_t       [       N_ANT-1:0] hdr_h              [N_LANES];
  logic        [      PPDU_W-1:0] ltf2_ppdu_r;
  logic                           ltf2_live_r;
  logic                           prior_ready_r;
  logic                           prior_done;
  logic signed [     ANGLE_W-1:0] prior_phase0;
  logic signed [     OMEGA_W-1:0] prior_omega;
  logic signed [     ANGLE_W-1:0] prior_ramp;
  logic signed [       EPS_W-1:0] prior_eps;
  prior_t                         prior_r;

  // MLTF and MID
  logic        [     N_STORE-1:0] store_wr_en;
  logic signed [      TONE_W-1:0] store_wr_tone;
  ant16_pair_t                    store_wr_data;
  logic                           store_rd_en;
  logic signed [      TONE_W-1:0] store_rd_tone;
  ant16_pair_t                    store_rd_data      [N_STORE];
  logic        [             1:0] n_ss_m1_r;
  logic        [      PPDU_W-1:0] pass_ppdu_r;
  pass_e                          pass_r;
  logic        [      PPDU_W-1:0] cover_ppdu_r;
  logic                           cover_live_r;
  logic                           mimo_valid;
  logic                           mimo_first;
  logic                           mimo_last;
  logic signed [      TONE_W-1:0] mimo_tone;
  hrow_t       [       N_ANT-1:0] mimo_h             [N_LANES];
  logic                           hrec_valid_r;
  hrec_lanes_t                    hrec_r;

  // Store 0 holds LTF1, then MLTF1 once LTF2 has been read
  logic                           ram0_wr_en;
  logic signed [      TONE_W-1:0] ram0_wr_tone;
  ant16_pair_t                    ram0_wr_data;
  logic                           ram0_rd_en;
  logic signed [      TONE_W-1:0] ram0_rd_tone;

  assign k_max = tone_max(i_carrier.bw);
  assign n_act = unsigned'(3'($countones(i_carrier.ant_mask)));

  // Context gate
  assign ctx_valid = i_ctx[i_train.tag.ppdu[0]].valid;
  assign ctx_ppdu = i_ctx[i_train.tag.ppdu[0]].ppdu;
  assign ctx_aborted = i_ctx[i_train.tag.ppdu[0]].aborted;
  assign in_ok = i_train.valid && ctx_valid && (ctx_ppdu == i_train.tag.ppdu) && !ctx_aborted;

  // Place of an MLTF or MID symbol in its group, and the group's last symbol
  always_comb begin
    if (i_train.tag.kind == KIND_MID) begin
      in_symbol = i_train.tag.mid;
      in_last_symbol = MID_IDX_W'(n_mid(i_ctx[i_train.tag.ppdu[0]].hdr.n_ss_m1) - 3'd1);
    end else begin
      in_symbol = MID_IDX_W'(4'(i_train.tag.kind) - 4'(KIND_MLTF1));
      in_last_symbol = MID_IDX_W'(N_MLTF - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= in_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= i_train.first;
    last_r <= i_train.last;
    tone_r <= i_train.tone;
    kind_r <= i_train.tag.kind;
    ppdu_r <= i_train.tag.ppdu;
    offset_r <= i_train.tag.offset;
    symbol_r <= in_symbol;
    last_symbol_r <= in_last_symbol;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        y_r[l][a] <= i_carrier.ant_mask[a] ? i_train.y[l][a] : '0;
      end
    end
  end

  assign ltf1_valid = valid_r && (kind_r == KIND_LTF1);
  assign ltf2_valid = valid_r && (kind_r == KIND_LTF2);
  assign mltf_valid = valid_r && (kind_r inside {KIND_MLTF1, KIND_MLTF2, KIND_MLTF3, KIND_MLTF4});
  assign mid_valid = valid_r && (kind_r == KIND_MID);
  assign cover_valid = mltf_valid || mid_valid;
  assign despread_first = cover_valid && first_r && (symbol_r == last_symbol_r);

  // LTF1: integer CFO, ramp and smoothing decision
  ane_chest_icfo u_icfo (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (ltf1_valid),
      .i_first        (first_r),
      .i_last         (last_r),
      .i_tone         (tone_r),
      .i_y            (y_r),
      .i_k_max        (k_max),
      .i_smooth_thresh(i_smooth_thresh),
      .i_smooth_off   (i_smooth_off),
      .o_done         (icfo_done),
      .o_shift        (icfo_shift),
      .o_ramp         (icfo_ramp),
      .o_smooth       (icfo_smooth)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ltf1_ppdu_r <= '0;
      shift_r <= '0;
      ramp_r <= '0;
      smooth_r <= 1'b0;
      icfo_r <= '0;
    end else begin
      icfo_r.valid <= icfo_done;
      if (ltf1_valid && first_r) begin
        ltf1_ppdu_r <= ppdu_r;
      end
      if (icfo_done) begin
        shift_r <= icfo_shift;
        ramp_r <= icfo_ramp;
        smooth_r <= icfo_smooth;
        icfo_r.ppdu <= ltf1_ppdu_r;
        icfo_r.shift <= icfo_shift;
      end
    end
  end

  // LTF2: LTF1 is read back at the same tones plus the integer shift
  assign ltf2_ltf1_tone = tone_r + (TONE_W'(shift_r) <<< 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ltf2_s1_r   <= 1'b0;
      ltf2_s2_r   <= 1'b0;
      ltf2_s3_r   <= 1'b0;
      ltf2_ppdu_r <= '0;
    end else begin
      ltf2_s1_r <= ltf2_valid;
      ltf2_s2_r <= ltf2_s1_r;
      ltf2_s3_r <= ltf2_s2_r;
      if (ltf2_valid && first_r) begin
        ltf2_ppdu_r <= ppdu_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_s1_r <= first_r;
    last_s1_r <= last_r;
    tone_s1_r <= tone_r;
    y2_s1_r <= y_r;
  end

  // LTF2 waits two cycles for its LTF1 copy, which then gets a register of
  // its own ahead of the products and sums
  always_ff @(posedge i_clk) begin
    first_s2_r <= first_s1_r;
    last_s2_r <= last_s1_r;
    tone_s2_r <= tone_s1_r;
    y2_s2_r <= y2_s1_r;
    first_s3_r <= first_s2_r;
    last_s3_r <= last_s2_r;
    tone_s3_r <= tone_s2_r;
    y1_s3_r <= store_rd_data[0];
    y2_s3_r <= y2_s2_r;
  end

  ane_chest_lseq u_lseq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ltf2_s3_r),
      .i_first(first_s3_r),
      .i_tone (tone_s3_r),
      .i_k_max(k_max),
      .o_occ  (lseq_occ_unused),
      .o_neg  (lseq_neg)
  );

  ane_chest_ltf u_ltf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (ltf2_s3_r),
      .i_first (first_s3_r),
      .i_last  (last_s3_r),
      .i_tone  (tone_s3_r),
      .i_y1    (y1_s3_r),
      .i_y2    (y2_s3_r),
      .i_bw    (i_carrier.bw),
      .i_ramp  (ramp_r),
      .o_done  (prior_done),
      .o_phase0(prior_phase0),
      .o_omega (prior_omega),
      .o_ramp  (prior_ramp),
      .o_eps   (prior_eps)
  );

  // An abort of the PPDU whose LTF2 was taken last, seen in its context
  // entry, ends the noise pass and drops the header pass's held last pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ltf2_live_r <= 1'b0;
    end else begin
      ltf2_live_r <= i_ctx[ltf2_ppdu_r[0]].valid && (i_ctx[ltf2_ppdu_r[0]].ppdu == ltf2_ppdu_r) &&
          !i_ctx[ltf2_ppdu_r[0]].aborted;
    end
  end

  // Noise pass over both stored copies
  ane_chest_noise u_noise (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (prior_done),
      .i_abort       (!ltf2_live_r),
      .i_bw          (i_carrier.bw),
      .i_n_act       (n_act),
      .i_shift       (shift_r),
      .i_omega       (prior_omega),
      .i_eps         (prior_eps),
      .o_ltf1_rd_en  (noise_ltf1_rd_en),
      .o_ltf1_rd_tone(noise_ltf1_rd_tone),
      .o_ltf2_rd_en  (noise_ltf2_rd_en),
      .o_ltf2_rd_tone(noise_ltf2_rd_tone),
      .i_ltf1        (store_rd_data[0]),
      .i_ltf2        (store_rd_data[1]),
      .o_busy        (noise_busy),
      .o_valid       (noise_valid),
      .o_sigma2      (noise_sigma2)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma2_ready_r <= 1'b0;
      sigma2_r <= '0;
    end else if (ltf2_valid && first_r) begin
      sigma2_ready_r <= 1'b0;
    end else if (noise_valid) begin
      sigma2_ready_r <= 1'b1;
      sigma2_r <= noise_sigma2;
    end
  end

  // Header pass, 2 H = (Y1 + Y2) L with the ramp taken off
  always_ff @(posedge i_clk) begin
    hsum_first_r <= first_s3_r;
    hsum_last_r  <= last_s3_r;
    hsum_tone_r  <= tone_s3_r;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        logic signed [HDR_W-1:0] sum_re;
        logic signed [HDR_W-1:0] sum_im;
        sum_re = HDR_W'(y1_s3_r[l][a].re) + HDR_W'(y2_s3_r[l][a].re);
        sum_im = HDR_W'(y1_s3_r[l][a].im) + HDR_W'(y2_s3_r[l][a].im);
        hsum_re_r[l][a] <= lseq_neg[l] ? -sum_re : sum_re;
        hsum_im_r[l][a] <= lseq_neg[l] ? -sum_im : sum_im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hsum_valid_r <= 1'b0;
    end else begin
      hsum_valid_r <= ltf2_s3_r;
    end
  end

  ane_chest_derot #(
      .W(HDR_W)
  ) u_hdr_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hsum_valid_r),
      .i_first(hsum_first_r),
      .i_last (hsum_last_r),
      .i_tone (hsum_tone_r),
      .i_re   (hsum_re_r),
      .i_im   (hsum_im_r),
      .i_base ('0),
      .i_slope(32'(ramp_r) <<< 16),
      .o_valid(hrot_valid),
      .o_first(hrot_first),
      .o_last (hrot_last),
      .o_tone (hrot_tone),
      .o_re   (hrot_re),
      .o_im   (hrot_im)
  );

  ane_chest_smooth #(
      .N_CH (N_ANT),
      .IN_W (HDR_W),
      .FRAC (1),
      .OUT_W(BIN_W)
  ) u_hdr_smooth (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (hrot_valid),
      .i_first (hrot_first),
      .i_last  (hrot_last),
      .i_tone  (hrot_tone),
      .i_re    (hrot_re),
      .i_im    (hrot_im),
      .i_enable(smooth_r),
      .i_k_max (k_max),
      .o_valid (hdr_valid),
      .o_first (hdr_first),
      .o_last  (hdr_last),
      .o_tone  (hdr_tone),
      .o_re    (hdr_re),
      .o_im    (hdr_im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_ready_r <= 1'b0;
    end else if (ltf2_valid && first_r) begin
      prior_ready_r <= 1'b0;
    end else begin
      prior_ready_r <= prior_ready_r || prior_done;
    end
  end

  // MLTF and MID: the pass takes its stream count at the first pair of the
  // group's last symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_ss_m1_r <= '0;
      pass_ppdu_r <= '0;
      pass_r <= PASS_MIMO;
    end else if (despread_first) begin
      n_ss_m1_r <= i_ctx[ppdu_r[0]].hdr.n_ss_m1;
      pass_ppdu_r <= ppdu_r;
      pass_r <= mid_valid ? PASS_MID : PASS_MIMO;
    end
  end

  // An abort of the PPDU whose MLTF or MID was taken last, seen in its
  // context entry, stops the pass's store writes, reads and records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_ppdu_r <= '0;
      cover_live_r <= 1'b0;
    end else begin
      if (cover_valid) begin
        cover_ppdu_r <= ppdu_r;
      end
      cover_live_r <= i_ctx[cover_ppdu_r[0]].valid &&
          (i_ctx[cover_ppdu_r[0]].ppdu == cover_ppdu_r) && !i_ctx[cover_ppdu_r[0]].aborted;
    end
  end

  ane_chest_mimo u_mimo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (cover_valid),
      .i_first      (first_r),
      .i_last       (last_r),
      .i_tone       (tone_r),
      .i_symbol     (symbol_r),
      .i_last_symbol(last_symbol_r),
      .i_offset     (offset_r),
      .i_y          (y_r),
      .i_bw         (i_carrier.bw),
      .i_omega      (prior_omega),
      .i_eps        (prior_eps),
      .i_ramp       (ramp_r),
      .i_smooth     (smooth_r),
      .i_n_ss_m1    (n_ss_m1_r),
      .i_live       (cover_live_r),
      .o_wr_en      (store_wr_en),
      .o_wr_tone    (store_wr_tone),
      .o_wr_data    (store_wr_data),
      .o_rd_en      (store_rd_en),
      .o_rd_tone    (store_rd_tone),
      .i_rd_data    (store_rd_data),
      .o_valid      (mimo_valid),
      .o_first      (mimo_first),
      .o_last       (mimo_last),
      .o_tone       (mimo_tone),
      .o_h          (mimo_h)
  );

  // Training stores
  assign ram0_wr_en = ltf1_valid || store_wr_en[0];
  assign ram0_wr_tone = ltf1_valid ? tone_r : store_wr_tone;
  assign ram0_wr_data = ltf1_valid ? y_r : store_wr_data;
  assign ram0_rd_en = ltf2_valid || noise_ltf1_rd_en || store_rd_en;
  assign ram0_rd_tone = ltf2_valid ? ltf2_ltf1_tone : noise_ltf1_rd_en ? noise_ltf1_rd_tone :
      store_rd_tone;

  ane_chest_store u_store0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (ram0_wr_en),
      .i_wr_tone(ram0_wr_tone),
      .i_wr_data(ram0_wr_data),
      .i_rd_en  (ram0_rd_en),
      .i_rd_tone(ram0_rd_tone),
      .o_rd_data(store_rd_data[0])
  );

  // Store 1 holds LTF2 for the noise pass, then MLTF2
  ane_chest_store u_store1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (ltf2_valid || store_wr_en[1]),
      .i_wr_tone(ltf2_valid ? tone_r : store_wr_tone),
      .i_wr_data(ltf2_valid ? y_r : store_wr_data),
      .i_rd_en  (noise_ltf2_rd_en || store_rd_en),
      .i_rd_tone(noise_ltf2_rd_en ? noise_ltf2_rd_tone : store_rd_tone),
      .o_rd_data(store_rd_data[1])
  );

  ane_chest_store u_store2 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (store_wr_en[2]),
      .i_wr_tone(store_wr_tone),
      .i_wr_data(store_wr_data),
      .i_rd_en  (store_rd_en),
      .i_rd_tone(store_rd_tone),
      .o_rd_data(store_rd_data[2])
  );

  // The header pass's last pair carries sigma^2, so it waits for the noise
  // pass. The HDR read waits for the whole pass, and the noise pass ends well
  // before the HDR symbol is buffered. An aborted PPDU's held pair is dropped,
  // because its noise pass never ends.
  logic                     held_r;
  logic                     held_first_r;
  logic signed [TONE_W-1:0] held_tone_r;
  hrow_t       [ N_ANT-1:0] held_h_r     [N_LANES];
  logic                     release_held;
  logic                     out_hdr;
  logic                     out_first;
  logic                     out_last;
  logic signed [TONE_W-1:0] out_tone;
  hrow_t       [ N_ANT-1:0] out_h        [N_LANES];

  assign release_held = held_r && sigma2_ready_r && !mimo_valid;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        hdr_h[l][a] = '0;
        hdr_h[l][a][0].re = hdr_re[l][a];
        hdr_h[l][a][0].im = hdr_im[l][a];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (!ltf2_live_r) begin
      held_r <= 1'b0;
    end else if (hdr_valid && hdr_last) begin
      held_r <= 1'b1;
    end else if (release_held) begin
      held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_valid && hdr_last) begin
      held_first_r <= hdr_first;
      held_tone_r <= hdr_tone;
      held_h_r <= hdr_h;
    end
  end

  // Output pairs
  always_comb begin
    out_hdr = 1'b1;
    out_first = hdr_first;
    out_last = hdr_last;
    out_tone = hdr_tone;
    out_h = hdr_h;
    if (mimo_valid) begin
      out_hdr = 1'b0;
      out_first = mimo_first;
      out_last = mimo_last;
      out_tone = mimo_tone;
      out_h = mimo_h;
    end else if (release_held) begin
      out_first = held_first_r;
      out_last = 1'b1;
      out_tone = held_tone_r;
      out_h = held_h_r;
    end
  end

  // Lane 0 takes the even tone of the pair, which is the upper one below DC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hrec_valid_r <= 1'b0;
    end else begin
      hrec_valid_r <= (hdr_valid && !hdr_last) || mimo_valid || release_held;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      logic side;
      side = (l == 1) ^ out_tone[0];
      hrec_r[l].pass <= out_hdr ? PASS_HDR : pass_r;
      hrec_r[l].first <= out_first;
      hrec_r[l].last <= out_last;
      hrec_r[l].ppdu <= out_hdr ? ltf2_ppdu_r : pass_ppdu_r;
      hrec_r[l].n_ss_m1 <= out_hdr ? '0 : n_ss_m1_r;
      hrec_r[l].tone <= out_tone + TONE_W'(side);
      hrec_r[l].h <= out_h[side];
      hrec_r[l].sigma2 <= (out_hdr && !release_held) ? '0 : sigma2_r;
    end
  end

  // Prior
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_r.valid <= 1'b0;
    end else begin
      prior_r.valid <= prior_done;
    end
  end

  always_ff @(posedge i_clk) begin
    prior_r.ppdu <= ltf2_ppdu_r;
    prior_r.phase0 <= prior_phase0;
    prior_r.omega <= prior_omega;
    prior_r.ramp <= prior_ramp;
    prior_r.eps <= prior_eps;
  end

  assign o_icfo = icfo_r;
  always_comb begin
    o_hrec = hrec_r;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      o_hrec[l].valid = hrec_valid_r;
    end
  end

  assign o_prior = prior_r;

  // Assertions
`ifndef SYNTHESIS
  a_store0_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ltf1_valid && store_wr_en[0]))
  else $error("ane_chest: LTF1 and an MLTF or MID symbol both write store 0");

  a_store0_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ltf2_valid && store_rd_en))
  else $error("ane_chest: LTF2 and a despreading symbol both read store 0");

  a_held_before_next_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> !hdr_valid)
  else $error("ane_chest: header record while the last pair is still held");

  a_passes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_valid && mimo_valid))
  else $error("ane_chest: header pass overlaps a MIMO or midamble pass");

  // MLTF and MID derotation needs the PPDU's own LTF estimates, which the HDR
  // read leaves ample time for
  a_training_after_prior :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cover_valid |-> prior_ready_r && (ppdu_r == ltf2_ppdu_r))
  else $error("ane_chest: MLTF or MID of PPDU %0d before its LTF estimates", ppdu_r);

  // A midamble comes after at least one data symbol, long after the noise pass
  a_mid_after_noise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mid_valid |-> sigma2_ready_r)
  else $error("ane_chest: MID of PPDU %0d before the noise variance", ppdu_r);

  a_pass_after_noise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mimo_valid |-> sigma2_ready_r)
  else $error("ane_chest: pass of PPDU %0d before the noise variance", pass_ppdu_r);

  // The stores are free for the next PPDU's LTF1 from the edge after the
  // abort is registered
  a_abort_ends_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !cover_live_r |-> !store_rd_en && !mimo_valid ##1 store_wr_en == '0)
  else $error("ane_chest: pass of PPDU %0d goes on after its abort", cover_ppdu_r);

  // The symbols of an MLTF group or a midamble come in order, from one PPDU
  // and one midamble, and nothing else starts while the group is open and
  // its PPDU live
  logic                 sva_cover_in;
  logic                 sva_group_open_r;
  logic [   PPDU_W-1:0] sva_group_ppdu_r;
  logic                 sva_group_mid_r;
  logic [   DSYM_W-1:0] sva_group_dsym_r;
  logic [MID_IDX_W-1:0] sva_group_next_r;
  logic                 sva_group_live;

  assign sva_cover_in = in_ok && i_train.first &&
      (i_train.tag.kind inside {KIND_MLTF1, KIND_MLTF2, KIND_MLTF3, KIND_MLTF4, KIND_MID});
  assign sva_group_live = sva_group_open_r && i_ctx[sva_group_ppdu_r[0]].valid &&
      (i_ctx[sva_group_ppdu_r[0]].ppdu == sva_group_ppdu_r) && !i_ctx[sva_group_ppdu_r[0]].aborted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_group_open_r <= 1'b0;
    end else if (sva_cover_in) begin
      sva_group_open_r <= in_symbol != in_last_symbol;
      sva_group_ppdu_r <= i_train.tag.ppdu;
      sva_group_mid_r  <= i_train.tag.kind == KIND_MID;
      sva_group_dsym_r <= i_train.tag.dsym;
      sva_group_next_r <= in_symbol + MID_IDX_W'(1);
    end
  end

  a_group_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_cover_in && in_symbol != '0 |-> sva_group_open_r &&
      (i_train.tag.ppdu == sva_group_ppdu_r) && ((i_train.tag.kind == KIND_MID) == sva_group_mid_r)
      && (i_train.tag.dsym == sva_group_dsym_r) && (in_symbol == sva_group_next_r))
  else $error("ane_chest: symbol %0d of PPDU %0d out of its group", in_symbol, i_train.tag.ppdu);

  a_group_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_ok && i_train.first && sva_group_live |-> sva_cover_in && in_symbol != '0)
  else $error("ane_chest: symbol of PPDU %0d inside an open group", i_train.tag.ppdu);

  // The noise pass runs from its first LTF2 read to its last LTF1 read,
  // which comes DEROT_LATENCY cycles after noise_busy falls
  logic sva_noise_pass;
  assign sva_noise_pass = noise_ltf1_rd_en || noise_ltf2_rd_en;

  // Stores 0 and 1 still hold LTF1 and LTF2 until the noise pass ends, so
  // neither may be written or read by anything else
  a_noise_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_noise_pass |-> !ltf1_valid && !ltf2_valid && !store_rd_en && store_wr_en[1:0] == '0)
  else $error("ane_chest: store 0 or 1 used during the noise pass");

  a_abort_ends_noise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !ltf2_live_r |=> !sva_noise_pass && !noise_valid && !release_held)
  else $error("ane_chest: noise pass of PPDU %0d goes on after its abort", ltf2_ppdu_r);

  // A new LTF would overwrite a store that the noise pass still reads
  a_noise_before_next_ltf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      noise_busy |-> !ltf1_valid && !ltf2_valid)
  else $error("ane_chest: LTF of PPDU %0d during the noise pass", ppdu_r);

  a_icfo_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_icfo.valid |=> !o_icfo.valid)
  else $error("ane_chest: integer CFO verdict longer than one cycle");

  a_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hrec[0].valid == o_hrec[1].valid)
  else $error("ane_chest: record lanes out of step");

  a_lane_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hrec[0].valid |-> !o_hrec[0].tone[0] && o_hrec[1].tone[0])
  else $error("ane_chest: record pair at tones %0d and %0d", o_hrec[0].tone, o_hrec[1].tone);
`endif

endmodule
