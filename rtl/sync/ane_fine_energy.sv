// Energy rule, level test and floor test of fine timing. Both metrics are
// scaled by the bit length of the primary peak, the primary is delayed by N/8
// labels to meet the second metric of the same label, and the lesser of the
// two is squared. Its excess over a clip level (from its own floor and its
// peak) counts only where the N/64 labels around it hold a share of the
// floor each (16, 8, 5 or 3 32nds for one to four active antennas), and the
// kept excess is summed over a running window of W labels on the second LTF
// copy. The latest window start that holds 31/32 of the largest window energy
// (15/16 at 320 MHz) is T0. The primary peak's scaled square, shifted back
// by its scale, is weighed against the detector's power sum for the level
// test, and against twice the primary floor for the floor test.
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
    input  logic [   METRIC_W-1:0] i_metric2,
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
  localparam int unsigned CLIP_W = SQUARE_W + 1;
  localparam int unsigned CLIP_FLOORS_LOG2 = 1;
  localparam int unsigned PEAK_CLIP_LOG2 = 4;
  localparam int unsigned CLEAR_FLOORS_LOG2 = 1;
  localparam int unsigned LEVEL_SCALE_LOG2 = 9;
  localparam int unsigned LEVEL_SHIFT_MAX = 2 * (METRIC_W - SCALE_W) + FFT_LOG2_MAX
      - LEVEL_SCALE_LOG2;
  localparam int unsigned LEVEL_SHIFT_W = $clog2(LEVEL_SHIFT_MAX + 1);
  localparam int unsigned LEVEL_W = SQUARE_W + LEVEL_SHIFT_MAX;
  localparam int unsigned ANT_POWER_W = DET_POWER_W + $clog2(N_ANT);
  localparam int unsigned WIN_MAX = 454;
  localparam int unsigned WIN_LEN_W = $clog2(WIN_MAX + 1);
  localparam int unsigned ENERGY_W = SQUARE_W + WIN_LEN_W;
  localparam int unsigned CHOICE_LOG2 = 5;
  localparam int unsigned CHOICE_W = ENERGY_W + CHOICE_LOG2;
  localparam int unsigned RUN_MAX = FFT_N_MAX / 64;
  localparam int unsigned RUN_SHARE_LOG2 = 6;
  localparam int unsigned RUN_SUM_W = SQUARE_W + $clog2(RUN_MAX);
  localparam int unsigned DENSE_NUM_ONE = 16;
  localparam int unsigned DENSE_NUM_TWO = 8;
  localparam int unsigned DENSE_NUM_THREE = 5;
  localparam int unsigned DENSE_NUM_FOUR = 3;
  localparam int unsigned DENSE_NUM_MAX = DENSE_NUM_ONE;
  localparam int unsigned DENSE_DEN_LOG2 = 5;
  localparam int unsigned DENSE_W = SQUARE_W + $clog2(DENSE_NUM_MAX) + $clog2(RUN_MAX);
  localparam int unsigned DENSE_X32_W = RUN_SUM_W + DENSE_DEN_LOG2;
  localparam int unsigned LAG2_MAX = FFT_N_MAX / 8;
  localparam int unsigned LAG2_AW = $clog2(LAG2_MAX);
  localparam int unsigned RING_LABELS = 2 ** $clog2(WIN_MAX + 1);
  localparam int unsigned RING_DEPTH = RING_LABELS / 2;
  localparam int unsigned RING_AW = $clog2(RING_DEPTH);
  localparam int unsigned RING_W = 2 * SQUARE_W;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned SIZE_W = 12;

  typedef logic [METRIC_W-1:0] metric_t;

  // Numerology of the live carrier
  logic [LOG2_W-1:0] log2_n;
  logic [SIZE_W-1:0] n_fft;
  logic [WIN_LEN_W-1:0] energy_len;
  logic [SCNT_W-1:0] lag2_r;
  logic [SCNT_W-1:0] floor_first_r;
  logic [SCNT_W-1:0] floor_end_r;
  logic [SCNT_W-1:0] run_first_r;
  logic [SCNT_W-1:0] run_drop_r;
  logic [SCNT_W-1:0] centre_lag_r;
  logic [SCNT_W-1:0] ring_lag_r;
  logic [SCNT_W-1:0] start_lag_r;
  logic [SCNT_W-1:0] energy_first_r;
  logic [SCNT_W-1:0] energy_last_r;
  logic [SCNT_W-1:0] energy_full_r;

  assign log2_n = fft_log2(i_bw);
  assign n_fft  = fft_size(i_bw);

  // Energy window, the delay-spread limit of CP 1/4 plus one
  always_comb begin
    case (i_bw)
      BW_80:   energy_len = WIN_LEN_W'(114);
      BW_160:  energy_len = WIN_LEN_W'(227);
      default: energy_len = WIN_LEN_W'(WIN_MAX);
    endcase
  end

  // Label offsets from the peak, all counted on the label whose clipped square
  // enters the run sum. The window takes the square M/2 - 1 labels back, once
  // its run of M = N/64 labels is complete.
  logic [SCNT_W-1:0] half_run;

  assign half_run = SCNT_W'(n_fft >> 7);

  always_ff @(posedge i_clk) begin
    lag2_r <= SCNT_W'(n_fft >> 3);
    floor_first_r <= SCNT_W'(n_fft >> 2);
    floor_end_r <= SCNT_W'(n_fft >> 2) * 3;
    run_first_r <= SCNT_W'(n_fft) - SCNT_W'(energy_len) + 1'b1 - half_run;
    run_drop_r <= SCNT_W'(n_fft) - SCNT_W'(energy_len) + 1'b1 + half_run;
    centre_lag_r <= half_run - 1'b1;
    ring_lag_r <= SCNT_W'(energy_len) + half_run - 1'b1;
    start_lag_r <= SCNT_W'(energy_len) + half_run - SCNT_W'(2);
    energy_first_r <= SCNT_W'(n_fft) - SCNT_W'(energy_len) + half_run;
    energy_last_r <= SCNT_W'(n_fft) + SCNT_W'(n_fft >> 4) + SCNT_W'(energy_len) + half_run
        - SCNT_W'(2);
    energy_full_r <= SCNT_W'(n_fft) + half_run - 1'b1;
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

  // Labels enter one cycle behind the peak registers
  logic ev_valid_r;
  logic [SCNT_W-1:0] ev_label_r;
  metric_t ev_metric_r;
  metric_t ev_metric2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_label_r   <= i_label;
    ev_metric_r  <= i_metric;
    ev_metric2_r <= i_metric2;
  end

  // Stage 1: both metrics scaled, offsets from the peak of the label and of
  // the label N/8 back. The scale comes straight from the peak registers,
  // which already hold a peak found on this label.
  metric_t ev_shifted;
  metric_t ev_shifted2;
  logic s1_valid_r;
  logic [SCNT_W-1:0] s1_label_r;
  logic [SCNT_W-1:0] s1_pair_label_r;
  logic [SCNT_W-1:0] s1_offset_r;
  logic [SCNT_W-1:0] s1_pair_offset_r;
  logic [SCALE_W-1:0] s1_scaled_r;
  logic [SCALE_W-1:0] s1_scaled2_r;

  assign ev_shifted  = ev_metric_r >> shift;
  assign ev_shifted2 = ev_metric2_r >> shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= ev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_label_r <= ev_label_r;
    s1_pair_label_r <= ev_label_r - lag2_r;
    s1_offset_r <= ev_label_r - i_peak_pos;
    s1_pair_offset_r <= ev_label_r - lag2_r - i_peak_pos;
    s1_scaled_r <= |ev_shifted[METRIC_W-1:SCALE_W] ? '1 : SCALE_W'(ev_shifted);
    s1_scaled2_r <= |ev_shifted2[METRIC_W-1:SCALE_W] ? '1 : SCALE_W'(ev_shifted2);
  end

  // Primary scaled metric, delayed by N/8 labels. The entry N/8 back is read
  // one stage before the present label is written, so the read never meets
  // a write of its address, even at a delay of the full depth.
  logic [LAG2_AW-1:0] lag2_rd_addr;
  logic [SCALE_W-1:0] lag2_scaled;

  assign lag2_rd_addr = LAG2_AW'(ev_label_r) - LAG2_AW'(lag2_r);

  ane_ram_1r1w #(
      .DEPTH(LAG2_MAX),
      .WIDTH(SCALE_W)
  ) u_lag2_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s1_valid_r),
      .i_wr_addr(s1_label_r[LAG2_AW-1:0]),
      .i_wr_data(s1_scaled_r),
      .i_rd_en  (ev_valid_r),
      .i_rd_addr(lag2_rd_addr),
      .o_rd_data(lag2_scaled)
  );

  // Ring of the kept squares of the last W labels, two labels to a word. The
  // entry that leaves the window is read four stages ahead of the write, so a
  // read never meets a write of its word.
  logic [RING_AW:0] old_label;
  logic ring_wr_en;
  logic [RING_W-1:0] ring_rd_data;
  logic [SQUARE_W-1:0] ring_low_r;
  logic [SCNT_W-1:0] b5_window_label_r;
  logic [SQUARE_W-1:0] b5_kept_r;
  logic b5_step;

  assign old_label = (RING_AW + 1)'(s1_pair_label_r - ring_lag_r);

  ane_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ring_wr_en),
      .i_wr_addr(b5_window_label_r[RING_AW:1]),
      .i_wr_data({b5_kept_r, ring_low_r}),
      .i_rd_en  (s1_valid_r),
      .i_rd_addr(old_label[RING_AW:1]),
      .o_rd_data(ring_rd_data)
  );

  // Stage 2: primary square, the square of the lesser metric N/8 back, and
  // where the labels lie
  logic a2_valid_r;
  logic [SQUARE_W-1:0] a2_square_r;
  logic a2_peak_r;
  logic a2_floor_r;
  logic [SCALE_W-1:0] lesser;
  logic b2_valid_r;
  logic [SCNT_W-1:0] b2_label_r;
  logic [SQUARE_W-1:0] b2_square_r;
  logic b2_old_high_r;
  logic b2_peak_r;
  logic b2_floor_r;
  logic b2_run_r;
  logic b2_run_drop_r;
  logic b2_energy_r;
  logic b2_full_r;
  logic b2_drop_r;
  logic b2_last_r;

  assign lesser = lag2_scaled < s1_scaled2_r ? lag2_scaled : s1_scaled2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a2_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      a2_valid_r <= s1_valid_r;
      b2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a2_square_r <= SQUARE_W'(s1_scaled_r) * SQUARE_W'(s1_scaled_r);
    a2_peak_r <= s1_offset_r == '0;
    a2_floor_r <= s1_offset_r >= floor_first_r && s1_offset_r < floor_end_r;
    b2_label_r <= s1_pair_label_r;
    b2_square_r <= SQUARE_W'(lesser) * SQUARE_W'(lesser);
    b2_old_high_r <= old_label[0];
    b2_peak_r <= s1_pair_offset_r == '0;
    b2_floor_r <= s1_pair_offset_r >= floor_first_r && s1_pair_offset_r < floor_end_r;
    b2_run_r <= s1_pair_offset_r >= run_first_r && s1_pair_offset_r <= energy_last_r;
    b2_run_drop_r <= s1_pair_offset_r >= run_drop_r;
    b2_energy_r <= s1_pair_offset_r >= energy_first_r && s1_pair_offset_r <= energy_last_r;
    b2_full_r <= s1_pair_offset_r >= energy_full_r;
    b2_drop_r <= s1_pair_offset_r > energy_full_r;
    b2_last_r <= s1_pair_offset_r == energy_last_r;
  end

  // Primary floor sum
  logic [FLOOR_SUM_W-1:0] floor_sum_r;
  logic [SQUARE_W-1:0] floor_mean;

  assign floor_mean = SQUARE_W'(floor_sum_r >> (log2_n - 1'b1));

  always_ff @(posedge i_clk) begin
    if (a2_valid_r && a2_peak_r) begin
      floor_sum_r <= '0;
    end else if (a2_valid_r && a2_floor_r) begin
      floor_sum_r <= floor_sum_r + FLOOR_SUM_W'(a2_square_r);
    end
  end

  // Floor test, q[p] >= 2 F on the primary metric. F is the mean of N/2
  // squares below 2^32, so its 32 bits lose nothing. The verdict settles a
  // few cycles after the label p + 3N/4 - 1 arrives, N/4 labels before p + N.
  logic [SQUARE_W:0] floor_twice;
  logic clear_r;

  assign floor_twice = (SQUARE_W + 1)'(floor_mean) << CLEAR_FLOORS_LOG2;

  always_ff @(posedge i_clk) begin
    clear_r <= (SQUARE_W + 1)'(peak_square_r) >= floor_twice;
  end

  // Floor of the lesser metric, the clip max(2 Fm, q[p] / 16) and the run
  // level D(A) M Fm. Both settle three cycles after the last floor label, at
  // least N/4 - W - M/2 + 2 labels (12 at 80 MHz) before the first label of
  // the span.
  logic [FLOOR_SUM_W-1:0] lesser_sum_r;
  logic [SQUARE_W-1:0] lesser_peak_r;
  logic [SQUARE_W-1:0] lesser_mean_r;
  logic [CLIP_W-1:0] floor_clip;
  logic [CLIP_W-1:0] peak_clip;
  logic [CLIP_W-1:0] clip_r;
  logic [DENSE_W-1:0] dense_floor;
  logic [DENSE_W-1:0] dense_level_r;
  logic [LOG2_W-1:0] run_log2;

  assign run_log2 = log2_n - LOG2_W'(RUN_SHARE_LOG2);

  // Run share D(A) by the active antenna count, a shift and at most one add
  always_comb begin
    case (i_active_ants)
      ANT_CNT_W'(1): dense_floor = DENSE_W'(lesser_mean_r) * DENSE_W'(DENSE_NUM_ONE);
      ANT_CNT_W'(2): dense_floor = DENSE_W'(lesser_mean_r) * DENSE_W'(DENSE_NUM_TWO);
      ANT_CNT_W'(3): dense_floor = DENSE_W'(lesser_mean_r) * DENSE_W'(DENSE_NUM_THREE);
      default:       dense_floor = DENSE_W'(lesser_mean_r) * DENSE_W'(DENSE_NUM_FOUR);
    endcase
  end

  assign floor_clip = CLIP_W'(lesser_mean_r) << CLIP_FLOORS_LOG2;
  assign peak_clip  = CLIP_W'(lesser_peak_r >> PEAK_CLIP_LOG2);

  always_ff @(posedge i_clk) begin
    if (b2_valid_r && b2_peak_r) begin
      lesser_sum_r  <= '0;
      lesser_peak_r <= b2_square_r;
    end else if (b2_valid_r && b2_floor_r) begin
      lesser_sum_r <= lesser_sum_r + FLOOR_SUM_W'(b2_square_r);
    end
  end

  always_ff @(posedge i_clk) begin
    lesser_mean_r <= SQUARE_W'(lesser_sum_r >> (log2_n - 1'b1));
    clip_r <= floor_clip > peak_clip ? floor_clip : peak_clip;
    dense_level_r <= dense_floor << run_log2;
  end

  // Stage 3: excess over the clip and the square that leaves the window
  logic b3_valid_r;
  logic [SCNT_W-1:0] b3_label_r;
  logic [SQUARE_W-1:0] b3_excess_r;
  logic [SQUARE_W-1:0] b3_old_r;
  logic b3_peak_r;
  logic b3_run_r;
  logic b3_run_drop_r;
  logic b3_energy_r;
  logic b3_full_r;
  logic b3_drop_r;
  logic b3_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b3_valid_r <= 1'b0;
    end else begin
      b3_valid_r <= b2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b3_label_r <= b2_label_r;
    b3_excess_r <= CLIP_W'(b2_square_r) > clip_r ? SQUARE_W'(CLIP_W'(b2_square_r) - clip_r) : '0;
    b3_old_r <= b2_old_high_r ? ring_rd_data[RING_W-1:SQUARE_W] : ring_rd_data[SQUARE_W-1:0];
    b3_peak_r <= b2_peak_r;
    b3_run_r <= b2_run_r;
    b3_run_drop_r <= b2_run_drop_r;
    b3_energy_r <= b2_energy_r;
    b3_full_r <= b2_full_r;
    b3_drop_r <= b2_drop_r;
    b3_last_r <= b2_last_r;
  end

  // Line of the last 32 excesses. The run sum drops the one M labels back,
  // and the window takes the one M/2 - 1 labels back, whose run is then
  // complete.
  logic b3_run_step;
  logic [SQUARE_W-1:0] run_line_r[RUN_MAX];
  logic [SQUARE_W-1:0] run_leaving;
  logic [SQUARE_W-1:0] run_centre;

  assign b3_run_step = b3_valid_r && b3_run_r;

  always_ff @(posedge i_clk) begin
    if (b3_run_step) begin
      run_line_r[0] <= b3_excess_r;
      for (int unsigned i = 1; i < RUN_MAX; i++) begin
        run_line_r[i] <= run_line_r[i-1];
      end
    end
  end

  always_comb begin
    case (i_bw)
      BW_80: begin
        run_leaving = run_line_r[RUN_MAX/4-1];
        run_centre  = run_line_r[RUN_MAX/8-2];
      end
      BW_160: begin
        run_leaving = run_line_r[RUN_MAX/2-1];
        run_centre  = run_line_r[RUN_MAX/4-2];
      end
      default: begin
        run_leaving = run_line_r[RUN_MAX-1];
        run_centre  = run_line_r[RUN_MAX/2-2];
      end
    endcase
  end

  // Run sum G over the M labels from M/2 before the centre to M/2 - 1 after
  // it. M squares below 2^32 need 5 bits more.
  logic [RUN_SUM_W-1:0] run_sum_r;

  always_ff @(posedge i_clk) begin
    if (b3_valid_r && b3_peak_r) begin
      run_sum_r <= '0;
    end else if (b3_run_step) begin
      run_sum_r <= run_sum_r + RUN_SUM_W'(b3_excess_r)
          - (b3_run_drop_r ? RUN_SUM_W'(run_leaving) : '0);
    end
  end

  // Stage 4: the excess of the run's centre
  logic b4_valid_r;
  logic [SCNT_W-1:0] b4_label_r;
  logic [SQUARE_W-1:0] b4_centre_r;
  logic [SQUARE_W-1:0] b4_old_r;
  logic b4_peak_r;
  logic b4_energy_r;
  logic b4_full_r;
  logic b4_drop_r;
  logic b4_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b4_valid_r <= 1'b0;
    end else begin
      b4_valid_r <= b3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b4_label_r  <= b3_label_r;
    b4_centre_r <= run_centre;
    b4_old_r    <= b3_old_r;
    b4_peak_r   <= b3_peak_r;
    b4_energy_r <= b3_energy_r;
    b4_full_r   <= b3_full_r;
    b4_drop_r   <= b3_drop_r;
    b4_last_r   <= b3_last_r;
  end

  // Stage 5: the centre's excess kept where 32 G >= D(A) M Fm
  logic dense;
  logic b5_valid_r;
  logic [SCNT_W-1:0] b5_label_r;
  logic [SQUARE_W-1:0] b5_old_r;
  logic b5_peak_r;
  logic b5_energy_r;
  logic b5_full_r;
  logic b5_drop_r;
  logic b5_last_r;

  assign dense = (DENSE_X32_W'(run_sum_r) << DENSE_DEN_LOG2) >= DENSE_X32_W'(dense_level_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b5_valid_r <= 1'b0;
    end else begin
      b5_valid_r <= b4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b5_label_r <= b4_label_r;
    b5_window_label_r <= b4_label_r - centre_lag_r;
    b5_kept_r <= dense ? b4_centre_r : '0;
    b5_old_r <= b4_old_r;
    b5_peak_r <= b4_peak_r;
    b5_energy_r <= b4_energy_r;
    b5_full_r <= b4_full_r;
    b5_drop_r <= b4_drop_r;
    b5_last_r <= b4_last_r;
  end

  // Ring write, an even label waits for the odd one after it
  assign b5_step = b5_valid_r && b5_energy_r;
  assign ring_wr_en = b5_step && b5_window_label_r[0];

  always_ff @(posedge i_clk) begin
    if (b5_step && !b5_window_label_r[0]) begin
      ring_low_r <= b5_kept_r;
    end
  end

  // Running sum over the last W labels of the energy span. W squares below
  // 2^32 need 9 bits more.
  logic [ENERGY_W-1:0] window_sum_r;

  always_ff @(posedge i_clk) begin
    if (b5_valid_r && b5_peak_r) begin
      window_sum_r <= '0;
    end else if (b5_step) begin
      window_sum_r <= window_sum_r + ENERGY_W'(b5_kept_r) - (b5_drop_r ? ENERGY_W'(b5_old_r) : '0);
    end
  end

  // Stage 6: the window sum of the start W - 1 + N labels before the centre
  logic b6_valid_r;
  logic b6_ready_r;
  logic b6_peak_r;
  logic b6_last_r;
  logic [SCNT_W-1:0] b6_label_r;
  logic [SCNT_W-1:0] b6_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b6_valid_r <= 1'b0;
    end else begin
      b6_valid_r <= b5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b6_ready_r <= b5_step && b5_full_r;
    b6_peak_r  <= b5_peak_r;
    b6_last_r  <= b5_last_r;
    b6_label_r <= b5_label_r;
    b6_start_r <= b5_label_r - i_lag_n - start_lag_r;
  end

  // Stage 7: the energy times 31 (30 at 320 MHz) for the next compares
  logic [CHOICE_W-1:0] energy_x32;
  logic [CHOICE_W-1:0] energy_less;
  logic b7_valid_r;
  logic b7_ready_r;
  logic b7_peak_r;
  logic b7_last_r;
  logic b7_nonzero_r;
  logic [SCNT_W-1:0] b7_label_r;
  logic [SCNT_W-1:0] b7_start_r;
  logic [ENERGY_W-1:0] b7_energy_r;
  logic [CHOICE_W-1:0] b7_energy_near_r;

  assign energy_x32  = CHOICE_W'(window_sum_r) << CHOICE_LOG2;
  assign energy_less = i_bw == BW_320 ? CHOICE_W'(window_sum_r) << 1 : CHOICE_W'(window_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b7_valid_r <= 1'b0;
    end else begin
      b7_valid_r <= b6_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b7_ready_r <= b6_ready_r;
    b7_peak_r <= b6_peak_r;
    b7_last_r <= b6_last_r;
    b7_nonzero_r <= window_sum_r != '0;
    b7_label_r <= b6_label_r;
    b7_start_r <= b6_start_r;
    b7_energy_r <= window_sum_r;
    b7_energy_near_r <= energy_x32 - energy_less;
  end

  // Stage 8: largest energy and the latest start with 32 E >= 31 Emax (30
  // Emax at 320 MHz, the rule's 15/16). T0 stays on the peak while every
  // window is empty.
  logic [ENERGY_W-1:0] energy_max_r;
  logic [CHOICE_W-1:0] energy_max_near_r;
  logic [SCNT_W-1:0] energy_start_r;
  logic [SCNT_W-1:0] energy_peak_r;
  logic energy_done_r;
  logic energy_above;
  logic energy_near;

  assign energy_above = b7_energy_r > energy_max_r;
  assign energy_near = b7_nonzero_r && (CHOICE_W'(b7_energy_r) << CHOICE_LOG2) >= energy_max_near_r;

  always_ff @(posedge i_clk) begin
    if (b7_valid_r && b7_peak_r) begin
      energy_max_r <= '0;
      energy_max_near_r <= '0;
      energy_peak_r <= b7_label_r;
      energy_start_r <= b7_label_r;
    end else if (b7_valid_r && b7_ready_r) begin
      if (energy_above) begin
        energy_max_r <= b7_energy_r;
        energy_max_near_r <= b7_energy_near_r;
      end
      if (energy_above || energy_near) begin
        energy_start_r <= b7_start_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_done_r <= 1'b0;
    end else begin
      energy_done_r <= b7_valid_r && b7_ready_r && b7_last_r;
    end
  end

  // The level shift assumes N of 512 or more
  if (32'(fft_log2(BW_80)) < LEVEL_SCALE_LOG2) begin : g_level_shift_check
    $error("ane_fine_energy: level test needs N of at least 2^%0d", LEVEL_SCALE_LOG2);
  end

  // The ring must hold a whole window and the label ahead of it
  if (RING_LABELS < WIN_MAX + 2) begin : g_ring_check
    $error("ane_fine_energy: ring of %0d labels for a window of %0d", RING_LABELS, WIN_MAX);
  end

  // The taps of the run line follow M = N/64 at each carrier
  localparam int unsigned RUN_80 = 32'(fft_size(BW_80)) >> RUN_SHARE_LOG2;
  localparam int unsigned RUN_160 = 32'(fft_size(BW_160)) >> RUN_SHARE_LOG2;
  localparam int unsigned RUN_320 = 32'(fft_size(BW_320)) >> RUN_SHARE_LOG2;

  if (RUN_80 != RUN_MAX / 4 || RUN_160 != RUN_MAX / 2 || RUN_320 != RUN_MAX) begin : g_run_check
    $error("ane_fine_energy: run line of %0d labels for runs of N/64", RUN_MAX);
  end

  // The peak goes with the result, so the caller can tell a result of an earlier peak
  assign o_loud = loud_r;
  assign o_clear = clear_r;
  assign o_done = energy_done_r;
  assign o_peak = energy_peak_r;
  assign o_t0 = energy_start_r;

  // Assertions
`ifndef SYNTHESIS
  // Label of every delayed entry, to check that the two metrics meet
  logic [SCNT_W-1:0] lag2_label_r[LAG2_MAX];
  logic [SCNT_W-1:0] lag2_label_rd_r;

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      lag2_label_r[s1_label_r[LAG2_AW-1:0]] <= s1_label_r;
    end
    if (ev_valid_r) begin
      lag2_label_rd_r <= lag2_label_r[lag2_rd_addr];
    end
  end

  a_lag2_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_pair_offset_r <= energy_last_r |-> lag2_label_rd_r == s1_pair_label_r)
  else $error("ane_fine_energy: primary of label %0d delayed N/8", $sampled(lag2_label_rd_r));

  // Labels into the run sum and into the window sum since the last peak
  logic run_open_r;
  logic window_open_r;
  logic [SCNT_W-1:0] run_label_r;
  logic [SCNT_W-1:0] window_label_r;
  logic [SCNT_W-1:0] a2_offset_r;
  logic [SCNT_W-1:0] b2_offset_r;
  logic [SCNT_W-1:0] b3_offset_r;
  logic [SCNT_W-1:0] b4_offset_r;
  logic [SCNT_W-1:0] b5_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_open_r <= 1'b0;
      window_open_r <= 1'b0;
    end else begin
      if (b3_valid_r && b3_peak_r) begin
        run_open_r <= 1'b0;
      end else if (b3_run_step) begin
        run_open_r <= 1'b1;
      end
      if (b5_valid_r && b5_peak_r) begin
        window_open_r <= 1'b0;
      end else if (b5_step) begin
        window_open_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    a2_offset_r <= s1_offset_r;
    b2_offset_r <= s1_pair_offset_r;
    b3_offset_r <= b2_offset_r;
    b4_offset_r <= b3_offset_r;
    b5_offset_r <= b4_offset_r;
    if (b3_run_step) begin
      run_label_r <= b3_label_r;
    end
    if (b5_step) begin
      window_label_r <= b5_window_label_r;
    end
  end

  // The line and both sums hold the labels they should only if every label
  // enters once and in order
  a_run_labels_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b3_run_step && run_open_r |-> b3_label_r == run_label_r + 1'b1)
  else $error("ane_fine_energy: label %0d into the run sum out of order", $sampled(b3_label_r));

  a_run_starts_at_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b3_run_step && !run_open_r |-> b3_offset_r == run_first_r)
  else $error("ane_fine_energy: run sum starts %0d labels after the peak", $sampled(b3_offset_r));

  a_sum_labels_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b5_step && window_open_r |-> b5_window_label_r == window_label_r + 1'b1)
  else $error("ane_fine_energy: label %0d into the sum out of order", $sampled(b5_window_label_r));

  a_sum_starts_at_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b5_step && !window_open_r |-> b5_offset_r == energy_first_r)
  else $error("ane_fine_energy: sum starts %0d labels after the peak", $sampled(b5_offset_r));

  // Labels along the run line, to check its taps
  logic [SCNT_W-1:0] run_label_line_r  [RUN_MAX];
  logic [SCNT_W-1:0] run_leaving_label;
  logic [SCNT_W-1:0] run_centre_label;

  always_ff @(posedge i_clk) begin
    if (b3_run_step) begin
      run_label_line_r[0] <= b3_label_r;
      for (int unsigned i = 1; i < RUN_MAX; i++) begin
        run_label_line_r[i] <= run_label_line_r[i-1];
      end
    end
  end

  assign run_leaving_label = run_label_line_r[2*half_run-1];
  assign run_centre_label  = run_label_line_r[centre_lag_r-1];

  a_run_drops_m_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b3_run_step && b3_run_drop_r |-> run_leaving_label == b3_label_r - (half_run << 1))
  else $error("ane_fine_energy: run sum drops label %0d", $sampled(run_leaving_label));

  a_window_takes_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b3_valid_r && b3_energy_r |-> run_centre_label == b3_label_r - centre_lag_r)
  else $error("ane_fine_energy: window takes label %0d", $sampled(run_centre_label));

  // Both floors of the present peak are complete, and the clip and the run
  // level have settled, before its span enters
  localparam int unsigned CLIP_SETTLE = 2;

  logic floor_done_r;
  logic lesser_done_r;
  logic [CLIP_SETTLE-1:0] clip_settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (a2_valid_r && a2_peak_r)) begin
      floor_done_r <= 1'b0;
    end else if (a2_valid_r && a2_offset_r == floor_end_r - 1'b1) begin
      floor_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (b2_valid_r && b2_peak_r)) begin
      lesser_done_r <= 1'b0;
      clip_settle_r <= '0;
    end else begin
      if (b2_valid_r && b2_offset_r == floor_end_r - 1'b1) begin
        lesser_done_r <= 1'b1;
      end
      clip_settle_r <= {clip_settle_r[CLIP_SETTLE-2:0], lesser_done_r};
    end
  end

  // The run share needs a count of one to four antennas
  a_run_share_ants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b2_valid_r && b2_offset_r == run_first_r |-> i_active_ants >= ANT_CNT_W'(1)
      && i_active_ants <= ANT_CNT_W'(N_ANT))
  else $error("ane_fine_energy: run share for %0d active antennas", $sampled(i_active_ants));

  a_floor_before_energy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b2_valid_r && b2_offset_r == run_first_r |-> floor_done_r && clip_settle_r[CLIP_SETTLE-1])
  else $error("ane_fine_energy: energy span before the floor of its peak");

  // No read of the ring meets a write of its word in the energy span
  a_ring_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && ring_wr_en && s1_pair_offset_r <= energy_last_r
      |-> old_label[RING_AW:1] != b5_window_label_r[RING_AW:1])
  else
    $error(
        "ane_fine_energy: ring read and write of word %0d", $sampled(b5_window_label_r[RING_AW:1])
    );
`endif

endmodule
