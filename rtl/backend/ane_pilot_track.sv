// Pilot tracker: common phase and sampling-offset slope of each symbol from
// its own equalized pilots, applied to the same symbol's data tones. Pilots
// are combined over the streams with weights in proportion to each stream's
// SINR, first relative to the pilot's strongest stream. They wait in a pilot
// store until the last pilot gives the symbol's largest SINR exponent, and
// are then replayed, scaled to that one exponent, derotated by the
// estimator's prior and handed to the residual estimator. Data tones wait in
// a delay line long enough for the estimate, then a running phase adder and
// one rotation per stream remove phase(k) = phase + slope * k. With the
// channel update on, the data pass also carries the pilots again. They take
// the data tones' path to the updater's output and never reach o_eq.
module ane_pilot_track
  import ane_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Only the bandwidth matters to the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input  carrier_t                 i_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eq_t                      i_eq,
    input  prior_t                   i_prior,
    input  ctx_table_t               i_ctx,
    output eq_t                      o_eq,
    output ane_track_pkg::upd_tone_t o_upd
);

  localparam int unsigned PHASE_W = 40;
  localparam int unsigned Z_W = 19;
  localparam int unsigned CORDIC_ITER = 14;
  localparam int unsigned CORDIC_LATENCY = CORDIC_ITER + 3;
  localparam int unsigned PILOT_MAX = 64;
  localparam int unsigned PILOT_COUNT_W = PILOT_IDX_W + 1;
  localparam int unsigned PRODUCT_W = SIG_W + MAN_W + 1;
  localparam int unsigned WEIGHTED_W = SIG_W + 1;
  localparam int unsigned GAP_W = EXP_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SCALE_SHIFT_W = 4;
  // Streams and pilots further below the strongest than this many octaves are left out
  localparam int unsigned GAP_MAX = 15;
  localparam int unsigned STORE_W = 2 * Z_W + EXP_W + 1;
  localparam int unsigned ANGLE_TO_PHASE = PHASE_W - ANGLE_W;
  localparam int unsigned DELAY_DEPTH = 256;
  localparam int unsigned DELAY_AW = $clog2(DELAY_DEPTH);

  // Pilot path from the input register to the parameter registers
  localparam int unsigned COMBINE_STAGES = 3;
  localparam int unsigned REPLAY_LATENCY = PILOT_MAX + 1;
  localparam int unsigned SCALE_STAGES = 3;
  // Estimator latency less its second pass, checked by the estimator itself
  localparam int unsigned EST_LATENCY = 3 * CORDIC_LATENCY + 18;
  localparam int unsigned PARAM_STAGES = 1;
  localparam int unsigned ESTIMATE_READY = COMBINE_STAGES + REPLAY_LATENCY + SCALE_STAGES
      + CORDIC_LATENCY + EST_LATENCY + PILOT_MAX + PARAM_STAGES;

  // The first data tone leaves the input register a cycle after the last
  // pilot at the earliest, so it may reach the read port one cycle short of
  // ESTIMATE_READY. The margin keeps the delay line at the 228 cycles that
  // the header timing was measured with, and leaves the estimator room for
  // that many more stages.
  localparam int unsigned DATA_MARGIN = 7;
  localparam int unsigned DATA_DELAY = ESTIMATE_READY - 1 + DATA_MARGIN;
  localparam int unsigned S7_LEN = 127;
  localparam int unsigned S9_LEN = 511;

  // Index into the 127-bit table, and the sum that is folded into it
  localparam int unsigned S7_IDX_W = $clog2(S7_LEN);
  localparam int unsigned S7_FOLD_W = S7_IDX_W + 1;

  typedef logic [PHASE_W-1:0] phase_t;

  // Sequence tables
  function automatic logic [S7_LEN-1:0] s7_sequence();
    logic [6:0] state;
    logic [S7_LEN-1:0] bits;
    state = '1;
    for (int n = 0; n < S7_LEN; n++) begin
      bits[n] = state[6] ^ state[3];
      state   = {state[5:0], bits[n]};
    end
    return bits;
  endfunction

  function automatic logic [S9_LEN-1:0] s9_sequence();
    logic [8:0] state;
    logic [S9_LEN-1:0] bits;
    state = '1;
    for (int n = 0; n < S9_LEN; n++) begin
      bits[n] = state[8] ^ state[4];
      state   = {state[7:0], bits[n]};
    end
    return bits;
  endfunction

  // LTF bit of every pilot, by pilot index
  function automatic logic [PILOT_MAX-1:0] pilot_ltf_bits(input bw_e bw);
    logic [S9_LEN-1:0] s9;
    logic [PILOT_MAX-1:0] bits;
    int k_max;
    int pilots;
    int tone;
    int n;
    s9 = s9_sequence();
    k_max = int'(tone_max(bw));
    pilots = int'(n_pilots(bw));
    bits = '0;
    for (int p = 0; p < pilots; p++) begin
      if (p < pilots / 2) begin
        tone = -(int'(PILOT_FIRST) + int'(PILOT_STEP) * (pilots / 2 - 1 - p));
        n = tone + k_max;
      end else begin
        tone = int'(PILOT_FIRST) + int'(PILOT_STEP) * (p - pilots / 2);
        n = tone + k_max - 3;
      end
      bits[p] = s9[n%S9_LEN];
    end
    return bits;
  endfunction

  // One spare bit, so that a 7-bit index never reads past the table
  localparam logic [S7_LEN:0] S7_BITS = {1'b0, s7_sequence()};
  localparam logic [PILOT_MAX-1:0] LTF_BITS_80 = pilot_ltf_bits(BW_80);
  localparam logic [PILOT_MAX-1:0] LTF_BITS_160 = pilot_ltf_bits(BW_160);
  localparam logic [PILOT_MAX-1:0] LTF_BITS_320 = pilot_ltf_bits(BW_320);

  // Carrier numerology
  logic [PILOT_COUNT_W-1:0] pilot_count;
  logic [PILOT_IDX_W-1:0] pilot_mid;
  logic [PILOT_IDX_W-1:0] pilot_last;
  logic signed [TONE_W-1:0] pilot_low;
  logic signed [TONE_W-1:0] data_low;
  logic [PILOT_MAX-1:0] ltf_bits;

  always_comb begin
    pilot_count = n_pilots(i_carrier.bw);
    pilot_mid = PILOT_IDX_W'(pilot_count >> 1);
    pilot_last = PILOT_IDX_W'(pilot_count - PILOT_COUNT_W'(1));
    pilot_low = -TONE_W'(PILOT_FIRST + PILOT_STEP * ((int'(pilot_count) >> 1) - 1));
    data_low = -TONE_W'(tone_max(i_carrier.bw));
    case (i_carrier.bw)
      BW_80:   ltf_bits = LTF_BITS_80;
      BW_160:  ltf_bits = LTF_BITS_160;
      default: ltf_bits = LTF_BITS_320;
    endcase
  end

  // Prior per context entry
  prior_t prior_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prior_r[0].valid <= 1'b0;
      prior_r[1].valid <= 1'b0;
    end else if (i_prior.valid) begin
      prior_r[i_prior.ppdu[0]] <= i_prior;
    end
  end

  // Input register, pilot signs and stream selection
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic keep;
  logic [N_SS_MAX-1:0] active_nxt;
  logic [N_SS_MAX-1:0] negate_nxt;
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  eq_t eq_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic keep_r;
  logic pilot_seen_r;
  logic pass_pilot;
  logic pass_pilot_r;
  logic data_first_r;
  logic [N_SS_MAX-1:0] active_r;
  logic [N_SS_MAX-1:0] negate_r;

  always_comb begin
    logic [DSYM_W:0] symbol;
    logic [S7_FOLD_W-1:0] index;
    ctx = i_ctx[i_eq.tag.ppdu[0]];
    keep = i_eq.valid && ctx.valid && !ctx.aborted && ctx.ppdu == i_eq.tag.ppdu
      && (i_eq.tag.kind == KIND_HDR || i_eq.tag.kind == KIND_DATA);
    // A pilot after a data tone of its symbol belongs to the data pass
    pass_pilot = i_eq.pilot && !i_eq.first && !pilot_seen_r;
    symbol = i_eq.tag.kind == KIND_HDR ? '0 : (DSYM_W + 1)'(i_eq.tag.dsym) + 1'b1;
    for (int s = 0; s < N_SS_MAX; s++) begin
      // (u + s) mod 127 by folding, since 128 is 1 modulo 127
      index = S7_FOLD_W'(symbol[S7_IDX_W-1:0]) + S7_FOLD_W'(symbol[DSYM_W:S7_IDX_W])
          + S7_FOLD_W'(s);
      index = index >= S7_FOLD_W'(S7_LEN) ? index - S7_FOLD_W'(S7_LEN) : index;
      negate_nxt[s] = ltf_bits[i_eq.pidx] ^ S7_BITS[index[S7_IDX_W-1:0]];
      if (i_eq.tag.kind == KIND_HDR) begin
        active_nxt[s] = s == 0;
      end else begin
        active_nxt[s] = s <= int'(ctx.hdr.n_ss_m1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= 1'b0;
      pilot_seen_r <= 1'b0;
      pass_pilot_r <= 1'b0;
      data_first_r <= 1'b0;
    end else begin
      keep_r <= keep;
      pass_pilot_r <= keep && pass_pilot;
      data_first_r <= keep && !i_eq.pilot && pilot_seen_r;
      if (keep) begin
        pilot_seen_r <= i_eq.pilot && !pass_pilot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    eq_r <= i_eq;
    active_r <= active_nxt;
    negate_r <= negate_nxt;
  end

  // Per-symbol prior: phase0 + omega t and ramp + eps t
  prior_t prior_sel;
  logic setup_go;
  logic setup_valid_r;
  // Bits above one turn drop out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [36:0] omega_low_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] omega_high_r;
  logic [32:0] eps_low_r;
  logic signed [32:0] eps_high_r;
  logic [ANGLE_W-1:0] phase0_r;
  logic [ANGLE_W-1:0] ramp_r;
  phase_t prior_phase_r;
  phase_t prior_slope_r;
  phase_t step_short_r;
  phase_t step_long_r;
  phase_t pilot_start;

  always_comb begin
    prior_sel = prior_r[eq_r.tag.ppdu[0]];
    if (!prior_sel.valid || prior_sel.ppdu != eq_r.tag.ppdu) begin
      prior_sel = '0;
    end
    setup_go = keep_r && eq_r.pilot && eq_r.first;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= setup_go;
    end
  end

  always_ff @(posedge i_clk) begin
    omega_low_r <= prior_sel.omega[15:0] * eq_r.tag.offset;
    omega_high_r <= 16'(prior_sel.omega[31:16] * eq_r.tag.offset);
    eps_low_r <= prior_sel.eps[11:0] * eq_r.tag.offset;
    eps_high_r <= $signed(prior_sel.eps[23:12]) * $signed({1'b0, eq_r.tag.offset});
    phase0_r <= prior_sel.phase0;
    ramp_r <= prior_sel.ramp;
  end

  always_ff @(posedge i_clk) begin
    logic [31:0] omega_t;
    logic [PHASE_W-1:0] eps_t;
    omega_t = 32'(omega_low_r) + {omega_high_r, 16'd0};
    eps_t   = PHASE_W'(eps_low_r) + (PHASE_W'(eps_high_r) << 12);
    if (setup_valid_r) begin
      prior_phase_r <= {phase0_r, ANGLE_TO_PHASE'(0)} + {omega_t, 8'd0};
      prior_slope_r <= {ramp_r, ANGLE_TO_PHASE'(0)} + eps_t;
    end
  end

  always_ff @(posedge i_clk) begin
    step_short_r <= (prior_slope_r << 5) - (prior_slope_r << 1);
    step_long_r  <= (prior_slope_r << 5) + (prior_slope_r << 1);
  end

  ane_track_angle_mul #(
      .ANGLE_W(PHASE_W),
      .TONE_W (TONE_W)
  ) u_pilot_start (
      .i_clk  (i_clk),
      .i_base (prior_phase_r),
      .i_slope(prior_slope_r),
      .i_tone (pilot_low),
      .o_angle(pilot_start)
  );

  // Stream weights: SINR mantissa products and the largest exponent
  logic signed [PRODUCT_W-1:0] product_re_r[N_SS_MAX];
  logic signed [PRODUCT_W-1:0] product_im_r[N_SS_MAX];
  logic [SHIFT_W-1:0] weight_shift_r[N_SS_MAX];
  logic [N_SS_MAX-1:0] weight_used_r;
  logic [N_SS_MAX-1:0] weight_negate_r;
  logic signed [EXP_W-1:0] weight_exp_r;
  logic weight_live_r;
  logic weight_valid_r;
  logic weight_first_r;
  logic [PILOT_IDX_W-1:0] weight_pidx_r;
  logic [N_SS_MAX-1:0] stream_used;
  logic [GAP_W-1:0] stream_gap[N_SS_MAX];
  logic signed [EXP_W-1:0] strongest_exp;
  logic any_live;

  always_comb begin
    strongest_exp = '0;
    any_live = 1'b0;
    for (int s = 0; s < N_SS_MAX; s++) begin
      if (active_r[s] && eq_r.sinr[s].man != '0
          && (!any_live || eq_r.sinr[s].exp > strongest_exp)) begin
        strongest_exp = eq_r.sinr[s].exp;
        any_live = 1'b1;
      end
    end
    for (int s = 0; s < N_SS_MAX; s++) begin
      stream_gap[s] = GAP_W'($signed({strongest_exp[EXP_W-1], strongest_exp}) -
                             $signed({eq_r.sinr[s].exp[EXP_W-1], eq_r.sinr[s].exp}));
      stream_used[s] = active_r[s] && eq_r.sinr[s].man != '0 && stream_gap[s] <= GAP_W'(GAP_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      product_re_r[s]   <= eq_r.x[s].re * $signed({1'b0, eq_r.sinr[s].man});
      product_im_r[s]   <= eq_r.x[s].im * $signed({1'b0, eq_r.sinr[s].man});
      weight_shift_r[s] <= SHIFT_W'(MAN_W - 1) + SHIFT_W'(stream_gap[s]);
    end
    weight_used_r   <= stream_used;
    weight_negate_r <= negate_r;
    weight_exp_r    <= strongest_exp;
    weight_live_r   <= any_live;
    weight_first_r  <= eq_r.first;
    weight_pidx_r   <= eq_r.pidx;
  end

  // Weighted streams, rounded down to the Q8 grid
  logic signed [WEIGHTED_W-1:0] weighted_re_r[N_SS_MAX];
  logic signed [WEIGHTED_W-1:0] weighted_im_r[N_SS_MAX];
  logic [N_SS_MAX-1:0] weighted_negate_r;
  logic signed [EXP_W-1:0] weighted_exp_r;
  logic weighted_live_r;
  logic weighted_valid_r;
  logic weighted_first_r;
  logic [PILOT_IDX_W-1:0] weighted_pidx_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      weighted_re_r[s] <= weight_used_r[s]
          ? WEIGHTED_W'(product_re_r[s] >>> weight_shift_r[s]) : '0;
      weighted_im_r[s] <= weight_used_r[s]
          ? WEIGHTED_W'(product_im_r[s] >>> weight_shift_r[s]) : '0;
    end
    weighted_negate_r <= weight_negate_r;
    weighted_exp_r    <= weight_exp_r;
    weighted_live_r   <= weight_live_r;
    weighted_first_r  <= weight_first_r;
    weighted_pidx_r   <= weight_pidx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_valid_r   <= 1'b0;
      weighted_valid_r <= 1'b0;
    end else begin
      weight_valid_r   <= keep_r && eq_r.pilot && !pass_pilot_r;
      weighted_valid_r <= weight_valid_r;
    end
  end

  // Pilot combining over the streams
  logic signed [Z_W-1:0] combined_re_r;
  logic signed [Z_W-1:0] combined_im_r;
  logic signed [EXP_W-1:0] combined_exp_r;
  logic combined_live_r;
  logic combined_valid_r;
  logic combined_first_r;
  logic [PILOT_IDX_W-1:0] combined_pidx_r;

  always_ff @(posedge i_clk) begin
    logic signed [Z_W-1:0] sum_re;
    logic signed [Z_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int s = 0; s < N_SS_MAX; s++) begin
      logic signed [Z_W-1:0] term_re;
      logic signed [Z_W-1:0] term_im;
      term_re = Z_W'(weighted_re_r[s]);
      term_im = Z_W'(weighted_im_r[s]);
      sum_re  = weighted_negate_r[s] ? sum_re - term_re : sum_re + term_re;
      sum_im  = weighted_negate_r[s] ? sum_im - term_im : sum_im + term_im;
    end
    combined_re_r <= sum_re;
    combined_im_r <= sum_im;
    combined_exp_r <= weighted_exp_r;
    combined_live_r <= weighted_live_r;
    combined_first_r <= weighted_first_r;
    combined_pidx_r <= weighted_pidx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      combined_valid_r <= 1'b0;
    end else begin
      combined_valid_r <= weighted_valid_r;
    end
  end

  // Symbol exponent: the largest pilot exponent, known at the last pilot
  logic symbol_start;
  logic replay_start;
  logic signed [EXP_W-1:0] symbol_exp_nxt;
  logic symbol_live_nxt;
  logic signed [EXP_W-1:0] symbol_exp_r;
  logic symbol_live_r;
  logic signed [EXP_W-1:0] reference_exp_r;

  assign symbol_start = combined_valid_r && combined_first_r;
  assign replay_start = combined_valid_r && combined_pidx_r == pilot_last;

  always_comb begin
    symbol_exp_nxt  = symbol_exp_r;
    symbol_live_nxt = symbol_live_r;
    if (symbol_start) begin
      symbol_exp_nxt  = combined_exp_r;
      symbol_live_nxt = combined_live_r;
    end else if (combined_live_r && (!symbol_live_r || combined_exp_r > symbol_exp_r)) begin
      symbol_exp_nxt  = combined_exp_r;
      symbol_live_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_live_r <= 1'b0;
    end else if (combined_valid_r) begin
      symbol_live_r <= symbol_live_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (combined_valid_r) begin
      symbol_exp_r <= symbol_exp_nxt;
    end
    if (replay_start) begin
      reference_exp_r <= symbol_exp_nxt;
    end
  end

  // Pilot store and replay
  logic replay_run_r;
  logic [PILOT_IDX_W-1:0] replay_idx_r;
  logic replay_valid_r;
  logic [PILOT_IDX_W-1:0] replay_pidx_r;
  logic [STORE_W-1:0] stored;
  logic signed [Z_W-1:0] stored_re;
  logic signed [Z_W-1:0] stored_im;
  logic signed [EXP_W-1:0] stored_exp;
  logic stored_live;

  ane_ram_1r1w #(
      .DEPTH(PILOT_MAX),
      .WIDTH(STORE_W)
  ) u_pilot_store (
      .i_clk    (i_clk),
      .i_wr_en  (combined_valid_r),
      .i_wr_addr(combined_pidx_r),
      .i_wr_data({combined_re_r, combined_im_r, combined_exp_r, combined_live_r}),
      .i_rd_en  (replay_run_r),
      .i_rd_addr(replay_idx_r),
      .o_rd_data(stored)
  );

  assign {stored_re, stored_im, stored_exp, stored_live} = stored;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_run_r   <= 1'b0;
      replay_idx_r   <= '0;
      replay_valid_r <= 1'b0;
    end else begin
      replay_valid_r <= replay_run_r;
      if (replay_start) begin
        replay_run_r <= 1'b1;
        replay_idx_r <= '0;
      end else if (replay_run_r) begin
        replay_idx_r <= replay_idx_r + 1'b1;
        if (replay_idx_r == pilot_last) begin
          replay_run_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    replay_pidx_r <= replay_idx_r;
  end

  // Shift to the symbol exponent
  logic [GAP_W-1:0] pilot_gap;
  logic signed [Z_W-1:0] scale_re_r;
  logic signed [Z_W-1:0] scale_im_r;
  logic [SCALE_SHIFT_W-1:0] scale_shift_r;
  logic scale_used_r;
  logic scale_valid_r;
  logic [PILOT_IDX_W-1:0] scale_pidx_r;

  assign pilot_gap = GAP_W'(reference_exp_r) - GAP_W'(stored_exp);

  always_ff @(posedge i_clk) begin
    scale_re_r    <= stored_re;
    scale_im_r    <= stored_im;
    scale_shift_r <= SCALE_SHIFT_W'(pilot_gap);
    scale_used_r  <= stored_live && pilot_gap <= GAP_W'(GAP_MAX);
    scale_pidx_r  <= replay_pidx_r;
  end

  // Rounded half up: one extra bit below the point, plus one, then halved
  logic signed [Z_W-1:0] scaled_re_r;
  logic signed [Z_W-1:0] scaled_im_r;
  logic scaled_valid_r;
  logic [PILOT_IDX_W-1:0] scaled_pidx_r;

  always_ff @(posedge i_clk) begin
    logic signed [Z_W:0] half_re;
    logic signed [Z_W:0] half_im;
    half_re = ($signed({scale_re_r, 1'b0}) >>> scale_shift_r) + $signed((Z_W + 1)'(1));
    half_im = ($signed({scale_im_r, 1'b0}) >>> scale_shift_r) + $signed((Z_W + 1)'(1));
    scaled_re_r   <= scale_used_r ? Z_W'(half_re >>> 1) : '0;
    scaled_im_r   <= scale_used_r ? Z_W'(half_im >>> 1) : '0;
    scaled_pidx_r <= scale_pidx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r  <= 1'b0;
      scaled_valid_r <= 1'b0;
    end else begin
      scale_valid_r  <= replay_valid_r;
      scaled_valid_r <= scale_valid_r;
    end
  end

  // Running phase adder gives each pilot its angle of the prior
  phase_t pilot_phase_r;
  logic signed [Z_W-1:0] pilot_re_r;
  logic signed [Z_W-1:0] pilot_im_r;
  logic [PILOT_IDX_W-1:0] pilot_pidx_r;
  logic pilot_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_valid_r <= 1'b0;
    end else begin
      pilot_valid_r <= scaled_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scaled_valid_r) begin
      if (scaled_pidx_r == '0) begin
        pilot_phase_r <= pilot_start;
      end else begin
        pilot_phase_r <= pilot_phase_r + (scaled_pidx_r == pilot_mid ? step_long_r : step_short_r);
      end
    end
    pilot_re_r   <= scaled_re_r;
    pilot_im_r   <= scaled_im_r;
    pilot_pidx_r <= scaled_pidx_r;
  end

  // Pilots against the prior
  logic signed [ANGLE_W-1:0] pilot_angle;
  logic derotated_valid;
  logic signed [Z_W-1:0] derotated_re;
  logic signed [Z_W-1:0] derotated_im;
  logic [PILOT_IDX_W-1:0] derotated_pidx;

  assign pilot_angle = -(pilot_phase_r[PHASE_W-1-:ANGLE_W]
    + ANGLE_W'(pilot_phase_r[ANGLE_TO_PHASE-1]));

  ane_cordic_rot #(
      .W   (Z_W),
      .ITER(CORDIC_ITER)
  ) u_pilot_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pilot_valid_r),
      .i_x    (pilot_re_r),
      .i_y    (pilot_im_r),
      .i_angle(pilot_angle),
      .o_valid(derotated_valid),
      .o_x    (derotated_re),
      .o_y    (derotated_im)
  );

  ane_delay #(
      .WIDTH(PILOT_IDX_W),
      .DELAY(CORDIC_LATENCY)
  ) u_pidx_delay (
      .i_clk(i_clk),
      .i_d  (pilot_pidx_r),
      .o_q  (derotated_pidx)
  );

  // Residual estimate
  logic   estimate_valid;
  phase_t estimate_phase;
  phase_t estimate_slope;
  phase_t param_phase_r;
  phase_t param_slope_r;
  tag_t   setup_tag_r;
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t   param_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */

  ane_track_est #(
      .Z_W        (Z_W),
      .PHASE_W    (PHASE_W),
      .CORDIC_ITER(CORDIC_ITER),
      .LATENCY    (EST_LATENCY)
  ) u_estimate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_n_pilots   (pilot_count),
      .i_pilot_low  (pilot_low),
      .i_data_low   (data_low),
      .i_valid      (derotated_valid),
      .i_pidx       (derotated_pidx),
      .i_z_re       (derotated_re),
      .i_z_im       (derotated_im),
      .i_prior_phase(prior_phase_r),
      .i_prior_slope(prior_slope_r),
      .o_valid      (estimate_valid),
      .o_phase      (estimate_phase),
      .o_slope      (estimate_slope)
  );

  always_ff @(posedge i_clk) begin
    if (setup_go) begin
      setup_tag_r <= eq_r.tag;
    end
    if (estimate_valid) begin
      param_phase_r <= estimate_phase;
      param_slope_r <= estimate_slope;
      param_tag_r   <= setup_tag_r;
    end
  end

  // Data delay line
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic pilot;
    logic [PILOT_IDX_W-1:0] pidx;
    logic signed [TONE_W-1:0] tone;
    cs16_t [N_SS_MAX-1:0] x;
    sinr_vec_t sinr;
    tag_t tag;
  } data_t;

  data_t data_in;
  data_t data_out;
  logic [DELAY_AW-1:0] write_addr_r;
  logic [DELAY_AW-1:0] read_addr_r;
  logic primed_r;
  logic primed_d_r;

  always_comb begin
    data_in.valid = keep_r && (!eq_r.pilot || pass_pilot_r);
    data_in.first = data_first_r;
    data_in.last = eq_r.last;
    data_in.pilot = pass_pilot_r;
    data_in.pidx = eq_r.pidx;
    data_in.tone = eq_r.tone;
    data_in.x = eq_r.x;
    data_in.sinr = eq_r.sinr;
    data_in.tag = eq_r.tag;
  end

  // The RAM holds no valid data until it has been written once around the delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r <= '0;
      // The read pointer trails by DATA_DELAY - 1 from its own flop, so no
      // subtractor drives the RAM's address fanout
      read_addr_r <= -DELAY_AW'(DATA_DELAY - 1);
      primed_r <= 1'b0;
      primed_d_r <= 1'b0;
    end else begin
      write_addr_r <= write_addr_r + 1'b1;
      read_addr_r  <= read_addr_r + 1'b1;
      if (write_addr_r == DELAY_AW'(DATA_DELAY - 1)) begin
        primed_r <= 1'b1;
      end
      primed_d_r <= primed_r || write_addr_r == DELAY_AW'(DATA_DELAY - 1);
    end
  end

  ane_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH($bits(data_t))
  ) u_data_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(write_addr_r),
      .i_wr_data(data_in),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(read_addr_r),
      .o_rd_data(data_out)
  );

  // Running phase adder over the data tones
  logic data_valid;
  phase_t data_slope_r;
  phase_t data_phase_r;
  logic signed [TONE_W-1:0] prev_tone_r;
  data_t data_r;
  logic data_valid_r;

  assign data_valid = data_out.valid && primed_d_r;

  // The adder is reset so that the rotators see a defined angle before the
  // first data tone. Their output is not valid then, but synthesis would
  // otherwise let x reach o_eq.
  always_ff @(posedge i_clk) begin
    logic signed [TONE_W-1:0] gap;
    phase_t step;
    gap = data_out.tone - prev_tone_r;
    case (gap)
      TONE_W'(1): step = data_slope_r;
      TONE_W'(2): step = data_slope_r << 1;
      default: step = data_slope_r << 2;
    endcase
    if (!i_rst_n) begin
      prev_tone_r  <= '0;
      data_phase_r <= '0;
      data_slope_r <= '0;
    end else if (data_valid) begin
      prev_tone_r <= data_out.tone;
      if (data_out.first) begin
        data_phase_r <= param_phase_r;
        data_slope_r <= param_slope_r;
      end else begin
        data_phase_r <= data_phase_r + step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= data_valid;
    end
  end

  // Correction
  logic signed [ANGLE_W-1:0] data_angle;
  // The four rotators run in step, so stream 0 gives the valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_SS_MAX-1:0] corrected_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  cs16_t [N_SS_MAX-1:0] corrected;
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  data_t data_d;
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_angle = -(data_phase_r[PHASE_W-1-:ANGLE_W]
    + ANGLE_W'(data_phase_r[ANGLE_TO_PHASE-1]));

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_rotate
    ane_cordic_rot #(
        .W   (SIG_W),
        .ITER(CORDIC_ITER)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(data_valid_r),
        .i_x    (data_r.x[s].re),
        .i_y    (data_r.x[s].im),
        .i_angle(data_angle),
        .o_valid(corrected_valid[s]),
        .o_x    (corrected[s].re),
        .o_y    (corrected[s].im)
    );
  end

  ane_delay #(
      .WIDTH($bits(data_t)),
      .DELAY(CORDIC_LATENCY)
  ) u_info_delay (
      .i_clk(i_clk),
      .i_d  (data_r),
      .o_q  (data_d)
  );

  logic signed [ANGLE_W-1:0] data_angle_d;

  ane_delay #(
      .WIDTH(ANGLE_W),
      .DELAY(CORDIC_LATENCY)
  ) u_angle_delay (
      .i_clk(i_clk),
      .i_d  (data_angle),
      .o_q  (data_angle_d)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eq.valid  <= 1'b0;
      o_upd.valid <= 1'b0;
    end else begin
      o_eq.valid  <= corrected_valid[0] && !data_d.pilot;
      o_upd.valid <= corrected_valid[0] && data_d.tag.kind == KIND_DATA;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eq.first <= data_d.first;
    o_eq.last <= data_d.last;
    o_eq.pilot <= 1'b0;
    o_eq.pidx <= '0;
    o_eq.tone <= data_d.tone;
    o_eq.x <= corrected;
    o_eq.sinr <= data_d.sinr;
    o_eq.tag <= data_d.tag;
  end

  // Data pass to the updater, pilots included, with the applied angle
  always_ff @(posedge i_clk) begin
    o_upd.first <= data_d.first;
    o_upd.last <= data_d.last;
    o_upd.pilot <= data_d.pilot;
    o_upd.pidx <= data_d.pilot ? data_d.pidx : '0;
    o_upd.tone <= data_d.tone;
    o_upd.tag <= data_d.tag;
    o_upd.x <= corrected;
    o_upd.sinr <= data_d.sinr;
    o_upd.phase <= data_angle_d;
  end

  // Assertions
  if (DATA_DELAY >= DELAY_DEPTH) begin : g_delay_check
    $error("ane_pilot_track: data delay of %0d past the delay line", DATA_DELAY);
  end

`ifndef SYNTHESIS
  logic [PILOT_IDX_W-1:0] written_pidx_r;

  always_ff @(posedge i_clk) begin
    if (combined_valid_r) begin
      written_pidx_r <= combined_pidx_r;
    end
  end

  a_pilots_stored_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    combined_valid_r && !combined_first_r |-> combined_pidx_r == written_pidx_r + 1'b1)
  else $error("ane_pilot_track: pilot %0d stored after %0d", combined_pidx_r, written_pidx_r);

  a_first_pilot_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    combined_valid_r && combined_first_r |-> combined_pidx_r == '0)
  else $error("ane_pilot_track: symbol starts at pilot %0d", combined_pidx_r);

  a_store_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) combined_valid_r |-> !replay_run_r)
  else $error("ane_pilot_track: pilot %0d stored during a replay", combined_pidx_r);

  a_reference_largest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_valid_r && stored_live |-> stored_exp <= reference_exp_r)
  else $error("ane_pilot_track: pilot exponent %0d above %0d", stored_exp, reference_exp_r);

  a_estimate_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid && data_out.first |-> param_tag_r.ppdu == data_out.tag.ppdu
      && param_tag_r.kind == data_out.tag.kind && param_tag_r.dsym == data_out.tag.dsym)
  else $error("ane_pilot_track: symbol %0d starts before its estimate", data_out.tag.dsym);

  a_tone_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid && !data_out.first |-> data_out.tone - prev_tone_r inside {1, 2, 4})
  else $error("ane_pilot_track: tone %0d after %0d", data_out.tone, prev_tone_r);

  a_read_trails_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_addr_r == write_addr_r - DELAY_AW'(DATA_DELAY - 1))
  else $error("ane_pilot_track: delay line read out of step with its write");

  a_pass_pilot_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    keep && pass_pilot |-> i_eq.tag.kind == KIND_DATA)
  else
    $error(
        "ane_pilot_track: data-pass pilot %0d in a symbol of kind %0d", i_eq.tone, i_eq.tag.kind
    );

  // Data tones reach the demapper and the updater in the same cycle
  a_upd_with_eq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eq.valid && o_eq.tag.kind == KIND_DATA |-> o_upd.valid && o_upd.tone == o_eq.tone && !o_upd.pilot)
  else $error("ane_pilot_track: tone %0d left for the demapper without the updater", o_eq.tone);

  a_first_data_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid && data_out.first |-> data_out.tone == data_low)
  else $error("ane_pilot_track: symbol starts at tone %0d", data_out.tone);
`endif

endmodule
