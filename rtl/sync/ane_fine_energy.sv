// Energy rule, level test and floor test of fine timing. The chosen metric is
// scaled by the bit length of its peak and squared, and the excess over a clip
// level (from the sidelobe floor and the peak) is summed over a running window
// of W labels. The latest window start that holds 15/16 of the largest window
// energy is T0. The scaled square of the peak itself, shifted back by its
// scale, is also weighed against the detector's power sum for the level test,
// and against twice the floor for the floor test.
module ane_fine_energy
  import ane_pkg::*;
#(
    parameter int unsigned METRIC_W = 23
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  bw_e                    i_bw,
    input  logic [     SCNT_W-1:0] i_lag_n,
    input  logic                   i_valid,
    input  logic [     SCNT_W-1:0] i_label,
    input  logic [   METRIC_W-1:0] i_metric,
    input  logic [   METRIC_W-1:0] i_peak_val,
    input  logic [     SCNT_W-1:0] i_peak_pos,
    input  logic [DET_POWER_W-1:0] i_det_power,
    input  logic [  ANT_CNT_W-1:0] i_active_ants,
    output logic                   o_loud,
    output logic                   o_clear,
    output logic                   o_done,
    output logic [     SCNT_W-1:0] o_peak,
    output logic [     SCNT_W-1:0] o_t0
);

  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = $clog2(METRIC_W - SCALE_W + 1);
  localparam int unsigned SQUARE_W = 2 * SCALE_W;
  localparam int unsigned FLOOR_SUM_W = SQUARE_W + FFT_LOG2_MAX - 1;
  localparam int unsigned CLIP_W = SQUARE_W + 2;
  localparam int unsigned CLIP_FLOORS_LOG2 = 2;
  localparam int unsigned PEAK_CLIP_LOG2 = 4;
  localparam int unsigned CLEAR_FLOORS_LOG2 = 1;
  localparam int unsigned LEVEL_SCALE_LOG2 = 9;
  localparam int unsigned LEVEL_SHIFT_MAX = 2 * (METRIC_W - SCALE_W) + FFT_LOG2_MAX
      - LEVEL_SCALE_LOG2;
  localparam int unsigned LEVEL_SHIFT_W = $clog2(LEVEL_SHIFT_MAX + 1);
  localparam int unsigned LEVEL_W = SQUARE_W + LEVEL_SHIFT_MAX;
  localparam int unsigned ANT_POWER_W = DET_POWER_W + $clog2(N_ANT);
  localparam int unsigned ENERGY_W = SQUARE_W + 8;
  localparam int unsigned ENERGY_X16_W = ENERGY_W + 4;
  localparam int unsigned WIN_MAX = 74;
  localparam int unsigned WIN_LEN_W = $clog2(WIN_MAX + 1);
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned SIZE_W = 12;

  typedef logic [METRIC_W-1:0] metric_t;

  // Numerology of the live carrier
  logic [LOG2_W-1:0] log2_n;
  logic [SIZE_W-1:0] n_fft;
  logic [WIN_LEN_W-1:0] energy_len;
  logic [WIN_LEN_W-1:0] energy_len_r;
  logic [SCNT_W-1:0] floor_first_r;
  logic [SCNT_W-1:0] floor_end_r;
  logic [SCNT_W-1:0] energy_first_r;
  logic [SCNT_W-1:0] energy_last_r;
  logic [SCNT_W-1:0] energy_full_r;

  assign log2_n = fft_log2(i_bw);
  assign n_fft  = fft_size(i_bw);

  // Energy window, the delay-spread limit of CP 1/16 plus one
  always_comb begin
    case (i_bw)
      BW_80:   energy_len = WIN_LEN_W'(19);
      BW_160:  energy_len = WIN_LEN_W'(37);
      default: energy_len = WIN_LEN_W'(WIN_MAX);
    endcase
  end

  // Label offsets from the peak: floor span, energy span, first complete window
  always_ff @(posedge i_clk) begin
    energy_len_r <= energy_len;
    floor_first_r <= SCNT_W'(n_fft >> 2);
    floor_end_r <= SCNT_W'(n_fft >> 2) * 3;
    energy_first_r <= SCNT_W'(n_fft) - SCNT_W'(energy_len) + 1'b1;
    energy_last_r <= SCNT_W'(n_fft) + SCNT_W'(energy_len) - 1'b1;
    energy_full_r <= SCNT_W'(n_fft);
  end

  // Labels enter one cycle behind the peak registers
  logic ev_valid_r;
  logic [SCNT_W-1:0] ev_label_r;
  metric_t ev_metric_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_label_r  <= i_label;
    ev_metric_r <= i_metric;
  end

  // Scale from the bit length of the chosen peak
  logic [ SHIFT_W-1:0] shift;
  logic [ SHIFT_W-1:0] shift_r;
  logic [ SHIFT_W-1:0] scaled_shift_r;
  logic [ SCALE_W-1:0] peak_scaled_r;
  logic [SQUARE_W-1:0] peak_square_r;

  always_comb begin
    shift = '0;
    for (int unsigned b = SCALE_W; b < METRIC_W; b++) begin
      if (i_peak_val[b]) begin
        shift = SHIFT_W'(b - SCALE_W + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= shift;
    scaled_shift_r <= shift_r;
    peak_scaled_r <= SCALE_W'(i_peak_val >> shift_r);
    peak_square_r <= SQUARE_W'(peak_scaled_r) * SQUARE_W'(peak_scaled_r);
  end

  // Level test, q[p] 2^(2 sh) N >= 512 A P. N is 512 or more, so we drop the
  // 512 from both sides and shift q[p] left by 2 sh + log2 N - 9. The shift
  // and the compare take a stage each, and the verdict settles five cycles
  // after the peak, long before its second label. The shifted square
  // saturates at the width of A P, which it then exceeds, so the compare
  // stays exact.
  logic [LEVEL_SHIFT_W-1:0] level_shift_r;
  logic [ANT_POWER_W-1:0] level_power_r;
  logic [LEVEL_W-1:0] level_shifted;
  logic [ANT_POWER_W-1:0] level_square_r;
  logic loud_r;

  assign level_shifted = LEVEL_W'(peak_square_r) << level_shift_r;

  always_ff @(posedge i_clk) begin
    level_shift_r <= (LEVEL_SHIFT_W'(scaled_shift_r) << 1) + LEVEL_SHIFT_W'(log2_n)
        - LEVEL_SHIFT_W'(LEVEL_SCALE_LOG2);
    level_power_r <= ANT_POWER_W'(i_det_power) * ANT_POWER_W'(i_active_ants);
    level_square_r <= |level_shifted[LEVEL_W-1:ANT_POWER_W] ? '1 : ANT_POWER_W'(level_shifted);
    loud_r <= level_square_r >= level_power_r;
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
    e1_offset_r <= ev_label_r - i_peak_pos;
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
  logic [SQUARE_W-1:0] floor_mean;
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

  assign floor_mean = SQUARE_W'(floor_sum_r >> (log2_n - 1'b1));
  assign floor_clip = CLIP_W'(floor_mean) << CLIP_FLOORS_LOG2;
  assign peak_clip  = CLIP_W'(peak_square_r >> PEAK_CLIP_LOG2);

  always_ff @(posedge i_clk) begin
    clip_r <= floor_clip > peak_clip ? floor_clip : peak_clip;
    if (e2_valid_r && e2_peak_r) begin
      floor_sum_r <= '0;
    end else if (e2_valid_r && e2_floor_r) begin
      floor_sum_r <= floor_sum_r + FLOOR_SUM_W'(e2_square_r);
    end
  end

  // Floor test, q[p] >= 2 F. F is the mean of N/2 squares below 2^32, so its
  // 32 bits lose nothing. The verdict settles five cycles after the label
  // p + 3N/4 - 1 arrives, N/4 labels before p + N.
  logic [SQUARE_W:0] floor_twice;
  logic clear_r;

  assign floor_twice = (SQUARE_W + 1)'(floor_mean) << CLEAR_FLOORS_LOG2;

  always_ff @(posedge i_clk) begin
    clear_r <= (SQUARE_W + 1)'(peak_square_r) >= floor_twice;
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
  logic [SCNT_W-1:0] e4_label_r;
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
    e4_label_r <= e3_label_r;
    e4_start_r <= e3_label_r - i_lag_n - SCNT_W'(energy_len_r) + 1'b1;
  end

  // Stage 5: the energy times 15 for the next compares
  logic e5_valid_r;
  logic e5_ready_r;
  logic e5_peak_r;
  logic e5_last_r;
  logic [SCNT_W-1:0] e5_label_r;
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
    e5_label_r <= e4_label_r;
    e5_start_r <= e4_start_r;
    e5_energy_r <= window_sum_r;
    e5_energy_x15_r <= (ENERGY_X16_W'(window_sum_r) << 4) - ENERGY_X16_W'(window_sum_r);
  end

  // Stage 6: largest energy and the latest start within 15/16 of it
  logic [ENERGY_W-1:0] energy_max_r;
  logic [ENERGY_X16_W-1:0] energy_max_x15_r;
  logic [SCNT_W-1:0] energy_start_r;
  logic [SCNT_W-1:0] energy_peak_r;
  logic energy_done_r;
  logic energy_above;
  logic energy_near;

  assign energy_above = e5_energy_r > energy_max_r;
  assign energy_near  = (ENERGY_X16_W'(e5_energy_r) << 4) >= energy_max_x15_r;

  always_ff @(posedge i_clk) begin
    if (e5_valid_r && e5_peak_r) begin
      energy_max_r <= '0;
      energy_max_x15_r <= '0;
      energy_peak_r <= e5_label_r;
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

  // The level shift assumes N of 512 or more
  if (32'(fft_log2(BW_80)) < LEVEL_SCALE_LOG2) begin : g_level_shift_check
    $error("ane_fine_energy: level test needs N of at least 2^%0d", LEVEL_SCALE_LOG2);
  end

  // The peak goes with the result, so the caller can tell a result of an earlier peak
  assign o_loud = loud_r;
  assign o_clear = clear_r;
  assign o_done = energy_done_r;
  assign o_peak = energy_peak_r;
  assign o_t0 = energy_start_r;

  // Assertions
`ifndef SYNTHESIS
  // Labels into the running sum since the last peak
  logic sum_open_r;
  logic [SCNT_W-1:0] sum_label_r;
  logic [SCNT_W-1:0] e2_offset_r;
  logic [SCNT_W-1:0] e3_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_open_r <= 1'b0;
    end else if (e3_valid_r && e3_peak_r) begin
      sum_open_r <= 1'b0;
    end else if (e3_step) begin
      sum_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    e2_offset_r <= e1_offset_r;
    e3_offset_r <= e2_offset_r;
    if (e3_step) begin
      sum_label_r <= e3_label_r;
    end
  end

  // The sum holds the last W labels only if every label enters once and in order
  a_sum_labels_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e3_step && sum_open_r |-> e3_label_r == sum_label_r + 1'b1)
  else $error("ane_fine_energy: label %0d into the sum out of order", $sampled(e3_label_r));

  a_sum_starts_at_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e3_step && !sum_open_r |-> e3_offset_r == energy_first_r)
  else $error("ane_fine_energy: sum starts %0d labels after the peak", $sampled(e3_offset_r));

  // The floor of the present peak is complete before its energy span enters
  logic floor_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (e2_valid_r && e2_peak_r)) begin
      floor_done_r <= 1'b0;
    end else if (e2_valid_r && e2_offset_r == floor_end_r - 1'b1) begin
      floor_done_r <= 1'b1;
    end
  end

  a_floor_before_energy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e2_valid_r && e2_offset_r == energy_first_r |-> floor_done_r)
  else $error("ane_fine_energy: energy span before the floor of its peak");
`endif

endmodule
