// Packet detector. We correlate each live sample with the one N/16 samples
// earlier, sum over the active antennas and keep running sums of that
// correlation C and of the power P over the last N/16 samples. A sample
// qualifies when |C| >= thr * P and P lies above a floor far below the
// lowest input level, and a run of qualifying samples longer than
// the plateau setting reports a detection with the coarse CFO taken from the
// angle of C on the detecting sample. The end of the detecting run is reported
// as well, because fine timing uses it to skip the guard before the LTF, and so
// is P on the detecting sample, against which fine timing weighs the LTF peak.
module ane_pkt_det
  import ane_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  carrier_t                     i_carrier,
    input  live_t                        i_live,
    input  logic                         i_arm,
    input  logic                         i_restart,
    input  logic     [ DET_THRESH_W-1:0] i_thresh,
    input  logic     [DET_PLATEAU_W-1:0] i_plateau,
    output det_t                         o_det,
    output logic     [  DET_POWER_W-1:0] o_det_power,
    output logic                         o_run_end,
    output logic     [       SCNT_W-1:0] o_run_end_cnt
);

  // Sizes
  localparam int unsigned LAG_LOG2 = 4;
  localparam int unsigned LAG_MAX = FFT_N_MAX >> LAG_LOG2;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned PLATEAU_LOG2 = 7;
  localparam int unsigned POWER_FLOOR_LOG2 = 6;
  localparam int unsigned LAG_LOG2_DROP = 4;
  localparam int unsigned CFO_SHIFT_W = 5;
  localparam int unsigned CFO_SHIFT_BASE = NCO_W - ANGLE_W + LAG_LOG2;
  localparam int unsigned CMUL_LAT = 2;
  localparam int unsigned LAG_AW = $clog2(LAG_MAX);
  localparam int unsigned FILL_W = LAG_AW + 1;
  localparam int unsigned ANT_W = N_ANT * 2 * SAMPLE_W;
  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned TERM_C_W = PROD_W + 2;
  localparam int unsigned TERM_P_W = 2 * SAMPLE_W + 2;
  localparam int unsigned TERM_W = 2 * TERM_C_W + TERM_P_W;
  localparam int unsigned ACC_C_W = TERM_C_W + LAG_AW;
  localparam int unsigned ACC_P_W = TERM_P_W + LAG_AW;
  localparam int unsigned MAG_DROP = 8;
  localparam int unsigned CORDIC_W = ACC_C_W - MAG_DROP;
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned CORDIC_LAT = CORDIC_ITER + 3;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned LHS_W = CORDIC_W + 1 + MAG_DROP + THRESH_W;
  localparam int unsigned RHS_W = ACC_P_W + THRESH_W;
  localparam int unsigned RUN_W = 12;

  // Stages from i_live to o_det
  localparam int unsigned INPUT_LAT = 1;
  localparam int unsigned LAG_LINE_LAT = 1;
  localparam int unsigned ANT_SUM_LAT = 1;
  localparam int unsigned WINDOW_LINE_LAT = 1;
  localparam int unsigned ACC_LAT = 1;
  localparam int unsigned THRESH_PROD_LAT = 1;
  localparam int unsigned COMPARE_LAT = 1;
  localparam int unsigned OUTPUT_LAT = 1;
  localparam int unsigned LATENCY = INPUT_LAT + LAG_LINE_LAT + CMUL_LAT + ANT_SUM_LAT
      + WINDOW_LINE_LAT + ACC_LAT + CORDIC_LAT + THRESH_PROD_LAT + COMPARE_LAT + OUTPUT_LAT;
  localparam int unsigned SIDE_W = SCNT_W + ACC_P_W;

  typedef struct packed {
    logic signed [TERM_C_W-1:0] c_re;
    logic signed [TERM_C_W-1:0] c_im;
    logic [TERM_P_W-1:0] p;
  } term_t;

  // Carrier numerology
  logic [LAG_AW:0] lag;
  logic [LOG2_W-1:0] log2_n;
  bw_e bw_r;
  logic restart;

  assign log2_n = fft_log2(i_carrier.bw);
  assign lag = (LAG_AW + 1)'(fft_size(i_carrier.bw) >> LAG_LOG2);

  // A bandwidth change restarts the averages even before the restart pulse arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bw_r <= BW_80;
    end else begin
      bw_r <= i_carrier.bw;
    end
  end

  assign restart = i_restart || bw_r != i_carrier.bw;

  // Input register with antenna mask
  logic live_valid_r;
  logic [SCNT_W-1:0] live_cnt_r;
  ant12_t live_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
    end else begin
      live_valid_r <= i_live.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    live_cnt_r <= i_live.cnt;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      live_s_r[a] <= i_carrier.ant_mask[a] ? i_live.s[a] : '0;
    end
  end

  // Lag delay line. The read runs one entry ahead of the write, so a cycle
  // never reads the word it writes. The next sample needs the word four or
  // five cycles later at 80 MHz, and the macros do not hold their read data,
  // so we keep a copy from the cycle after the read.
  logic [LAG_AW-1:0] ptr_a_r;
  logic [LAG_AW-1:0] ptr_a_inc_r;
  logic [LAG_AW-1:0] ptr_a_nxt;
  logic [FILL_W-1:0] fill_a_r;
  logic [ANT_W-1:0] lag_rd_data;
  logic lag_rd_pend_r;
  logic [ANT_W-1:0] lag_word_r;
  logic [ANT_W-1:0] lag_word;
  logic a_valid_r;
  logic [SCNT_W-1:0] a_cnt_r;
  ant12_t a_s_r;
  ant12_t a_old_r;

  assign ptr_a_nxt = live_valid_r ? ptr_a_inc_r : ptr_a_r;

  ane_ram_1r1w #(
      .DEPTH(LAG_MAX),
      .WIDTH(ANT_W)
  ) u_lag_ram (
      .i_clk    (i_clk),
      .i_wr_en  (live_valid_r),
      .i_wr_addr(ptr_a_r),
      .i_wr_data(ANT_W'(live_s_r)),
      .i_rd_en  (live_valid_r),
      .i_rd_addr(ptr_a_nxt),
      .o_rd_data(lag_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      ptr_a_r <= '0;
      ptr_a_inc_r <= LAG_AW'(1);
      fill_a_r <= '0;
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= live_valid_r;
      ptr_a_r <= ptr_a_nxt;
      ptr_a_inc_r <= ((LAG_AW + 1)'(ptr_a_nxt) == lag - 1'b1) ? '0 : ptr_a_nxt + 1'b1;
      if (live_valid_r && fill_a_r < lag) begin
        fill_a_r <= fill_a_r + 1'b1;
      end
    end
  end

  // Copy of the word read ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_rd_pend_r <= 1'b0;
    end else begin
      lag_rd_pend_r <= live_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lag_rd_pend_r) begin
      lag_word_r <= lag_rd_data;
    end
  end

  assign lag_word = lag_rd_pend_r ? lag_rd_data : lag_word_r;

  // Until the line has wrapped once its words are stale, so they read as zero
  always_ff @(posedge i_clk) begin
    a_cnt_r <= live_cnt_r;
    a_s_r   <= live_s_r;
    a_old_r <= (fill_a_r >= lag) ? ant12_t'(lag_word) : ant12_t'('0);
  end

  // Correlation and power per antenna
  logic signed [PROD_W-1:0] corr_re[N_ANT];
  logic signed [PROD_W-1:0] corr_im[N_ANT];
  logic [2*SAMPLE_W-1:0] square_re_r[N_ANT];
  logic [2*SAMPLE_W-1:0] square_im_r[N_ANT];
  logic [2*SAMPLE_W:0] power_r[N_ANT];

  for (genvar a = 0; a < N_ANT; a++) begin : g_ant
    ane_cmul #(
        .A_W   (SAMPLE_W),
        .B_W   (SAMPLE_W),
        .OUT_W (PROD_W),
        .SHIFT (0),
        .CONJ_B(1'b1)
    ) u_corr (
        .i_clk (i_clk),
        .i_a_re(a_s_r[a].re),
        .i_a_im(a_s_r[a].im),
        .i_b_re(a_old_r[a].re),
        .i_b_im(a_old_r[a].im),
        .o_p_re(corr_re[a]),
        .o_p_im(corr_im[a])
    );

    always_ff @(posedge i_clk) begin
      square_re_r[a] <= unsigned'((2 * SAMPLE_W)'(a_s_r[a].re * a_s_r[a].re));
      square_im_r[a] <= unsigned'((2 * SAMPLE_W)'(a_s_r[a].im * a_s_r[a].im));
      power_r[a] <= (2 * SAMPLE_W + 1)'(square_re_r[a]) + (2 * SAMPLE_W + 1)'(square_im_r[a]);
    end
  end

  // Valid and count alongside the products
  logic [CMUL_LAT-1:0] prod_valid_r;
  logic [SCNT_W-1:0] prod_cnt_r[CMUL_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      prod_valid_r <= '0;
    end else begin
      prod_valid_r <= {prod_valid_r[CMUL_LAT-2:0], a_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    prod_cnt_r[0] <= a_cnt_r;
    for (int unsigned i = 1; i < CMUL_LAT; i++) begin
      prod_cnt_r[i] <= prod_cnt_r[i-1];
    end
  end

  // Sum over antennas
  term_t term_sum;
  term_t term_r;
  logic term_valid_r;
  logic [SCNT_W-1:0] term_cnt_r;

  always_comb begin
    term_sum = '0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      term_sum.c_re = term_sum.c_re + TERM_C_W'(corr_re[a]);
      term_sum.c_im = term_sum.c_im + TERM_C_W'(corr_im[a]);
      term_sum.p = term_sum.p + TERM_P_W'(power_r[a]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= prod_valid_r[CMUL_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    term_r <= term_sum;
    term_cnt_r <= prod_cnt_r[CMUL_LAT-1];
  end

  // Window delay line for the terms that leave the running sums, read ahead
  // and copied like the lag line
  logic [LAG_AW-1:0] ptr_b_r;
  logic [LAG_AW-1:0] ptr_b_inc_r;
  logic [LAG_AW-1:0] ptr_b_nxt;
  logic [FILL_W:0] fill_b_r;
  logic [TERM_W-1:0] window_rd_data;
  logic window_rd_pend_r;
  logic [TERM_W-1:0] window_word_r;
  logic [TERM_W-1:0] window_word;
  logic b_valid_r;
  logic b_ready_r;
  logic [SCNT_W-1:0] b_cnt_r;
  term_t b_term_r;
  term_t b_old_r;

  assign ptr_b_nxt = term_valid_r ? ptr_b_inc_r : ptr_b_r;

  ane_ram_1r1w #(
      .DEPTH(LAG_MAX),
      .WIDTH(TERM_W)
  ) u_window_ram (
      .i_clk    (i_clk),
      .i_wr_en  (term_valid_r),
      .i_wr_addr(ptr_b_r),
      .i_wr_data(TERM_W'(term_r)),
      .i_rd_en  (term_valid_r),
      .i_rd_addr(ptr_b_nxt),
      .o_rd_data(window_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      ptr_b_r <= '0;
      ptr_b_inc_r <= LAG_AW'(1);
      fill_b_r <= '0;
      b_valid_r <= 1'b0;
      b_ready_r <= 1'b0;
    end else begin
      b_valid_r <= term_valid_r;
      ptr_b_r <= ptr_b_nxt;
      ptr_b_inc_r <= ((LAG_AW + 1)'(ptr_b_nxt) == lag - 1'b1) ? '0 : ptr_b_nxt + 1'b1;
      if (term_valid_r) begin
        b_ready_r <= fill_b_r >= (FILL_W + 1)'(2 * lag - 1'b1);
        if (fill_b_r < (FILL_W + 1)'(2 * lag)) begin
          fill_b_r <= fill_b_r + 1'b1;
        end
      end
    end
  end

  // Copy of the word read ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_rd_pend_r <= 1'b0;
    end else begin
      window_rd_pend_r <= term_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_rd_pend_r) begin
      window_word_r <= window_rd_data;
    end
  end

  assign window_word = window_rd_pend_r ? window_rd_data : window_word_r;

  always_ff @(posedge i_clk) begin
    b_cnt_r  <= term_cnt_r;
    b_term_r <= term_r;
    b_old_r  <= (fill_b_r >= (FILL_W + 1)'(lag)) ? term_t'(window_word) : term_t'('0);
  end

  // Running sums
  logic signed [ACC_C_W-1:0] acc_re_r;
  logic signed [ACC_C_W-1:0] acc_im_r;
  logic [ACC_P_W-1:0] acc_p_r;
  logic acc_valid_r;
  logic acc_ready_r;
  logic [SCNT_W-1:0] acc_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
      acc_p_r <= '0;
      acc_valid_r <= 1'b0;
      acc_ready_r <= 1'b0;
    end else begin
      acc_valid_r <= b_valid_r;
      acc_ready_r <= b_ready_r;
      if (b_valid_r) begin
        acc_re_r <= acc_re_r + ACC_C_W'(b_term_r.c_re) - ACC_C_W'(b_old_r.c_re);
        acc_im_r <= acc_im_r + ACC_C_W'(b_term_r.c_im) - ACC_C_W'(b_old_r.c_im);
        acc_p_r  <= acc_p_r + ACC_P_W'(b_term_r.p) - ACC_P_W'(b_old_r.p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    acc_cnt_r <= b_cnt_r;
  end

  // Magnitude and angle of C
  logic mag_valid;
  logic [CORDIC_W:0] mag;
  logic signed [ANGLE_W-1:0] angle;
  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;
  logic [CORDIC_LAT-1:0] ready_pipe_r;
  logic side_ready;
  logic [ACC_P_W-1:0] side_p;
  logic [SCNT_W-1:0] side_cnt;

  ane_cordic_vec #(
      .IN_W(CORDIC_W),
      .ITER(CORDIC_ITER)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(acc_valid_r),
      .i_x    (CORDIC_W'(acc_re_r >>> MAG_DROP)),
      .i_y    (CORDIC_W'(acc_im_r >>> MAG_DROP)),
      .o_valid(mag_valid),
      .o_mag  (mag),
      .o_angle(angle)
  );

  assign side_in = {acc_p_r, acc_cnt_r};

  ane_delay #(
      .WIDTH(SIDE_W),
      .DELAY(CORDIC_LAT)
  ) u_side_delay (
      .i_clk(i_clk),
      .i_d  (side_in),
      .o_q  (side_out)
  );

  assign {side_p, side_cnt} = side_out;

  // The ready flag has its own pipe with reset, so a restart also clears the words in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      ready_pipe_r <= '0;
    end else begin
      ready_pipe_r <= {ready_pipe_r[CORDIC_LAT-2:0], acc_valid_r && acc_ready_r};
    end
  end

  assign side_ready = ready_pipe_r[CORDIC_LAT-1];

  // Threshold products
  logic cmp_valid_r;
  logic cmp_ready_r;
  logic [LHS_W-1:0] cmp_lhs_r;
  logic [RHS_W-1:0] cmp_rhs_r;
  logic [SCNT_W-1:0] cmp_cnt_r;
  logic signed [ANGLE_W-1:0] cmp_angle_r;
  logic [THRESH_W-1:0] thresh_r;
  logic [ACC_P_W-1:0] power_floor_r;
  logic cmp_power_r;
  logic [ACC_P_W-1:0] cmp_power_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      cmp_valid_r <= 1'b0;
      cmp_ready_r <= 1'b0;
    end else begin
      cmp_valid_r <= mag_valid;
      cmp_ready_r <= mag_valid && side_ready;
    end
  end

  // Power floor, a mean of 64 per sample over the N/16 samples. Near-silent input (the
  // gaps between PPDUs at the lowest input level quantize to almost all zeros) would
  // otherwise qualify with C and P both at or near zero.
  always_ff @(posedge i_clk) begin
    power_floor_r <= ACC_P_W'(1) << (POWER_FLOOR_LOG2 + 32'(log2_n) - LAG_LOG2_DROP);
    cmp_power_r   <= side_p >= power_floor_r;
  end

  always_ff @(posedge i_clk) begin
    thresh_r <= i_thresh;
    cmp_lhs_r <= LHS_W'(mag) << (MAG_DROP + THRESH_W);
    cmp_rhs_r <= RHS_W'(side_p) * RHS_W'(thresh_r);
    cmp_cnt_r <= side_cnt;
    cmp_angle_r <= angle;
    cmp_power_sum_r <= side_p;
  end

  // Compare
  logic above_valid_r;
  logic above_r;
  logic [SCNT_W-1:0] above_cnt_r;
  logic signed [ANGLE_W-1:0] above_angle_r;
  logic [ACC_P_W-1:0] above_power_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      above_valid_r <= 1'b0;
      above_r <= 1'b0;
    end else begin
      above_valid_r <= cmp_valid_r;
      above_r <= cmp_valid_r && cmp_ready_r && cmp_power_r && cmp_lhs_r >= LHS_W'(cmp_rhs_r);
    end
  end

  always_ff @(posedge i_clk) begin
    above_cnt_r <= cmp_cnt_r;
    above_angle_r <= cmp_angle_r;
    above_power_sum_r <= cmp_power_sum_r;
  end

  // Plateau qualification
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] plateau_samples_r;
  logic fired_r;
  logic detect;

  always_ff @(posedge i_clk) begin
    plateau_samples_r <= RUN_W'(i_plateau) << (log2_n - LOG2_W'(PLATEAU_LOG2));
  end

  assign detect = above_valid_r && above_r && run_r >= plateau_samples_r && !fired_r && i_arm;

  // A run that has not fired counts only samples judged while armed, so an arm in the
  // middle or at the end of an STF never fires on samples seen before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      run_r   <= '0;
      fired_r <= 1'b0;
    end else if (!i_arm && !fired_r) begin
      run_r <= '0;
    end else if (above_valid_r) begin
      if (!above_r) begin
        run_r   <= '0;
        fired_r <= 1'b0;
      end else begin
        if (run_r != '1) begin
          run_r <= run_r + 1'b1;
        end
        if (detect) begin
          fired_r <= 1'b1;
        end
      end
    end
  end

  // End of the detecting run, at its first sample that does not qualify
  logic run_end;

  assign run_end = above_valid_r && !above_r && fired_r && !restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_run_end <= 1'b0;
    end else begin
      o_run_end <= run_end;
    end
  end

  always_ff @(posedge i_clk) begin
    o_run_end_cnt <= above_cnt_r;
  end

  // Detection record, CFO per sample is the angle over N/16 samples, and P of the
  // detecting sample for the level test of fine timing
  logic [NCO_W-1:0] coarse_cfo;

  assign coarse_cfo = unsigned'(NCO_W'(above_angle_r))
      << (CFO_SHIFT_W'(CFO_SHIFT_BASE) - CFO_SHIFT_W'(log2_n));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_det.valid <= 1'b0;
    end else begin
      o_det.valid <= detect;
    end
  end

  always_ff @(posedge i_clk) begin
    o_det.cnt <= above_cnt_r;
    o_det.coarse_cfo <= coarse_cfo;
    o_det_power <= DET_POWER_W'(above_power_sum_r);
  end

  // The power sum leaves at the width fine timing takes
  if (ACC_P_W != DET_POWER_W) begin : g_power_width_check
    $error("ane_pkt_det: power sum of %0d bits, port of %0d", ACC_P_W, DET_POWER_W);
  end

  // Assertions
`ifndef SYNTHESIS
  // The disable condition reads current values, so a check that compares
  // cycles also needs the reset high on its earlier edge: i_rst_n where it
  // starts, and this flop where it looks back.
  logic sva_past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_past_valid_r <= 1'b0;
    end else begin
      sva_past_valid_r <= 1'b1;
    end
  end

  // Live samples and the CORDIC input traced alongside the pipeline
  logic [LATENCY-1:0] live_valid_trace_r;
  logic [SCNT_W-1:0] live_cnt_trace_r[LATENCY];
  logic [CORDIC_LAT-1:0] cordic_valid_trace_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_trace_r   <= '0;
      cordic_valid_trace_r <= '0;
    end else begin
      live_valid_trace_r   <= {live_valid_trace_r[LATENCY-2:0], i_live.valid};
      cordic_valid_trace_r <= {cordic_valid_trace_r[CORDIC_LAT-2:0], acc_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    live_cnt_trace_r[0] <= i_live.cnt;
    for (int unsigned i = 1; i < LATENCY; i++) begin
      live_cnt_trace_r[i] <= live_cnt_trace_r[i-1];
    end
  end

  // The count of a detection or run end is that of the live sample LATENCY cycles before
  a_det_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_det.valid |-> live_valid_trace_r[LATENCY-1] && o_det.cnt == live_cnt_trace_r[LATENCY-1])
  else $error("ane_pkt_det: detection not %0d cycles after its sample", LATENCY);

  a_run_end_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_end |-> live_valid_trace_r[LATENCY-1]
      && o_run_end_cnt == live_cnt_trace_r[LATENCY-1])
  else $error("ane_pkt_det: run end not %0d cycles after its sample", LATENCY);

  // The side delay and the ready pipe assume this CORDIC latency
  a_cordic_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mag_valid == cordic_valid_trace_r[CORDIC_LAT-1])
  else $error("ane_pkt_det: CORDIC result not %0d cycles after its input", CORDIC_LAT);

  a_lag_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_valid_r |-> ptr_a_nxt != ptr_a_r)
  else $error("ane_pkt_det: lag line read and write meet at address %0d", ptr_a_r);

  a_window_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_valid_r |-> ptr_b_nxt != ptr_b_r)
  else $error("ane_pkt_det: window line read and write meet at address %0d", ptr_b_r);

  // Rings of the last LAG_MAX samples and terms since the restart
  ant12_t lag_ring_r[LAG_MAX];
  term_t window_ring_r[LAG_MAX];
  logic [LAG_AW-1:0] lag_ring_ptr_r;
  logic [LAG_AW-1:0] window_ring_ptr_r;
  logic [FILL_W-1:0] lag_seen_r;
  logic [FILL_W-1:0] window_seen_r;
  ant12_t lag_expect_r;
  term_t window_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      lag_ring_ptr_r <= '0;
      window_ring_ptr_r <= '0;
      lag_seen_r <= '0;
      window_seen_r <= '0;
    end else begin
      if (live_valid_r) begin
        lag_ring_ptr_r <= lag_ring_ptr_r + 1'b1;
        if (lag_seen_r != FILL_W'(LAG_MAX)) begin
          lag_seen_r <= lag_seen_r + 1'b1;
        end
      end
      if (term_valid_r) begin
        window_ring_ptr_r <= window_ring_ptr_r + 1'b1;
        if (window_seen_r != FILL_W'(LAG_MAX)) begin
          window_seen_r <= window_seen_r + 1'b1;
        end
      end
    end
  end

  // The sample lag entries back, or zero before there is one
  always_ff @(posedge i_clk) begin
    if (live_valid_r) begin
      lag_ring_r[lag_ring_ptr_r] <= live_s_r;
      lag_expect_r <= (lag_seen_r >= lag) ? lag_ring_r[lag_ring_ptr_r-LAG_AW'(lag)] : '0;
    end
    if (term_valid_r) begin
      window_ring_r[window_ring_ptr_r] <= term_r;
      window_expect_r <= (window_seen_r >= lag) ?
          window_ring_r[window_ring_ptr_r-LAG_AW'(lag)] : '0;
    end
  end

  a_lag_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_valid_r |-> a_old_r == lag_expect_r)
  else $error("ane_pkt_det: lag line word is not the sample %0d back", lag);

  a_window_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> b_old_r == window_expect_r)
  else $error("ane_pkt_det: window line word is not the term %0d back", lag);

  a_one_cycle_det :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_det.valid |=> !o_det.valid)
  else $error("ane_pkt_det: detection held for two cycles");

  a_one_cycle_run_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_run_end |=> !o_run_end)
  else $error("ane_pkt_det: run end held for two cycles");

  a_det_power_above_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_det.valid |-> o_det_power >= DET_POWER_W'(power_floor_r))
  else $error("ane_pkt_det: detection with a power sum below the floor");

  a_run_end_after_det :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_det.valid |-> !o_run_end)
  else $error("ane_pkt_det: run end together with its detection");

  a_det_on_plateau :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_past_valid_r && o_det.valid |-> $past(
      above_r && run_r >= plateau_samples_r && i_arm
  ))
  else $error("ane_pkt_det: detection without a qualified plateau");

  a_pointers_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart |-> (LAG_AW + 1)'(ptr_a_r) < lag && (LAG_AW + 1)'(ptr_b_r) < lag)
  else $error("ane_pkt_det: delay line pointer beyond the lag");

  a_lag_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lag <= (LAG_AW + 1)'(LAG_MAX))
  else $error("ane_pkt_det: lag beyond the delay line");

  a_term_from_live_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_past_valid_r && a_valid_r |-> $past(
      live_valid_r && !restart
  ))
  else $error("ane_pkt_det: term without a live sample since the restart");

  a_run_clear_while_disarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_arm && !fired_r |=> run_r == '0)
  else $error("ane_pkt_det: run kept while disarmed");
`endif

endmodule
