// Fine timing and CFO from the ane_fine_metric values of two hypotheses, the
// coarse CFO and, near the CFO wrap, the one 16 tones away on its other side.
// After a detection we keep the largest metric of each hypothesis in the
// whole search window, follow the larger of the two and confirm it by a metric
// within a factor of two N samples later, which may still lie inside the
// window, so the present choice keeps its second label and its T0 from
// ane_fine_energy until the window ends. The peak must also carry the STF's
// power and stand at twice the metric's floor. ane_fine_energy weighs its
// scaled square against the detector's power sum and against the floor, and
// both verdicts have settled long before p + N. It also takes the followed
// hypothesis' metric against the second reference, which starts N/8 into the
// LTF, and places T0 by the lesser of the two metrics. ane_fine_cfo then
// measures the fine CFO between the two peaks. When the packet detector
// reports the end of its run inside the window, the window restarts 3N/32
// samples after it, because a sidelobe in the LTF guard could otherwise be
// taken for the peak.
module ane_fine_timing
  import ane_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  carrier_t                   i_carrier,
    input  live_t                      i_live,
    input  det_t                       i_det,
    input  logic     [DET_POWER_W-1:0] i_det_power,
    input  logic                       i_run_end,
    input  logic     [     SCNT_W-1:0] i_run_end_cnt,
    input  logic     [FT_WINDOW_W-1:0] i_window,
    output sync_t                      o_sync,
    output logic                       o_rssi_latch,
    output logic                       o_busy
);

  // Sizes
  localparam int unsigned TAPS = FFT_N_MAX / 8;
  localparam int unsigned GROUPS = TAPS / 8;
  localparam int unsigned HYPS = 2;
  localparam int unsigned WRAP_TONES = 16;
  localparam int unsigned CORR_W = 20;
  localparam int unsigned METRIC_W = CORR_W + 3;
  localparam int unsigned RUN_MARGIN = 3;
  localparam int unsigned RUN_MARGIN_UNIT_LOG2 = 5;
  localparam int unsigned WIN_W = 18;
  localparam int unsigned VEC_W = N_ANT * 2 * CORR_W;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned SIZE_W = 12;
  localparam int unsigned WINDOW_UNIT_LOG2 = 6;
  localparam int unsigned NCO_SHIFT_W = $clog2(NCO_W + 1);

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

  assign log2_n = fft_log2(i_carrier.bw);
  assign n_fft  = fft_size(i_carrier.bw);

  always_ff @(posedge i_clk) begin
    lag_n_r <= SCNT_W'(n_fft);
    run_margin_r <= (SCNT_W'(RUN_MARGIN) * SCNT_W'(n_fft)) >> RUN_MARGIN_UNIT_LOG2;
  end

  // Reference taps, turned at each detection
  state_e state_r;
  logic ref_load;
  logic ref_busy;
  logic [TAPS-1:0] neg_re;
  logic [TAPS-1:0] neg_im;
  logic [TAPS-1:0] second_neg_re;
  logic [TAPS-1:0] second_neg_im;
  logic alt_en;
  logic alt_up;
  logic [GROUPS-1:0][1:0] alt_rot;

  assign ref_load = state_r == IDLE && i_det.valid;

  ane_ltf_ref #(
      .TAPS  (TAPS),
      .GROUPS(GROUPS)
  ) u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bw           (i_carrier.bw),
      .i_load         (ref_load),
      .i_cfo          (i_det.coarse_cfo),
      .o_neg_re       (neg_re),
      .o_neg_im       (neg_im),
      .o_second_neg_re(second_neg_re),
      .o_second_neg_im(second_neg_im),
      .o_alt_en       (alt_en),
      .o_alt_up       (alt_up),
      .o_alt_rot      (alt_rot),
      .o_busy         (ref_busy)
  );

  // Offset of the other hypothesis, 16 tones up or down
  logic [NCO_W-1:0] wrap_step;
  logic [NCO_W-1:0] wrap_offset;

  assign wrap_step   = NCO_W'(WRAP_TONES) << (NCO_SHIFT_W'(NCO_W) - NCO_SHIFT_W'(log2_n));
  assign wrap_offset = alt_up ? wrap_step : -wrap_step;

  // Timing metrics
  logic tap_valid;
  logic [SCNT_W-1:0] tap_label;
  logic metric_valid_r;
  logic [HYPS-1:0][METRIC_W-1:0] metric_r;
  logic [HYPS-1:0][METRIC_W-1:0] metric2_r;
  logic [SCNT_W-1:0] metric_label_r;
  logic [HYPS-1:0][VEC_W-1:0] metric_vec_bits;
  corr_vec_t metric_vec_r[HYPS];

  ane_fine_metric #(
      .TAPS    (TAPS),
      .GROUPS  (GROUPS),
      .HYPS    (HYPS),
      .CORR_W  (CORR_W),
      .METRIC_W(METRIC_W)
  ) u_metric (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ant_mask     (i_carrier.ant_mask),
      .i_live         (i_live),
      .i_neg_re       (neg_re),
      .i_neg_im       (neg_im),
      .i_second_neg_re(second_neg_re),
      .i_second_neg_im(second_neg_im),
      .i_alt_en       (alt_en),
      .i_alt_rot      (alt_rot),
      .o_tap_valid    (tap_valid),
      .o_tap_label    (tap_label),
      .o_valid        (metric_valid_r),
      .o_metric       (metric_r),
      .o_metric2      (metric2_r),
      .o_label        (metric_label_r),
      .o_vec          (metric_vec_bits)
  );

  for (genvar h = 0; h < HYPS; h++) begin : g_vec
    assign metric_vec_r[h] = corr_vec_t'(metric_vec_bits[h]);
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
  logic [DET_POWER_W-1:0] det_power_r;
  logic [ANT_CNT_W-1:0] active_ants_r;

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
    end
  end

  // The choice compares the two values that will be held. Every pair is
  // compared in parallel with the record tests, and sel_r already holds the
  // compare of the two held peaks, so only a select follows the record tests.
  logic other_over_coarse_peak;
  logic other_peak_over_coarse;
  logic other_over_coarse;

  assign other_over_coarse_peak = metric_r[1] > peak_val_r[0];
  assign other_peak_over_coarse = peak_val_r[1] > metric_r[0];
  assign other_over_coarse = metric_r[1] > metric_r[0];

  always_comb begin
    case (new_peak)
      2'b01:   sel_nxt = other_peak_over_coarse;
      2'b10:   sel_nxt = other_over_coarse_peak;
      2'b11:   sel_nxt = other_over_coarse;
      default: sel_nxt = sel_r;
    endcase
  end

  assign any_new_peak = |new_peak;

  // Confirmation on the chosen hypothesis
  metric_t sel_metric;
  metric_t sel_peak_val;
  logic peak_found;
  logic at_second;
  logic confirm;
  logic [METRIC_W:0] second_x2;
  logic [METRIC_W:0] peak_x2;
  logic no_peak;
  logic peak_loud;
  logic peak_clear;

  assign sel_metric = metric_r[sel_r];
  assign sel_peak_val = peak_val_r[sel_r];
  assign peak_found = |peak_found_r;
  assign at_second = peak_found && metric_label_r == second_pos_r[sel_r];
  assign second_x2 = (METRIC_W + 1)'(sel_metric) << 1;
  assign peak_x2 = (METRIC_W + 1)'(sel_peak_val) << 1;
  assign confirm = sel_peak_val != '0 && peak_loud && peak_clear
      && second_x2 >= (METRIC_W + 1)'(sel_peak_val) && (METRIC_W + 1)'(sel_metric) <= peak_x2;
  assign no_peak = !peak_found && past_window;

  logic search_step;
  logic choice_moves;
  logic second_take;
  logic second_have_r;
  logic decide;
  logic decide_confirm;
  logic energy_done;
  logic [SCNT_W-1:0] energy_peak;
  logic energy_take;
  logic energy_have_r;
  logic solve_start;
  logic solve_done;
  logic false_alarm;

  // A new choice always lies on the present label, because it needs a new record
  assign search_step = state_r == SEARCH && metric_valid_r && !restart_search;
  assign choice_moves = search_step && new_peak[sel_nxt];

  // The second label is taken whenever it comes, inside the window or after it, and
  // held until the choice moves. The window's end decides once the label is taken.
  assign second_take = search_step && at_second && !choice_moves;
  assign decide = search_step && past_window && peak_found && (second_have_r || second_take);
  assign decide_confirm = second_have_r ? confirm_r : confirm;
  assign false_alarm = search_step && no_peak;

  // The energy rule may finish inside the window. A result counts only for the
  // present choice, since a stale one can still leave the pipe after the choice
  // moved or the window restarted.
  assign energy_take = energy_done && (state_r == SEARCH || state_r == TAIL) && peak_found
      && energy_peak == peak_pos_r[sel_r];
  assign solve_start = state_r == TAIL && (energy_have_r || energy_take);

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
            if (decide) begin
              state_r <= TAIL;
            end else if (false_alarm) begin
              state_r <= IDLE;
            end
          end
        end
        TAIL: begin
          if (solve_start) begin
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

  // What the present choice has seen of its second label and its energy rule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_have_r <= 1'b0;
      energy_have_r <= 1'b0;
    end else if ((state_r == IDLE && i_det.valid) || restart_search || choice_moves) begin
      second_have_r <= 1'b0;
      energy_have_r <= 1'b0;
    end else begin
      if (second_take) begin
        second_have_r <= 1'b1;
      end
      if (energy_take) begin
        energy_have_r <= 1'b1;
      end
    end
  end

  // Window and peak registers
  logic [SCNT_W-1:0] energy_t0;

  always_ff @(posedge i_clk) begin
    if (state_r == IDLE && i_det.valid) begin
      win_start_r <= i_det.cnt;
      win_end_r <= i_det.cnt + SCNT_W'(win_len);
      coarse_cfo_r <= i_det.coarse_cfo;
      det_power_r <= i_det_power;
      active_ants_r <= ANT_CNT_W'(unsigned'($countones(i_carrier.ant_mask)));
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
      if (second_take) begin
        second_vec_r <= metric_vec_r[sel_r];
        confirm_r <= confirm;
        hyp_cfo_r <= sel_r ? coarse_cfo_r + wrap_offset : coarse_cfo_r;
      end
    end
    if (energy_take) begin
      t0_r <= energy_t0;
    end
  end

  // Energy rule. The labels enter one cycle late, when the peak registers already hold
  // any peak found on them, so the offset from the chosen peak is zero exactly on a new
  // peak of the chosen hypothesis, and every stage clears its sums on that label. The
  // second metric of the same hypothesis goes along, N/8 labels behind the primary, and
  // TAIL keeps both coming until the energy rule is done.
  logic energy_valid;

  assign energy_valid = metric_valid_r
      && ((search_step && (peak_found || any_new_peak)) || state_r == TAIL);

  ane_fine_energy #(
      .METRIC_W(METRIC_W)
  ) u_energy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bw         (i_carrier.bw),
      .i_lag_n      (lag_n_r),
      .i_valid      (energy_valid),
      .i_label      (metric_label_r),
      .i_metric     (metric_r[sel_nxt]),
      .i_metric2    (metric2_r[sel_nxt]),
      .i_peak_val   (sel_peak_val),
      .i_peak_pos   (peak_pos_r[sel_r]),
      .i_det_power  (det_power_r),
      .i_active_ants(active_ants_r),
      .o_loud       (peak_loud),
      .o_clear      (peak_clear),
      .o_done       (energy_done),
      .o_peak       (energy_peak),
      .o_t0         (energy_t0)
  );

  // Fine CFO between the two peaks
  logic [NCO_W-1:0] cfo_wrapped;

  ane_fine_cfo #(
      .CORR_W(CORR_W)
  ) u_cfo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bw        (i_carrier.bw),
      .i_start     (solve_start),
      .i_second_vec(second_vec_r),
      .i_peak_vec  (peak_vec_r[sel_r]),
      .i_hyp_cfo   (hyp_cfo_r),
      .o_done      (solve_done),
      .o_offset    (cfo_wrapped)
  );

  // Verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sync.valid <= 1'b0;
      o_sync.found <= 1'b0;
      o_rssi_latch <= 1'b0;
    end else begin
      o_sync.valid <= solve_done || false_alarm;
      o_sync.found <= solve_done && confirm_r;
      o_rssi_latch <= decide && decide_confirm;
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

  // The choice and its compares are written for two hypotheses
  if (HYPS != 2) begin : g_hyps_check
    $error("ane_fine_timing: the choice takes two hypotheses, not %0d", HYPS);
  end

  // Assertions
`ifndef SYNTHESIS
  logic [SCNT_W-1:0] t0_lead;

  assign t0_lead = peak_pos_r[sel_r] - energy_t0;

  a_one_cycle_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_sync.valid |=> !o_sync.valid)
  else $error("ane_fine_timing: verdict held for two cycles");

  a_found_has_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sync.found |-> o_sync.valid)
  else $error("ane_fine_timing: found without a verdict");

  a_busy_until_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_busy && !(solve_done || false_alarm) |=> o_busy)
  else $error("ane_fine_timing: busy dropped without a verdict");

  logic [SCNT_W-1:0] tree_from_start;

  assign tree_from_start = tap_label - win_start_r;

  a_reference_before_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_busy && state_r == SEARCH && tap_valid |-> tree_from_start[SCNT_W-1])
  else $error("ane_fine_timing: window sample entered the correlators before the reference");

  a_energy_after_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) energy_take |-> second_have_r)
  else $error("ane_fine_timing: energy window ended before the second label");

  // T0 lies from W - 1 labels before the peak to N/16 after it
  logic [SCNT_W-1:0] energy_len;
  logic [SCNT_W-1:0] t0_from_first;
  logic [SCNT_W-1:0] energy_fed_label_r;
  logic [SCNT_W-1:0] energy_fed_offset;

  always_comb begin
    case (i_carrier.bw)
      BW_80:   energy_len = SCNT_W'(114);
      BW_160:  energy_len = SCNT_W'(227);
      default: energy_len = SCNT_W'(454);
    endcase
  end

  assign t0_from_first = energy_t0 - peak_pos_r[sel_r] + energy_len - 1'b1;

  a_t0_in_start_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      energy_take |-> t0_from_first <= energy_len - 1'b1 + SCNT_W'(n_fft >> 4))
  else $error("ane_fine_timing: T0 %0d labels before the peak", signed'(t0_lead));

  // The result needs the second metric of label p + N + N/16 + W - 1 + M/2 - 1
  // (M = N/64), which comes with the primary of N/8 labels later
  always_ff @(posedge i_clk) begin
    if (energy_valid) begin
      energy_fed_label_r <= metric_label_r;
    end
  end

  assign energy_fed_offset = energy_fed_label_r - energy_peak;

  a_energy_after_last_label :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      energy_take |-> energy_fed_offset >= lag_n_r + SCNT_W'(n_fft >> 4) + energy_len - 1'b1
      + SCNT_W'(n_fft >> 7) - 1'b1 + SCNT_W'(n_fft >> 3) && !energy_fed_offset[SCNT_W-1])
  else $error("ane_fine_timing: T0 decided %0d labels after its peak", energy_fed_offset);

  // Peak label of the energy result behind t0_r, taken in this search
  logic t0_taken_r;
  logic [SCNT_W-1:0] t0_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == IDLE && i_det.valid)) begin
      t0_taken_r <= 1'b0;
    end else if (energy_take) begin
      t0_taken_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (energy_take) begin
      t0_peak_r <= energy_peak;
    end
  end

  a_solve_on_present_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SOLVE |-> t0_taken_r && t0_peak_r == peak_pos_r[sel_r])
  else $error("ane_fine_timing: T0 of peak %0d, choice at %0d", t0_peak_r, peak_pos_r[sel_r]);

  a_choice_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEARCH |-> sel_r == (peak_val_r[1] > peak_val_r[0]))
  else $error("ane_fine_timing: choice differs from the larger held peak");

  a_restart_ahead_of_labels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_search && metric_valid_r |-> run_from_label[SCNT_W-1])
  else $error("ane_fine_timing: run end arrived after its labels were searched");

  a_other_hypothesis_near_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != IDLE && sel_r |-> alt_en)
  else $error("ane_fine_timing: other hypothesis chosen away from the wrap");

  // No label passes the chosen peak's second label before it is taken
  logic [SCNT_W-1:0] past_second;

  assign past_second = metric_label_r - second_pos_r[sel_r];

  a_second_label_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_step && peak_found && !second_have_r |-> past_second[SCNT_W-1] || past_second == '0)
  else $error("ane_fine_timing: search went past the second label of its peak");

  // The level verdict taken with the second label is that of the present peak,
  // q[p] 2^(2 sh) N >= 512 A P worked out here in full
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned LEVEL_SCALE = 512;

  int unsigned level_shift;
  longint unsigned level_scaled;
  longint unsigned level_left;
  longint unsigned level_right;

  always_comb begin
    level_shift = 0;
    for (int unsigned b = SCALE_W; b < METRIC_W; b++) begin
      if (sel_peak_val[b]) begin
        level_shift = b - SCALE_W + 1;
      end
    end
    level_scaled = longint'(sel_peak_val) >> level_shift;
    level_left   = ((level_scaled * level_scaled) << (2 * level_shift)) * longint'(n_fft);
    level_right  = longint'(LEVEL_SCALE) * longint'(active_ants_r) * longint'(det_power_r);
  end

  a_level_of_present_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_take |-> peak_loud == (level_left >= level_right))
  else $error("ane_fine_timing: level verdict not that of the peak at %0d", peak_pos_r[sel_r]);

  // The floor verdict taken with the second label is that of the present peak,
  // q[p] >= 2 F with F summed here from the chosen metric of every label
  // p + N/4 .. p + 3N/4 - 1 that the search has seen since the choice
  localparam int unsigned SCALE_MAX = 65535;
  localparam int unsigned CLEAR_FLOORS = 2;

  logic [SCNT_W-1:0] floor_offset;
  logic floor_label;
  longint unsigned floor_shifted;
  longint unsigned floor_scaled;
  longint unsigned floor_sum_r;
  longint unsigned floor_labels_r;
  longint unsigned floor_mean;
  logic floor_clear;

  assign floor_offset = metric_label_r - peak_pos_r[sel_r];
  assign floor_label = floor_offset >= SCNT_W'(n_fft >> 2)
      && floor_offset < SCNT_W'(n_fft >> 2) * 3;
  assign floor_shifted = longint'(sel_metric) >> level_shift;
  assign floor_scaled = floor_shifted > longint'(SCALE_MAX) ? longint'(SCALE_MAX) : floor_shifted;
  assign floor_mean = floor_sum_r / (longint'(n_fft) >> 1);
  assign floor_clear = level_scaled * level_scaled >= longint'(CLEAR_FLOORS) * floor_mean;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == IDLE && i_det.valid) || restart_search || choice_moves) begin
      floor_sum_r <= '0;
      floor_labels_r <= '0;
    end else if (search_step && peak_found && floor_label) begin
      floor_sum_r <= floor_sum_r + floor_scaled * floor_scaled;
      floor_labels_r <= floor_labels_r + 1'b1;
    end
  end

  a_floor_of_present_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_take |-> floor_labels_r == (longint'(n_fft) >> 1) && peak_clear == floor_clear)
  else $error("ane_fine_timing: floor verdict not that of the peak at %0d", peak_pos_r[sel_r]);
`endif

endmodule
