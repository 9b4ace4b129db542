// Residual phase and slope of one symbol from its pilots, already combined
// over the streams and derotated by the prior. A coarse slope from neighbouring
// pilots, 30 tones apart, cannot wrap, and it picks the turn of the fine slope
// that pilots half the grid apart give with far less noise (the lag L is the
// same for every pair). A second pass over the stored pilots removes the fine
// slope and takes the common phase from their sum, and the result includes the
// prior.
module ane_track_est
  import ane_pkg::*;
#(
    parameter int unsigned Z_W = 19,
    parameter int unsigned PHASE_W = 40,
    parameter int unsigned CORDIC_ITER = 14,
    // Cycles from the last pilot in to the estimate out, less one a pilot for
    // the second pass. The default matches no pipeline, so the instance must
    // state the latency it plans for, and elaboration stops if it differs.
    parameter int unsigned LATENCY = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [  PILOT_IDX_W:0] i_n_pilots,
    input  logic signed [     TONE_W-1:0] i_pilot_low,
    input  logic signed [     TONE_W-1:0] i_data_low,
    input  logic                          i_valid,
    input  logic        [PILOT_IDX_W-1:0] i_pidx,
    input  logic signed [        Z_W-1:0] i_z_re,
    input  logic signed [        Z_W-1:0] i_z_im,
    input  logic        [    PHASE_W-1:0] i_prior_phase,
    input  logic        [    PHASE_W-1:0] i_prior_slope,
    output logic                          o_valid,
    output logic        [    PHASE_W-1:0] o_phase,
    output logic        [    PHASE_W-1:0] o_slope
);

  localparam int unsigned CORDIC_LATENCY = CORDIC_ITER + 3;
  localparam int unsigned PRODUCT_W = 2 * Z_W;
  localparam int unsigned ACC_W = PRODUCT_W + PILOT_IDX_W + 1;
  localparam int unsigned NORM_W = 24;
  localparam int unsigned NORM_SHIFT_W = 6;
  localparam int unsigned SUM_W = Z_W + PILOT_IDX_W + 1;
  localparam int unsigned PILOT_RAM_DEPTH = 1 << PILOT_IDX_W;
  localparam int unsigned PILOT_COUNT_W = PILOT_IDX_W + 1;
  localparam int unsigned ANGLE_TO_PHASE = PHASE_W - ANGLE_W;
  // round(2^40 / 30) per 2^16 of angle, scaled by 2^8 to keep precision
  localparam logic signed [28:0] INV_SPACING = 29'sd143165577;
  localparam int unsigned INV_SPACING_SHIFT = 8;
  localparam int unsigned LAG_W = 10;
  localparam int unsigned TURN_W = 24;
  localparam int unsigned INV_LAG_W = 22;
  localparam int unsigned INV_LAG_SHIFT = 12;
  localparam int unsigned FINE_STAGES = 5;

  // Pipeline from the last pilot in, as counted by a_latency: the neighbour
  // and half-grid sums, two normalize stages, the angle, the fine slope, the
  // pass start, the pass end, the rotation, the pilot sum, the phase angle
  // and the totals with the prior
  localparam int unsigned SUM_STAGES = 4;
  localparam int unsigned NORM_STAGES = 2;
  localparam int unsigned PASS_START_STAGES = 2;
  localparam int unsigned PASS_END_STAGES = 1;
  localparam int unsigned PILOT_SUM_STAGES = 1;
  localparam int unsigned TOTAL_STAGES = 3;
  localparam int unsigned PIPE_LATENCY = SUM_STAGES + NORM_STAGES + CORDIC_LATENCY + FINE_STAGES
      + PASS_START_STAGES + PASS_END_STAGES + CORDIC_LATENCY + PILOT_SUM_STAGES + CORDIC_LATENCY
      + TOTAL_STAGES;

  if (LATENCY != PIPE_LATENCY) begin : g_latency_check
    $error("ane_track_est: latency %0d planned, %0d in the pipeline", LATENCY, PIPE_LATENCY);
  end

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [ANGLE_W-1:0] signed_angle_t;

  // Half-grid lag 30 h + 4 tones for h pilots a side, and round(2^28 / lag)
  function automatic int unsigned lag_tones(int unsigned half);
    return 30 * half + 4;
  endfunction

  function automatic logic signed [INV_LAG_W-1:0] inverse_lag(int unsigned half);
    int unsigned lag;
    lag = lag_tones(half);
    return INV_LAG_W'(((32'd1 << 28) + lag / 2) / lag);
  endfunction

  localparam logic signed [INV_LAG_W-1:0] INV_LAG_16 = inverse_lag(8);
  localparam logic signed [INV_LAG_W-1:0] INV_LAG_32 = inverse_lag(16);
  localparam logic signed [INV_LAG_W-1:0] INV_LAG_64 = inverse_lag(32);

  // Neighbour products, skipping the pair across DC
  logic signed [Z_W-1:0] prev_re_r;
  logic signed [Z_W-1:0] prev_im_r;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic [1:0] use_pair_r;
  logic [1:0] load_pair_r;
  logic [2:0] last_pilot_r;
  logic [PILOT_IDX_W-1:0] pilot_mid;
  logic [PILOT_IDX_W-1:0] pilot_last;

  assign pilot_mid  = PILOT_IDX_W'(i_n_pilots >> 1);
  assign pilot_last = PILOT_IDX_W'(i_n_pilots - PILOT_COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_re_r <= i_z_re;
      prev_im_r <= i_z_im;
    end
  end

  ane_cmul #(
      .A_W   (Z_W),
      .B_W   (Z_W),
      .OUT_W (PRODUCT_W),
      .SHIFT (0),
      .CONJ_B(1'b1)
  ) u_neighbour (
      .i_clk (i_clk),
      .i_a_re(i_z_re),
      .i_a_im(i_z_im),
      .i_b_re(prev_re_r),
      .i_b_im(prev_im_r),
      .o_p_re(product_re),
      .o_p_im(product_im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_pair_r   <= '0;
      load_pair_r  <= '0;
      last_pilot_r <= '0;
    end else begin
      use_pair_r   <= {use_pair_r[0], i_valid && i_pidx != '0 && i_pidx != pilot_mid};
      load_pair_r  <= {load_pair_r[0], i_valid && i_pidx == PILOT_IDX_W'(1)};
      last_pilot_r <= {last_pilot_r[1:0], i_valid && i_pidx == pilot_last};
    end
  end

  // Product sum
  logic signed [ACC_W-1:0] pair_acc_r;
  logic pair_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_done_r <= 1'b0;
    end else begin
      pair_done_r <= last_pilot_r[1];
    end
  end

  logic signed [ACC_W-1:0] pair_acc_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_acc_r <= '0;
      pair_acc_im_r <= '0;
    end else if (load_pair_r[1]) begin
      pair_acc_r <= ACC_W'(product_re);
      pair_acc_im_r <= ACC_W'(product_im);
    end else if (use_pair_r[1]) begin
      pair_acc_r <= pair_acc_r + ACC_W'(product_re);
      pair_acc_im_r <= pair_acc_im_r + ACC_W'(product_im);
    end
  end

  // Half-grid products. The partner was written half a grid earlier and is
  // read back while the pilot is held in the neighbour register.
  logic lag_read;
  logic [PILOT_IDX_W-1:0] lag_read_idx;
  logic [2*Z_W-1:0] stored;
  logic signed [PRODUCT_W-1:0] lag_product_re;
  logic signed [PRODUCT_W-1:0] lag_product_im;
  logic [2:0] use_lag_r;
  logic [2:0] load_lag_r;
  logic signed [ACC_W-1:0] lag_acc_re_r;
  logic signed [ACC_W-1:0] lag_acc_im_r;
  logic lag_done_r;

  assign lag_read = i_valid && i_pidx >= pilot_mid;
  assign lag_read_idx = i_pidx - pilot_mid;

  ane_cmul #(
      .A_W   (Z_W),
      .B_W   (Z_W),
      .OUT_W (PRODUCT_W),
      .SHIFT (0),
      .CONJ_B(1'b1)
  ) u_half_grid (
      .i_clk (i_clk),
      .i_a_re(prev_re_r),
      .i_a_im(prev_im_r),
      .i_b_re(stored[2*Z_W-1:Z_W]),
      .i_b_im(stored[Z_W-1:0]),
      .o_p_re(lag_product_re),
      .o_p_im(lag_product_im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_lag_r    <= '0;
      load_lag_r   <= '0;
      lag_done_r   <= 1'b0;
      lag_acc_re_r <= '0;
      lag_acc_im_r <= '0;
    end else begin
      use_lag_r  <= {use_lag_r[1:0], lag_read};
      load_lag_r <= {load_lag_r[1:0], i_valid && i_pidx == pilot_mid};
      lag_done_r <= last_pilot_r[2];
      if (load_lag_r[2]) begin
        lag_acc_re_r <= ACC_W'(lag_product_re);
        lag_acc_im_r <= ACC_W'(lag_product_im);
      end else if (use_lag_r[2]) begin
        lag_acc_re_r <= lag_acc_re_r + ACC_W'(lag_product_re);
        lag_acc_im_r <= lag_acc_im_r + ACC_W'(lag_product_im);
      end
    end
  end

  // Normalize each sum for the angle, the half-grid one a cycle later
  logic [NORM_SHIFT_W-1:0] norm_shift_r;
  logic signed [ACC_W-1:0] norm_re_r;
  logic signed [ACC_W-1:0] norm_im_r;
  logic norm_valid_r;
  logic signed [NORM_W-1:0] angle_in_re_r;
  logic signed [NORM_W-1:0] angle_in_im_r;
  logic angle_in_valid_r;
  logic norm_lag_r;
  logic angle_in_lag_r;
  logic signed [ACC_W-1:0] sum_re;
  logic signed [ACC_W-1:0] sum_im;

  assign sum_re = lag_done_r ? lag_acc_re_r : pair_acc_r;
  assign sum_im = lag_done_r ? lag_acc_im_r : pair_acc_im_r;

  always_ff @(posedge i_clk) begin
    logic [ACC_W-1:0] magnitude;
    logic [NORM_SHIFT_W-1:0] top;
    magnitude = (sum_re ^ (sum_re >>> 1)) | (sum_im ^ (sum_im >>> 1));
    top = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (magnitude[i]) begin
        top = NORM_SHIFT_W'(i);
      end
    end
    norm_shift_r <= top > NORM_SHIFT_W'(NORM_W - 2) ? top - NORM_SHIFT_W'(NORM_W - 2) : '0;
    norm_re_r <= sum_re;
    norm_im_r <= sum_im;
  end

  always_ff @(posedge i_clk) begin
    angle_in_re_r <= NORM_W'(norm_re_r >>> norm_shift_r);
    angle_in_im_r <= NORM_W'(norm_im_r >>> norm_shift_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
      angle_in_valid_r <= 1'b0;
      norm_lag_r <= 1'b0;
      angle_in_lag_r <= 1'b0;
    end else begin
      norm_valid_r <= pair_done_r || lag_done_r;
      angle_in_valid_r <= norm_valid_r;
      norm_lag_r <= lag_done_r;
      angle_in_lag_r <= norm_lag_r;
    end
  end

  // Neighbour angle, then the half-grid angle a cycle later
  logic angle_valid;
  logic angle_is_lag;
  logic signed [ANGLE_W-1:0] angle;
  // Only the angle is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NORM_W:0] angle_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  ane_cordic_vec #(
      .IN_W(NORM_W),
      .ITER(CORDIC_ITER)
  ) u_slope_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(angle_in_valid_r),
      .i_x    (angle_in_re_r),
      .i_y    (angle_in_im_r),
      .o_valid(angle_valid),
      .o_mag  (angle_magnitude),
      .o_angle(angle)
  );

  ane_delay #(
      .WIDTH(1),
      .DELAY(CORDIC_LATENCY)
  ) u_angle_kind (
      .i_clk(i_clk),
      .i_d  (angle_in_lag_r),
      .o_q  (angle_is_lag)
  );

  // Coarse slope per tone from the neighbour angle over 30 tones
  logic signed [ANGLE_W+29-1:0] slope_scaled;
  phase_t coarse_slope_r;
  signed_angle_t lag_angle_r;

  assign slope_scaled = angle * INV_SPACING;

  always_ff @(posedge i_clk) begin
    if (angle_valid && !angle_is_lag) begin
      coarse_slope_r <= PHASE_W'(slope_scaled >>> INV_SPACING_SHIFT);
    end
    if (angle_valid && angle_is_lag) begin
      lag_angle_r <= angle;
    end
  end

  // Fine slope: the half-grid angle less L times the coarse slope, wrapped to
  // half a turn, over L, added to the coarse slope
  logic [LAG_W-1:0] lag;
  logic signed [INV_LAG_W-1:0] inv_lag;
  phase_t coarse_turns;
  logic signed [TURN_W-1:0] fine_turns_r;
  logic signed [TURN_W+INV_LAG_W-1:0] fine_scaled;
  phase_t fine_step_r;
  phase_t fine_slope_r;
  logic [FINE_STAGES-1:0] fine_valid_r;

  always_comb begin
    case (i_n_pilots)
      PILOT_COUNT_W'(32): begin
        lag = LAG_W'(lag_tones(16));
        inv_lag = INV_LAG_32;
      end
      PILOT_COUNT_W'(64): begin
        lag = LAG_W'(lag_tones(32));
        inv_lag = INV_LAG_64;
      end
      default: begin
        lag = LAG_W'(lag_tones(8));
        inv_lag = INV_LAG_16;
      end
    endcase
  end

  ane_track_angle_mul #(
      .ANGLE_W(PHASE_W),
      .TONE_W (TONE_W)
  ) u_coarse_turns (
      .i_clk  (i_clk),
      .i_base ('0),
      .i_slope(coarse_slope_r),
      .i_tone (TONE_W'(lag)),
      .o_angle(coarse_turns)
  );

  assign fine_scaled = fine_turns_r * inv_lag;

  always_ff @(posedge i_clk) begin
    phase_t difference;
    difference = {lag_angle_r, ANGLE_TO_PHASE'(0)} - coarse_turns
      + (PHASE_W'(1) << (PHASE_W - TURN_W - 1));
    fine_turns_r <= TURN_W'(difference >> (PHASE_W - TURN_W));
    fine_step_r  <= PHASE_W'(fine_scaled >>> INV_LAG_SHIFT);
    fine_slope_r <= coarse_slope_r + fine_step_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_valid_r <= '0;
    end else begin
      fine_valid_r <= {fine_valid_r[FINE_STAGES-2:0], angle_valid && angle_is_lag};
    end
  end

  // Second pass start: -slope times the lowest pilot tone
  phase_t pass_start;
  phase_t back_slope;
  logic [1:0] pass_start_valid_r;

  assign back_slope = -fine_slope_r;

  ane_track_angle_mul #(
      .ANGLE_W(PHASE_W),
      .TONE_W (TONE_W)
  ) u_pass_start (
      .i_clk  (i_clk),
      .i_base ('0),
      .i_slope(back_slope),
      .i_tone (i_pilot_low),
      .o_angle(pass_start)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_start_valid_r <= '0;
    end else begin
      pass_start_valid_r <= {pass_start_valid_r[0], fine_valid_r[FINE_STAGES-1]};
    end
  end

  // Pilot store
  logic [PILOT_IDX_W-1:0] read_idx_r;
  logic pass_run_r;
  logic pass_read;

  ane_ram_1r1w #(
      .DEPTH(PILOT_RAM_DEPTH),
      .WIDTH(2 * Z_W)
  ) u_pilots (
      .i_clk    (i_clk),
      .i_wr_en  (i_valid),
      .i_wr_addr(i_pidx),
      .i_wr_data({i_z_re, i_z_im}),
      .i_rd_en  (pass_read || lag_read),
      .i_rd_addr(pass_run_r ? read_idx_r : lag_read_idx),
      .o_rd_data(stored)
  );

  // Second pass: slope removal by a running phase adder
  phase_t back_slope_hold_r;
  phase_t pass_phase_r;
  logic pass_valid_r;
  logic pass_first_r;
  logic pass_last_r;
  logic signed [ANGLE_W-1:0] pass_angle_r;

  assign pass_read = pass_run_r;

  always_ff @(posedge i_clk) begin
    if (fine_valid_r[FINE_STAGES-1]) begin
      back_slope_hold_r <= back_slope;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_run_r   <= 1'b0;
      read_idx_r   <= '0;
      pass_valid_r <= 1'b0;
      pass_first_r <= 1'b0;
      pass_last_r  <= 1'b0;
    end else begin
      pass_valid_r <= pass_read;
      pass_first_r <= pass_read && read_idx_r == '0;
      pass_last_r  <= pass_read && read_idx_r == pilot_last;
      if (pass_start_valid_r[1]) begin
        pass_run_r <= 1'b1;
        read_idx_r <= '0;
      end else if (pass_run_r) begin
        read_idx_r <= read_idx_r + 1'b1;
        if (read_idx_r == pilot_last) begin
          pass_run_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PHASE_W-1:0] step;
    step = read_idx_r + 1'b1 == pilot_mid
      ? (back_slope_hold_r << 5) + (back_slope_hold_r << 1)
      : (back_slope_hold_r << 5) - (back_slope_hold_r << 1);
    if (pass_start_valid_r[1]) begin
      pass_phase_r <= pass_start;
    end else if (pass_run_r) begin
      pass_phase_r <= pass_phase_r + step;
    end
  end

  logic derotated_valid;
  logic signed [Z_W-1:0] derotated_re;
  logic signed [Z_W-1:0] derotated_im;
  logic [CORDIC_LATENCY-1:0] pass_first_pipe_r;
  logic [CORDIC_LATENCY-1:0] pass_last_pipe_r;

  // The angle is registered to meet the RAM data, one cycle after the read
  always_ff @(posedge i_clk) begin
    pass_angle_r <= ANGLE_W'((pass_phase_r + (PHASE_W'(1) << (ANGLE_TO_PHASE - 1)))
      >> ANGLE_TO_PHASE);
  end

  ane_cordic_rot #(
      .W   (Z_W),
      .ITER(CORDIC_ITER)
  ) u_pass_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_valid_r),
      .i_x    (stored[2*Z_W-1:Z_W]),
      .i_y    (stored[Z_W-1:0]),
      .i_angle(pass_angle_r),
      .o_valid(derotated_valid),
      .o_x    (derotated_re),
      .o_y    (derotated_im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_first_pipe_r <= '0;
      pass_last_pipe_r  <= '0;
    end else begin
      pass_first_pipe_r <= {pass_first_pipe_r[CORDIC_LATENCY-2:0], pass_first_r};
      pass_last_pipe_r  <= {pass_last_pipe_r[CORDIC_LATENCY-2:0], pass_last_r};
    end
  end

  // Pilot sum for the common phase
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  logic sum_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_r   <= '0;
      sum_im_r   <= '0;
      sum_done_r <= 1'b0;
    end else begin
      sum_done_r <= derotated_valid && pass_last_pipe_r[CORDIC_LATENCY-1];
      if (derotated_valid && pass_first_pipe_r[CORDIC_LATENCY-1]) begin
        sum_re_r <= SUM_W'(derotated_re);
        sum_im_r <= SUM_W'(derotated_im);
      end else if (derotated_valid) begin
        sum_re_r <= sum_re_r + SUM_W'(derotated_re);
        sum_im_r <= sum_im_r + SUM_W'(derotated_im);
      end
    end
  end

  logic phase_angle_valid;
  logic signed [ANGLE_W-1:0] phase_angle;
  // Only the angle is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W:0] phase_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  ane_cordic_vec #(
      .IN_W(SUM_W),
      .ITER(CORDIC_ITER)
  ) u_phase_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_done_r),
      .i_x    (sum_re_r),
      .i_y    (sum_im_r),
      .o_valid(phase_angle_valid),
      .o_mag  (phase_magnitude),
      .o_angle(phase_angle)
  );

  // Totals with the prior, then the phase at the first data tone
  phase_t total_phase_r;
  phase_t total_slope_r;
  logic total_valid_r;
  logic [1:0] data_start_valid_r;
  phase_t fine_slope_hold_r;

  always_ff @(posedge i_clk) begin
    if (fine_valid_r[FINE_STAGES-1]) begin
      fine_slope_hold_r <= fine_slope_r;
    end
  end

  always_ff @(posedge i_clk) begin
    total_phase_r <= i_prior_phase + {phase_angle, ANGLE_TO_PHASE'(0)};
    total_slope_r <= i_prior_slope + fine_slope_hold_r;
  end

  ane_track_angle_mul #(
      .ANGLE_W(PHASE_W),
      .TONE_W (TONE_W)
  ) u_data_start (
      .i_clk  (i_clk),
      .i_base (total_phase_r),
      .i_slope(total_slope_r),
      .i_tone (i_data_low),
      .o_angle(o_phase)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_valid_r <= 1'b0;
      data_start_valid_r <= '0;
    end else begin
      total_valid_r <= phase_angle_valid;
      data_start_valid_r <= {data_start_valid_r[0], total_valid_r};
    end
  end

  assign o_valid = data_start_valid_r[1];

  ane_delay #(
      .WIDTH(PHASE_W),
      .DELAY(2)
  ) u_slope_delay (
      .i_clk(i_clk),
      .i_d  (total_slope_r),
      .o_q  (o_slope)
  );

  // Assertions
`ifndef SYNTHESIS
  a_pass_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_run_r |-> !pass_start_valid_r[1])
  else $error("ane_track_est: pass restarted while running");

  a_store_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass_run_r && lag_read))
  else $error("ane_track_est: pass and lag read both use the store");

  // The estimate leaves PIPE_LATENCY cycles after the last pilot, plus one a pilot
  localparam int unsigned AGE_W = $clog2(PIPE_LATENCY + PILOT_RAM_DEPTH + 1);

  logic sva_pending_r;
  logic [AGE_W-1:0] sva_age_r;
  logic [AGE_W-1:0] sva_due;

  assign sva_due = AGE_W'(PIPE_LATENCY) + AGE_W'(i_n_pilots);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_pending_r <= 1'b0;
      sva_age_r <= '0;
    end else if (i_valid && i_pidx == pilot_last) begin
      sva_pending_r <= 1'b1;
      sva_age_r <= AGE_W'(1);
    end else if (o_valid) begin
      sva_pending_r <= 1'b0;
    end else if (sva_pending_r) begin
      sva_age_r <= sva_age_r + 1'b1;
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == (sva_pending_r && sva_age_r == sva_due))
  else $error("ane_track_est: estimate at %0d, due at %0d", $sampled(sva_age_r), $sampled(sva_due));

  a_pilots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_pidx != '0 |-> i_pidx <= pilot_last)
  else $error("ane_track_est: pilot %0d past the last pilot %0d", i_pidx, pilot_last);
`endif

endmodule
