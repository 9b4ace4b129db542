// Fine timing and CFO. Each antenna is correlated against the first 256
// samples of the LTF symbol, turned by the coarse CFO, and the CORDIC
// magnitudes of the active antennas are summed into a timing metric. Near the
// CFO wrap a second metric follows the hypothesis 16 tones away on the other
// side of the wrap. After a detection we keep the largest metric of each
// hypothesis in the search window, follow the larger of the two and confirm
// it by a metric of about the same size N samples later. T0 is the latest
// start of a W-label window on the second LTF copy that holds 15/16 of the
// largest window energy, where energy is the squared metric less a clip level
// from the sidelobe floor and the peak. The fine CFO is the angle between the
// two peak correlations, resolved around the coarse CFO of the chosen
// hypothesis. When the packet detector reports the end of its run inside the
// window, the window restarts 3N/32 samples after it, so a sidelobe in the LTF
// guard cannot be taken for the peak.
module ane_fine_timing
  import ane_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  carrier_t              i_carrier,
    input  live_t                 i_live,
    input  det_t                  i_det,
    input  logic                  i_run_end,
    input  logic     [SCNT_W-1:0] i_run_end_cnt,
    input  logic     [      11:0] i_window,
    output sync_t                 o_sync,
    output logic                  o_rssi_latch,
    output logic                  o_busy
);

  // Sizes
  localparam int unsigned TAPS = FFT_N_MAX / 8;
  localparam int unsigned GROUPS = TAPS / 8;
  localparam int unsigned HYPS = 2;
  localparam int unsigned WRAP_TONES = 16;
  localparam int unsigned CORR_W = 20;
  localparam int unsigned CORR_LAT = 5;
  localparam int unsigned MAG_ITER = 12;
  localparam int unsigned MAG_LAT = MAG_ITER + 3;
  localparam int unsigned MAG_W = CORR_W + 1;
  localparam int unsigned METRIC_W = MAG_W + 2;
  localparam int unsigned RUN_MARGIN = 3;
  localparam int unsigned RUN_MARGIN_UNIT_LOG2 = 5;
  localparam int unsigned PROD_W = 2 * CORR_W + 1;
  localparam int unsigned ZSUM_W = PROD_W + 2;
  localparam int unsigned NORM_W = 20;
  localparam int unsigned POS_W = $clog2(ZSUM_W);
  localparam int unsigned ANGLE_ITER = 16;
  localparam int unsigned ANGLE_LAT = ANGLE_ITER + 3;
  localparam int unsigned ANT_IDX_W = $clog2(N_ANT);
  localparam int unsigned PROD_FIRST = 3;
  localparam int unsigned ANGLE_START = PROD_FIRST + N_ANT + 2;
  localparam int unsigned SOLVE_LAT = ANGLE_START + ANGLE_LAT + 2;
  localparam int unsigned WIN_W = 18;
  localparam int unsigned VEC_W = N_ANT * 2 * CORR_W;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned SIZE_W = 12;
  localparam int unsigned WINDOW_UNIT_LOG2 = 6;
  localparam int unsigned NCO_SHIFT_W = $clog2(NCO_W + 1);
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = $clog2(METRIC_W - SCALE_W + 1);
  localparam int unsigned SQUARE_W = 2 * SCALE_W;
  localparam int unsigned FLOOR_SUM_W = SQUARE_W + FFT_LOG2_MAX - 1;
  localparam int unsigned CLIP_W = SQUARE_W + 2;
  localparam int unsigned CLIP_FLOORS_LOG2 = 2;
  localparam int unsigned PEAK_CLIP_LOG2 = 4;
  localparam int unsigned ENERGY_W = SQUARE_W + 8;
  localparam int unsigned ENERGY_X16_W = ENERGY_W + 4;
  localparam int unsigned WIN_MAX = 74;
  localparam int unsigned WIN_LEN_W = $clog2(WIN_MAX + 1);

  typedef enum logic [1:0] {
    IDLE,
    SEARCH,
    TAIL,
    SOLVE
  } state_e;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  typedef corr_t [N_ANT-1:0] corr_vec_t;

  typedef logic [METRIC_W-1:0] metric_t;

  // Numerology of the live carrier
  logic [LOG2_W-1:0] log2_n;
  logic [SIZE_W-1:0] n_fft;
  logic [SCNT_W-1:0] lag_n_r;
  logic [SCNT_W-1:0] run_margin_r;
  logic [WIN_LEN_W-1:0] energy_len;
  logic [WIN_LEN_W-1:0] energy_len_r;
  logic [SCNT_W-1:0] floor_first_r;
  logic [SCNT_W-1:0] floor_end_r;
  logic [SCNT_W-1:0] energy_first_r;
  logic [SCNT_W-1:0] energy_last_r;
  logic [SCNT_W-1:0] energy_full_r;

  assign log2_n = fft_log2(i_carrier.bw);
  assign n_fft  = fft_size(i_carrier.bw);

  // Energy window, the delay-spread limit of CP 1/16 plus one
  always_comb begin
    case (i_carrier.bw)
      BW_80:   energy_len = WIN_LEN_W'(19);
      BW_160:  energy_len = WIN_LEN_W'(37);
      default: energy_len = WIN_LEN_W'(WIN_MAX);
    endcase
  end

  // Label offsets from the peak: floor span, energy span, first complete window
  always_ff @(posedge i_clk) begin
    lag_n_r <= SCNT_W'(n_fft);
    run_margin_r <= (SCNT_W'(RUN_MARGIN) * SCNT_W'(n_fft)) >> RUN_MARGIN_UNIT_LOG2;
    energy_len_r <= energy_len;
    floor_first_r <= SCNT_W'(n_fft >> 2);
    floor_end_r <= SCNT_W'(n_fft >> 2) * 3;
    energy_first_r <= SCNT_W'(n_fft) - SCNT_W'(energy_len) + 1'b1;
    energy_last_r <= SCNT_W'(n_fft) + SCNT_W'(energy_len) - 1'b1;
    energy_full_r <= SCNT_W'(n_fft);
  end

  // Reference taps, turned at each detection
  state_e state_r;
  logic ref_load;
  logic ref_busy;
  logic [TAPS-1:0] neg_re;
  logic [TAPS-1:0] neg_im;
  logic alt_en;
  logic alt_up;
  logic [GROUPS-1:0][1:0] alt_rot;

  assign ref_load = state_r == IDLE && i_det.valid;

  ane_ltf_ref #(
      .TAPS  (TAPS),
      .GROUPS(GROUPS)
  ) u_ref (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_bw     (i_carrier.bw),
      .i_load   (ref_load),
      .i_cfo    (i_det.coarse_cfo),
      .o_neg_re (neg_re),
      .o_neg_im (neg_im),
      .o_alt_en (alt_en),
      .o_alt_up (alt_up),
      .o_alt_rot(alt_rot),
      .o_busy   (ref_busy)
  );

  // Offset of the other hypothesis, 16 tones up or down
  logic [NCO_W-1:0] wrap_step;
  logic [NCO_W-1:0] wrap_offset;

  assign wrap_step   = NCO_W'(WRAP_TONES) << (NCO_SHIFT_W'(NCO_W) - NCO_SHIFT_W'(log2_n));
  assign wrap_offset = alt_up ? wrap_step : -wrap_step;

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
      live_s_r[a] <= i_carrier.ant_mask[a] ? i_live.s[a] : '0;
    end
  end

  // Correlation and magnitude per antenna and hypothesis
  logic [N_ANT-1:0] corr_valid;
  logic [HYPS-1:0][N_ANT-1:0] mag_valid;
  corr_vec_t corr[HYPS];
  logic [MAG_W-1:0] mag[HYPS][N_ANT];
  wire signed [ANGLE_W-1:0] unused_angle[HYPS][N_ANT];

  for (genvar a = 0; a < N_ANT; a++) begin : g_ant
    ane_ltf_corr #(
        .TAPS  (TAPS),
        .GROUPS(GROUPS),
        .OUT_W (CORR_W)
    ) u_corr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (live_valid_r),
        .i_sample (live_s_r[a]),
        .i_neg_re (neg_re),
        .i_neg_im (neg_im),
        .i_alt_en (alt_en),
        .i_alt_rot(alt_rot),
        .o_valid  (corr_valid[a]),
        .o_corr_re(corr[0][a].re),
        .o_corr_im(corr[0][a].im),
        .o_alt_re (corr[1][a].re),
        .o_alt_im (corr[1][a].im)
    );

    for (genvar h = 0; h < HYPS; h++) begin : g_hyp
      ane_cordic_vec #(
          .IN_W(CORR_W),
          .ITER(MAG_ITER)
      ) u_mag (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(corr_valid[a]),
          .i_x    (corr[h][a].re),
          .i_y    (corr[h][a].im),
          .o_valid(mag_valid[h][a]),
          .o_mag  (mag[h][a]),
          .o_angle(unused_angle[h][a])
      );
    end
  end

  // Vectors and labels alongside the magnitudes
  corr_vec_t corr_dly[HYPS];
  logic [VEC_W-1:0] corr_dly_bits[HYPS];
  logic [SCNT_W-1:0] label_dly;

  for (genvar h = 0; h < HYPS; h++) begin : g_vec_delay
    ane_delay #(
        .WIDTH(VEC_W),
        .DELAY(MAG_LAT)
    ) u_vec_delay (
        .i_clk(i_clk),
        .i_d  (VEC_W'(corr[h])),
        .o_q  (corr_dly_bits[h])
    );

    assign corr_dly[h] = corr_vec_t'(corr_dly_bits[h]);
  end

  ane_delay #(
      .WIDTH(SCNT_W),
      .DELAY(CORR_LAT + MAG_LAT)
  ) u_label_delay (
      .i_clk(i_clk),
      .i_d  (label_r),
      .o_q  (label_dly)
  );

  // Timing metrics
  logic metric_valid_r;
  metric_t metric_r[HYPS];
  logic [SCNT_W-1:0] metric_label_r;
  corr_vec_t metric_vec_r[HYPS];
  metric_t metric_sum[HYPS];

  always_comb begin
    for (int unsigned h = 0; h < HYPS; h++) begin
      metric_sum[h] = '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        metric_sum[h] = metric_sum[h] + METRIC_W'(mag[h][a]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_valid_r <= 1'b0;
    end else begin
      metric_valid_r <= mag_valid[0][0];
    end
  end

  always_ff @(posedge i_clk) begin
    metric_r <= metric_sum;
    metric_label_r <= label_dly;
    metric_vec_r <= corr_dly;
  end

  // Search state, a peak for each hypothesis
  logic [SCNT_W-1:0] win_start_r;
  logic [SCNT_W-1:0] win_end_r;
  logic [NCO_W-1:0] coarse_cfo_r;
  logic [NCO_W-1:0] hyp_cfo_r;
  logic [HYPS-1:0] peak_found_r;
  metric_t peak_val_r[HYPS];
  logic [SCNT_W-1:0] peak_pos_r[HYPS];
  corr_vec_t peak_vec_r[HYPS];
  logic [SCNT_W-1:0] second_pos_r[HYPS];
  logic sel_r;
  corr_vec_t second_vec_r;
  logic [SCNT_W-1:0] t0_r;
  logic confirm_r;

  // Search start after the detector's run
  logic run_end_r;
  logic [SCNT_W-1:0] run_start_r;
  logic [SCNT_W-1:0] run_to_end;
  logic [SCNT_W-1:0] run_from_label;
  logic restart_search;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_end_r <= 1'b0;
    end else begin
      run_end_r <= i_run_end;
    end
  end

  always_ff @(posedge i_clk) begin
    run_start_r <= i_run_end_cnt + run_margin_r;
  end

  // The labels trail the live samples by more than the detector's latency, so no label at
  // or after the new start has been searched yet, and every peak found so far is dropped.
  assign run_to_end = run_start_r - win_end_r;
  assign run_from_label = metric_label_r - run_start_r;
  assign restart_search = state_r == SEARCH && run_end_r && run_to_end[SCNT_W-1];

  // Peak tests per hypothesis
  logic [HYPS-1:0] hyp_en;
  logic [HYPS-1:0] new_peak;
  metric_t next_val[HYPS];
  logic any_new_peak;
  logic sel_nxt;
  logic in_window;
  logic past_window;
  logic [SCNT_W-1:0] from_start;
  logic [SCNT_W-1:0] from_end;
  logic [WIN_W-1:0] win_len;

  assign win_len = WIN_W'(i_window) << (log2_n - LOG2_W'(WINDOW_UNIT_LOG2));
  assign from_start = metric_label_r - win_start_r;
  assign from_end = metric_label_r - win_end_r;
  assign in_window = !from_start[SCNT_W-1] && from_end[SCNT_W-1];
  assign past_window = !from_end[SCNT_W-1];
  assign hyp_en = {alt_en, 1'b1};

  always_comb begin
    for (int unsigned h = 0; h < HYPS; h++) begin
      new_peak[h] = in_window && hyp_en[h] && metric_r[h] > peak_val_r[h];
      next_val[h] = new_peak[h] ? metric_r[h] : peak_val_r[h];
    end
  end

  assign any_new_peak = |new_peak;
  assign sel_nxt = next_val[1] > next_val[0];

  // Confirmation on the chosen hypothesis
  metric_t sel_metric;
  metric_t sel_peak_val;
  logic peak_found;
  logic at_second;
  logic confirm;
  logic [METRIC_W+1:0] second_x4;
  logic [METRIC_W+1:0] second_x3;
  logic [METRIC_W+1:0] peak_x4;
  logic [METRIC_W+1:0] peak_x3;
  logic no_peak;

  assign sel_metric = metric_r[sel_r];
  assign sel_peak_val = peak_val_r[sel_r];
  assign peak_found = |peak_found_r;
  assign at_second = peak_found && metric_label_r == second_pos_r[sel_r];
  assign second_x4 = (METRIC_W + 2)'(sel_metric) << 2;
  assign second_x3 = ((METRIC_W + 2)'(sel_metric) << 1) + (METRIC_W + 2)'(sel_metric);
  assign peak_x4 = (METRIC_W + 2)'(sel_peak_val) << 2;
  assign peak_x3 = ((METRIC_W + 2)'(sel_peak_val) << 1) + (METRIC_W + 2)'(sel_peak_val);
  assign confirm = sel_peak_val != '0 && second_x4 >= peak_x3 && second_x3 <= peak_x4;
  assign no_peak = !peak_found && past_window;

  logic search_step;
  logic second_seen;
  logic energy_done;
  logic solve_start;
  logic solve_done;
  logic false_alarm;

  assign search_step = state_r == SEARCH && metric_valid_r && !restart_search;
  assign second_seen = search_step && !any_new_peak && at_second;
  assign solve_start = state_r == TAIL && energy_done;
  assign false_alarm = search_step && no_peak;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      peak_found_r <= '0;
      sel_r <= 1'b0;
    end else begin
      case (state_r)
        IDLE: begin
          if (i_det.valid) begin
            state_r <= SEARCH;
            peak_found_r <= '0;
            sel_r <= 1'b0;
          end
        end
        SEARCH: begin
          if (restart_search) begin
            peak_found_r <= '0;
            sel_r <= 1'b0;
          end else if (search_step) begin
            peak_found_r <= peak_found_r | new_peak;
            sel_r <= sel_nxt;
            if (second_seen) begin
              state_r <= TAIL;
            end else if (false_alarm) begin
              state_r <= IDLE;
            end
          end
        end
        TAIL: begin
          if (energy_done) begin
            state_r <= SOLVE;
          end
        end
        SOLVE: begin
          if (solve_done) begin
            state_r <= IDLE;
          end
        end
        default: state_r <= IDLE;
      endcase
    end
  end

  // Window and peak registers
  logic [SCNT_W-1:0] energy_t0;

  always_ff @(posedge i_clk) begin
    if (state_r == IDLE && i_det.valid) begin
      win_start_r <= i_det.cnt;
      win_end_r <= i_det.cnt + SCNT_W'(win_len);
      coarse_cfo_r <= i_det.coarse_cfo;
      for (int unsigned h = 0; h < HYPS; h++) begin
        peak_val_r[h] <= '0;
      end
    end else if (restart_search) begin
      win_start_r <= run_start_r;
      for (int unsigned h = 0; h < HYPS; h++) begin
        peak_val_r[h] <= '0;
      end
    end else if (search_step) begin
      for (int unsigned h = 0; h < HYPS; h++) begin
        if (new_peak[h]) begin
          peak_val_r[h]   <= metric_r[h];
          peak_pos_r[h]   <= metric_label_r;
          peak_vec_r[h]   <= metric_vec_r[h];
          second_pos_r[h] <= metric_label_r + lag_n_r;
        end
      end
      if (second_seen) begin
        second_vec_r <= metric_vec_r[sel_r];
        confirm_r <= confirm;
        hyp_cfo_r <= sel_r ? coarse_cfo_r + wrap_offset : coarse_cfo_r;
      end
    end
    if (solve_start) begin
      t0_r <= energy_t0;
    end
  end

  // Energy rule. The labels enter one cycle late, when the peak registers already hold
  // any peak found on them, so the offset from the chosen peak is zero exactly on a new
  // peak of the chosen hypothesis, and every stage clears its sums on that label.
  logic ev_valid_r;
  logic [SCNT_W-1:0] ev_label_r;
  metric_t ev_metric_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= metric_valid_r && ((search_step && (peak_found || any_new_peak)) || state_r == TAIL);
    end
  end

  always_ff @(posedge i_clk) begin
    ev_label_r  <= metric_label_r;
    ev_metric_r <= metric_r[sel_nxt];
  end

  // Scale from the bit length of the chosen peak
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_r;
  logic [SCALE_W-1:0] peak_scaled_r;
  logic [SQUARE_W-1:0] peak_square_r;

  always_comb begin
    shift = '0;
    for (int unsigned b = SCALE_W; b < METRIC_W; b++) begin
      if (sel_peak_val[b]) begin
        shift = SHIFT_W'(b - SCALE_W + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= shift;
    peak_scaled_r <= SCALE_W'(sel_peak_val >> shift_r);
    peak_square_r <= SQUARE_W'(peak_scaled_r) * SQUARE_W'(peak_scaled_r);
  end

  // Stage 1: offset from the peak and the scaled metric
  logic e1_valid_r;
  logic [SCNT_W-1:0] e1_offset_r;
  logic [SCNT_W-1:0] e1_label_r;
  logic [SCALE_W-1:0] e1_scaled_r;
  metric_t ev_shifted;

  assign ev_shifted = ev_metric_r >> shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= ev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_offset_r <= ev_label_r - peak_pos_r[sel_r];
    e1_label_r  <= ev_label_r;
    e1_scaled_r <= |ev_shifted[METRIC_W-1:SCALE_W] ? '1 : SCALE_W'(ev_shifted);
  end

  // Stage 2: square, and where the label lies
  logic e2_valid_r;
  logic [SCNT_W-1:0] e2_label_r;
  logic [SQUARE_W-1:0] e2_square_r;
  logic e2_peak_r;
  logic e2_floor_r;
  logic e2_energy_r;
  logic e2_full_r;
  logic e2_drop_r;
  logic e2_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else begin
      e2_valid_r <= e1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e2_label_r  <= e1_label_r;
    e2_square_r <= SQUARE_W'(e1_scaled_r) * SQUARE_W'(e1_scaled_r);
    e2_peak_r   <= e1_offset_r == '0;
    e2_floor_r  <= e1_offset_r >= floor_first_r && e1_offset_r < floor_end_r;
    e2_energy_r <= e1_offset_r >= energy_first_r && e1_offset_r <= energy_last_r;
    e2_full_r   <= e1_offset_r >= energy_full_r;
    e2_drop_r   <= e1_offset_r > energy_full_r;
    e2_last_r   <= e1_offset_r == energy_last_r;
  end

  // Stage 3: floor sum and clip
  logic [FLOOR_SUM_W-1:0] floor_sum_r;
  logic [CLIP_W-1:0] floor_clip;
  logic [CLIP_W-1:0] peak_clip;
  logic [CLIP_W-1:0] clip_r;
  logic e3_valid_r;
  logic [SCNT_W-1:0] e3_label_r;
  logic [SQUARE_W-1:0] e3_excess_r;
  logic e3_peak_r;
  logic e3_energy_r;
  logic e3_full_r;
  logic e3_drop_r;
  logic e3_last_r;

  assign floor_clip = CLIP_W'(floor_sum_r >> (log2_n - 1'b1)) << CLIP_FLOORS_LOG2;
  assign peak_clip  = CLIP_W'(peak_square_r >> PEAK_CLIP_LOG2);

  always_ff @(posedge i_clk) begin
    clip_r <= floor_clip > peak_clip ? floor_clip : peak_clip;
    if (e2_valid_r && e2_peak_r) begin
      floor_sum_r <= '0;
    end else if (e2_valid_r && e2_floor_r) begin
      floor_sum_r <= floor_sum_r + FLOOR_SUM_W'(e2_square_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_valid_r <= 1'b0;
    end else begin
      e3_valid_r <= e2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e3_label_r  <= e2_label_r;
    e3_excess_r <= CLIP_W'(e2_square_r) > clip_r ? SQUARE_W'(CLIP_W'(e2_square_r) - clip_r) : '0;
    e3_peak_r   <= e2_peak_r;
    e3_energy_r <= e2_energy_r;
    e3_full_r   <= e2_full_r;
    e3_drop_r   <= e2_drop_r;
    e3_last_r   <= e2_last_r;
  end

  // Stage 4: running sum over the last W labels of the energy span
  logic [SQUARE_W-1:0] excess_line_r[WIN_MAX];
  logic [SQUARE_W-1:0] excess_old;
  logic [ENERGY_W-1:0] window_sum_r;
  logic e4_valid_r;
  logic e4_ready_r;
  logic e4_peak_r;
  logic e4_last_r;
  logic [SCNT_W-1:0] e4_start_r;
  logic e3_step;

  assign e3_step = e3_valid_r && e3_energy_r;
  always_comb begin
    case (energy_len_r)
      WIN_LEN_W'(19): excess_old = excess_line_r[18];
      WIN_LEN_W'(37): excess_old = excess_line_r[36];
      default: excess_old = excess_line_r[WIN_MAX-1];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (e3_step) begin
      excess_line_r[0] <= e3_excess_r;
      for (int unsigned k = 1; k < WIN_MAX; k++) begin
        excess_line_r[k] <= excess_line_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e3_valid_r && e3_peak_r) begin
      window_sum_r <= '0;
    end else if (e3_step) begin
      window_sum_r <= window_sum_r + ENERGY_W'(e3_excess_r)
          - (e3_drop_r ? ENERGY_W'(excess_old) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e4_valid_r <= 1'b0;
    end else begin
      e4_valid_r <= e3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e4_ready_r <= e3_step && e3_full_r;
    e4_peak_r  <= e3_peak_r;
    e4_last_r  <= e3_last_r;
    e4_start_r <= e3_label_r - lag_n_r - SCNT_W'(energy_len_r) + 1'b1;
  end

  // Stage 5: the energy times 15 for the next compares
  logic e5_valid_r;
  logic e5_ready_r;
  logic e5_peak_r;
  logic e5_last_r;
  logic [SCNT_W-1:0] e5_start_r;
  logic [ENERGY_W-1:0] e5_energy_r;
  logic [ENERGY_X16_W-1:0] e5_energy_x15_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e5_valid_r <= 1'b0;
    end else begin
      e5_valid_r <= e4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e5_ready_r <= e4_ready_r;
    e5_peak_r <= e4_peak_r;
    e5_last_r <= e4_last_r;
    e5_start_r <= e4_start_r;
    e5_energy_r <= window_sum_r;
    e5_energy_x15_r <= (ENERGY_X16_W'(window_sum_r) << 4) - ENERGY_X16_W'(window_sum_r);
  end

  // Stage 6: largest energy and the latest start within 15/16 of it
  logic [ENERGY_W-1:0] energy_max_r;
  logic [ENERGY_X16_W-1:0] energy_max_x15_r;
  logic [SCNT_W-1:0] energy_start_r;
  logic energy_done_r;
  logic energy_above;
  logic energy_near;

  assign energy_above = e5_energy_r > energy_max_r;
  assign energy_near = (ENERGY_X16_W'(e5_energy_r) << 4) >= energy_max_x15_r;

  always_ff @(posedge i_clk) begin
    if (e5_valid_r && e5_peak_r) begin
      energy_max_r <= '0;
      energy_max_x15_r <= '0;
    end else if (e5_valid_r && e5_ready_r) begin
      if (energy_above) begin
        energy_max_r <= e5_energy_r;
        energy_max_x15_r <= e5_energy_x15_r;
      end
      if (energy_above || energy_near) begin
        energy_start_r <= e5_start_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_done_r <= 1'b0;
    end else begin
      energy_done_r <= e5_valid_r && e5_ready_r && e5_last_r;
    end
  end

  assign energy_done = energy_done_r;
  assign energy_t0 = energy_start_r;

  // Solve pipe: one antenna a cycle through the multiplier, sum, normalize, CORDIC, resolve
  logic [SOLVE_LAT-1:0] solve_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_r <= '0;
    end else begin
      solve_r <= {solve_r[SOLVE_LAT-2:0], solve_start};
    end
  end

  assign solve_done = solve_r[SOLVE_LAT-1];

  // Antenna feed, second peak times the conjugate of the first
  logic [ANT_IDX_W-1:0] feed_sel;
  corr_t feed_a_r;
  corr_t feed_b_r;
  logic signed [PROD_W-1:0] z_re;
  logic signed [PROD_W-1:0] z_im;

  always_comb begin
    feed_sel = '0;
    for (int unsigned a = 1; a < N_ANT; a++) begin
      if (solve_r[a]) begin
        feed_sel = ANT_IDX_W'(a);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    feed_a_r <= second_vec_r[feed_sel];
    feed_b_r <= peak_vec_r[sel_r][feed_sel];
  end

  ane_cmul #(
      .A_W   (CORR_W),
      .B_W   (CORR_W),
      .OUT_W (PROD_W),
      .SHIFT (0),
      .CONJ_B(1'b1)
  ) u_cmul (
      .i_clk (i_clk),
      .i_a_re(feed_a_r.re),
      .i_a_im(feed_a_r.im),
      .i_b_re(feed_b_r.re),
      .i_b_im(feed_b_r.im),
      .o_p_re(z_re),
      .o_p_im(z_im)
  );

  // Antenna sum
  logic signed [ZSUM_W-1:0] zsum_re_r;
  logic signed [ZSUM_W-1:0] zsum_im_r;

  always_ff @(posedge i_clk) begin
    if (solve_r[PROD_FIRST]) begin
      zsum_re_r <= ZSUM_W'(z_re);
      zsum_im_r <= ZSUM_W'(z_im);
    end else begin
      zsum_re_r <= zsum_re_r + ZSUM_W'(z_re);
      zsum_im_r <= zsum_im_r + ZSUM_W'(z_im);
    end
  end

  // Leading bit of the larger part
  logic [ZSUM_W-1:0] zsum_bits;
  logic [POS_W-1:0] lead_pos;
  logic [POS_W-1:0] lead_pos_r;
  logic signed [ZSUM_W-1:0] norm_re_r;
  logic signed [ZSUM_W-1:0] norm_im_r;

  assign zsum_bits = unsigned'(zsum_re_r[ZSUM_W-1] ? ~zsum_re_r : zsum_re_r)
      | unsigned'(zsum_im_r[ZSUM_W-1] ? ~zsum_im_r : zsum_im_r);

  always_comb begin
    lead_pos = POS_W'(NORM_W - 2);
    for (int unsigned b = 0; b < ZSUM_W; b++) begin
      if (zsum_bits[b]) begin
        lead_pos = POS_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_pos_r <= lead_pos;
    norm_re_r  <= zsum_re_r;
    norm_im_r  <= zsum_im_r;
  end

  // Scale so the leading bit sits just below the sign of the CORDIC input
  logic signed [NORM_W-1:0] angle_x_r;
  logic signed [NORM_W-1:0] angle_y_r;

  always_ff @(posedge i_clk) begin
    if (lead_pos_r >= POS_W'(NORM_W - 2)) begin
      angle_x_r <= NORM_W'(norm_re_r >>> (lead_pos_r - POS_W'(NORM_W - 2)));
      angle_y_r <= NORM_W'(norm_im_r >>> (lead_pos_r - POS_W'(NORM_W - 2)));
    end else begin
      angle_x_r <= NORM_W'(norm_re_r <<< (POS_W'(NORM_W - 2) - lead_pos_r));
      angle_y_r <= NORM_W'(norm_im_r <<< (POS_W'(NORM_W - 2) - lead_pos_r));
    end
  end

  logic angle_valid;
  wire [NORM_W:0] unused_angle_mag;
  logic signed [ANGLE_W-1:0] fine_angle;

  ane_cordic_vec #(
      .IN_W(NORM_W),
      .ITER(ANGLE_ITER)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(solve_r[ANGLE_START]),
      .i_x    (angle_x_r),
      .i_y    (angle_y_r),
      .o_valid(angle_valid),
      .o_mag  (unused_angle_mag),
      .o_angle(fine_angle)
  );

  // Resolve the fine CFO around the coarse one, within half a tone
  logic [NCO_W-1:0] fine_cfo;
  logic [NCO_W-1:0] cfo_diff_r;
  logic [NCO_W-1:0] cfo_wrapped;

  assign fine_cfo = unsigned'(NCO_W'(fine_angle))
      << (NCO_SHIFT_W'(NCO_W - ANGLE_W) - NCO_SHIFT_W'(log2_n));

  always_ff @(posedge i_clk) begin
    cfo_diff_r <= fine_cfo - hyp_cfo_r;
  end

  assign cfo_wrapped = unsigned'(signed'(cfo_diff_r << log2_n) >>> log2_n);

  // Verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sync.valid <= 1'b0;
      o_sync.found <= 1'b0;
      o_rssi_latch <= 1'b0;
    end else begin
      o_sync.valid <= solve_done || false_alarm;
      o_sync.found <= solve_done && confirm_r;
      o_rssi_latch <= second_seen && confirm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (solve_done && confirm_r) begin
      o_sync.ltf_cnt <= t0_r;
      o_sync.cfo <= hyp_cfo_r + cfo_wrapped;
    end else begin
      o_sync.ltf_cnt <= '0;
      o_sync.cfo <= '0;
    end
  end

  assign o_busy = state_r != IDLE;

  // Assertions
`ifndef SYNTHESIS
  logic [SCNT_W-1:0] t0_lead;

  assign t0_lead = peak_pos_r[sel_r] - energy_t0;

  a_antennas_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mag_valid == {HYPS * N_ANT{mag_valid[0][0]}})
  else $error("ane_fine_timing: antenna pipes out of step");

  a_one_cycle_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync.valid |=> !o_sync.valid)
  else $error("ane_fine_timing: verdict held for two cycles");

  a_found_has_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync.found |-> o_sync.valid)
  else $error("ane_fine_timing: found without a verdict");

  a_angle_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> solve_r[SOLVE_LAT-2])
  else $error("ane_fine_timing: angle out of step with the solve pipe");

  a_busy_until_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && !(solve_done || false_alarm) |=> o_busy)
  else $error("ane_fine_timing: busy dropped without a verdict");

  logic [SCNT_W-1:0] tree_from_start;

  assign tree_from_start = label_r - win_start_r;

  a_reference_before_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_busy && state_r == SEARCH && live_valid_r |-> tree_from_start[SCNT_W-1])
  else $error("ane_fine_timing: window sample entered the correlators before the reference");

  a_energy_after_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) energy_done |-> state_r == TAIL)
  else $error("ane_fine_timing: energy window ended before the confirmation");

  a_t0_not_after_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      solve_start |-> !t0_lead[SCNT_W-1] && t0_lead < SCNT_W'(WIN_MAX))
  else $error("ane_fine_timing: T0 outside the energy window before the peak");

  a_restart_ahead_of_labels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_search && metric_valid_r |-> run_from_label[SCNT_W-1])
  else $error("ane_fine_timing: run end arrived after its labels were searched");

  a_other_hypothesis_near_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != IDLE && sel_r |-> alt_en)
  else $error("ane_fine_timing: other hypothesis chosen away from the wrap");
`endif

endmodule
