// Decision-directed channel update. Each tone of a data symbol's data pass is
// sliced to its decisions, or takes the known pilot values, and its received
// bins come back from a delay line of the reader's stream, turned by the phase
// that the tracker applied. H from the H store then moves by 2^-mu e x^H with
// e = y' - H x, and leaves as a refresh record at a fixed latency. Skipped
// tones and symbols leave a record too, with H as read.
module ane_chan_update
  import ane_pkg::*;
  import ane_mmse_pkg::*;
  import ane_track_pkg::*;
#(
    parameter int unsigned Y_DELAY = TRACK_Y_DELAY,
    // Cleared only by the unit testbench, which runs the delay line at both
    // ends of its range outside the refresh loop
    parameter bit LOOP_DELAY_CHECK = 1'b1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  carrier_t     i_carrier,
    input  ctx_table_t   i_ctx,
    input  track_table_t i_track,
    // Only sigma2 of the MIMO and midamble records is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrec_t        i_hrec,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the bins of a read tone are kept, its tone and tag only for the
    // join check, and the data pass's own last flag only frames the symbol
    // checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  ytone_t       i_ytone,
    input  upd_tone_t    i_upd,
    /* verilator lint_on UNUSEDSIGNAL */
    output hrd_t         o_hrd,
    input  hwords_t      i_hwords,
    output href_t        o_href,
    output refresh_ptr_t o_wptr,
    output logic         o_skip,
    output logic         o_busy
);

  localparam int unsigned DELAY_DEPTH = 512;
  localparam int unsigned DELAY_AW = $clog2(DELAY_DEPTH);
  localparam int unsigned DELAY_W = $bits(ant16_t);
  localparam int unsigned ROT_LAT = TRACK_ROT_ITER + 3;

  // Stages, by the cycle after the input in which each register is valid
  localparam int unsigned ST_IN = 1;
  localparam int unsigned ST_LEVEL = 2;
  localparam int unsigned ST_ROT = ST_IN + ROT_LAT;
  localparam int unsigned ST_ERROR = ST_ROT + 1;
  localparam int unsigned ST_HWORD = ST_ERROR - 5;
  localparam int unsigned ST_HRD = ST_HWORD - HSTORE_RD_LAT;
  localparam int unsigned ST_HPROD = ST_HWORD + 1;
  localparam int unsigned ST_HSUM = ST_HWORD + 3;
  localparam int unsigned ST_HX = ST_HWORD + 4;
  localparam int unsigned ST_SCALED = ST_ERROR + 1;
  localparam int unsigned ST_USUM = ST_ERROR + 3;
  localparam int unsigned ST_SHIFT = ST_ERROR + 4;
  localparam int unsigned ST_OUT = ST_ERROR + 5;

  // Word lengths
  localparam int unsigned HPROD_W = SIG_W + LEVEL_W;
  localparam int unsigned PAIR_W = HPROD_W + 2;
  localparam int unsigned HSUM_W = PAIR_W + 1;
  localparam int unsigned HX_W = HSUM_W + UNIT_MAN_W;
  localparam int unsigned ERR_W = 21;
  localparam int unsigned SCALED_W = ERR_W + UNIT_MAN_W;
  localparam int unsigned UPROD_W = SCALED_W + LEVEL_W;
  localparam int unsigned USUM_W = UPROD_W + 1;
  localparam int unsigned ROUND_SHIFT_MIN = 14;
  localparam int unsigned STEP_W = USUM_W - ROUND_SHIFT_MIN;
  localparam int unsigned NEW_W = STEP_W + 2;
  localparam int unsigned ROUND_SHIFT_W = 5;
  localparam int unsigned STEP_SHIFT_W = 6;
  localparam logic [UNIT_MAN_W-1:0] PILOT_MAN = 16'd32768;
  localparam logic [UNIT_EXP_W-1:0] PILOT_EXP = 5'd15;
  localparam logic signed [NEW_W-1:0] H_MAX = NEW_W'(32767);
  localparam logic signed [NEW_W-1:0] H_MIN = -NEW_W'(32768);

  // One spare bit, so that a 7-bit index never reads past the table
  localparam logic [S7_LEN:0] S7_BITS = {1'b0, s7_sequence()};
  localparam logic [PILOT_MAX-1:0] LTF_BITS_80 = pilot_ltf_bits(BW_80);
  localparam logic [PILOT_MAX-1:0] LTF_BITS_160 = pilot_ltf_bits(BW_160);
  localparam logic [PILOT_MAX-1:0] LTF_BITS_320 = pilot_ltf_bits(BW_320);

  typedef struct packed {
    logic signed [TONE_W-1:0] tone;
    logic [PPDU_W-1:0] ppdu;
    kind_e kind;
    logic [DSYM_W-1:0] dsym;
    logic [1:0] n_ss_m1;
    logic pilot;
    logic skip;
    logic gate;
    mod_e modulation;
    logic [TRACK_MU_W-1:0] mu;
    logic [N_SS_MAX-1:0] active;
    logic [N_SS_MAX-1:0] negate;
    cs16_t [N_SS_MAX-1:0] x;
    logic signed [ANGLE_W-1:0] phase;
  } in_t;

  typedef struct packed {
    logic signed [TONE_W-1:0] tone;
    logic [PPDU_W-1:0] ppdu;
    logic [DSYM_W-1:0] dsym;
    logic [1:0] n_ss_m1;
    logic skip;
    logic gate;
    level_t [N_SS_MAX-1:0] level;
    logic [UNIT_MAN_W-1:0] man;
    logic [ROUND_SHIFT_W-1:0] round_shift;
    logic [STEP_SHIFT_W-1:0] step_shift;
  } info_t;

  typedef struct packed {
    logic signed [HPROD_W-1:0] rr;
    logic signed [HPROD_W-1:0] ii;
    logic signed [HPROD_W-1:0] ri;
    logic signed [HPROD_W-1:0] ir;
  } hprod_t;

  typedef struct packed {
    logic signed [UPROD_W-1:0] rr;
    logic signed [UPROD_W-1:0] ii;
    logic signed [UPROD_W-1:0] ri;
    logic signed [UPROD_W-1:0] ir;
  } uprod_t;

  // Nearest level 2u - (2^a - 1) of one axis, ties to the upper level
  function automatic logic signed [LEVEL_W-1:0] slice(input logic signed [SIG_W-1:0] x,
                                                      input logic [2:0] bits);
    logic signed [SIG_W+2:0] top;
    logic signed [SIG_W+2:0] index;
    top   = ((SIG_W + 3)'(1) <<< bits) - (SIG_W + 3)'(1);
    index = ((SIG_W + 3)'(x) + ((SIG_W + 3)'(256) <<< bits)) >>> 9;
    if (index < 0) begin
      index = '0;
    end else if (index > top) begin
      index = top;
    end
    return LEVEL_W'((index <<< 1) - top);
  endfunction

  // Bin delay line
  ant16_t ybin_r;
  ant16_t ybin_out;
  logic ybin_valid_r;
  logic [DELAY_AW-1:0] write_addr_r;
  logic [DELAY_AW-1:0] read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ybin_valid_r <= 1'b0;
      write_addr_r <= '0;
      // The read pointer trails by Y_DELAY - 1 from its own flop, so no
      // subtractor drives the RAM's address fanout
      read_addr_r  <= -DELAY_AW'(Y_DELAY - 1);
    end else begin
      ybin_valid_r <= i_ytone.valid;
      write_addr_r <= write_addr_r + 1'b1;
      read_addr_r  <= read_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < N_ANT; a++) begin
      ybin_r[a] <= i_carrier.ant_mask[a] ? i_ytone.y[a] : '0;
    end
  end

  ane_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(DELAY_W)
  ) u_bin_delay (
      .i_clk    (i_clk),
      .i_wr_en  (ybin_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(ybin_r),
      .i_rd_en  (i_upd.valid),
      .i_rd_addr(read_addr_r),
      .o_rd_data(ybin_out)
  );

  // Input register, drop check, gate and pilot signs
  // Only some fields of the records are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ctx;
  track_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic hold;
  logic gate;
  logic [N_SS_MAX-1:0] active;
  logic [N_SS_MAX-1:0] negate;
  logic [PILOT_MAX-1:0] ltf_bits;
  in_t in_r;

  always_comb begin
    case (i_carrier.bw)
      BW_80:   ltf_bits = LTF_BITS_80;
      BW_160:  ltf_bits = LTF_BITS_160;
      default: ltf_bits = LTF_BITS_320;
    endcase
  end

  always_comb begin
    logic [DSYM_W:0] symbol;
    logic [DSYM_W:0] period_mask;
    logic [S7_FOLD_W-1:0] index;
    mfloat_t threshold;
    logic any_below;
    ctx = i_ctx[i_upd.tag.ppdu[0]];
    cfg = i_track[i_upd.tag.ppdu[0]];
    take = i_upd.valid && ctx.valid && !ctx.aborted && ctx.ppdu == i_upd.tag.ppdu
      && i_upd.tag.kind == KIND_DATA && cfg.enable;
    symbol = (DSYM_W + 1)'(i_upd.tag.dsym) + 1'b1;
    period_mask = ((DSYM_W + 1)'(1) << mid_log2(ctx.hdr.mid_period)) - 1'b1;
    hold = i_upd.tag.last || (ctx.hdr.mid_period != MID_NONE && (symbol & period_mask) == '0);
    threshold = gate_threshold(ctx.hdr.modulation);
    any_below = 1'b0;
    for (int s = 0; s < N_SS_MAX; s++) begin
      active[s] = s <= int'(ctx.hdr.n_ss_m1);
      if (active[s] && mfloat_below(i_upd.sinr[s], threshold)) begin
        any_below = 1'b1;
      end
      // (d + 1 + s) mod 127 by folding, since 128 is 1 modulo 127
      index = S7_FOLD_W'(symbol[S7_IDX_W-1:0]) + S7_FOLD_W'(symbol[DSYM_W:S7_IDX_W])
          + S7_FOLD_W'(s);
      index = index >= S7_FOLD_W'(S7_LEN) ? index - S7_FOLD_W'(S7_LEN) : index;
      negate[s] = ltf_bits[i_upd.pidx] ^ S7_BITS[index[S7_IDX_W-1:0]];
    end
    gate = !i_upd.pilot && any_below;
  end

  // Valid of every stage from the input register to the shift stage
  logic vld_r[ST_IN:ST_SHIFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = ST_IN; c <= ST_SHIFT; c++) begin
        vld_r[c] <= 1'b0;
      end
    end else begin
      vld_r[ST_IN] <= take;
      for (int c = ST_IN + 1; c <= ST_SHIFT; c++) begin
        vld_r[c] <= vld_r[c-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_r.tone <= i_upd.tone;
    in_r.ppdu <= i_upd.tag.ppdu;
    in_r.kind <= i_upd.tag.kind;
    in_r.dsym <= i_upd.tag.dsym;
    in_r.n_ss_m1 <= ctx.hdr.n_ss_m1;
    in_r.pilot <= i_upd.pilot;
    in_r.skip <= hold || gate;
    in_r.gate <= gate && !hold;
    in_r.modulation <= ctx.hdr.modulation;
    in_r.mu <= cfg.mu;
    in_r.active <= active;
    in_r.negate <= negate;
    in_r.x <= i_upd.x;
    in_r.phase <= i_upd.phase;
  end

  // Derotation of the bins by the tracker's phase
  // The four rotators run in step with the stage valids
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_ANT-1:0] turned_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  ant16_t turned;

  for (genvar a = 0; a < N_ANT; a++) begin : g_rotate
    ane_cordic_rot #(
        .W   (SIG_W),
        .ITER(TRACK_ROT_ITER)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(vld_r[ST_IN]),
        .i_x    (ybin_out[a].re),
        .i_y    (ybin_out[a].im),
        .i_angle(in_r.phase),
        .o_valid(turned_valid[a]),
        .o_x    (turned[a].re),
        .o_y    (turned[a].im)
    );
  end

  // Decisions or pilot values, and the unit-power factor
  info_t info_r[ST_LEVEL:ST_SHIFT];
  info_t info_nxt;

  always_comb begin
    logic [2:0] bits;
    logic [UNIT_EXP_W-1:0] exp;
    bits = axis_bits(in_r.modulation);
    info_nxt.tone = in_r.tone;
    info_nxt.ppdu = in_r.ppdu;
    info_nxt.dsym = in_r.dsym;
    info_nxt.n_ss_m1 = in_r.n_ss_m1;
    info_nxt.skip = in_r.skip;
    info_nxt.gate = in_r.gate;
    for (int s = 0; s < N_SS_MAX; s++) begin
      if (!in_r.active[s]) begin
        info_nxt.level[s] = '0;
      end else if (in_r.pilot) begin
        info_nxt.level[s].re = in_r.negate[s] ? -LEVEL_W'(1) : LEVEL_W'(1);
        info_nxt.level[s].im = '0;
      end else begin
        info_nxt.level[s].re = slice(in_r.x[s].re, bits);
        info_nxt.level[s].im = in_r.modulation == MOD_BPSK ? '0 : slice(in_r.x[s].im, bits);
      end
    end
    if (in_r.pilot) begin
      info_nxt.man = PILOT_MAN;
      exp = PILOT_EXP;
    end else begin
      info_nxt.man = unit_man(in_r.modulation);
      exp = unit_exp(in_r.modulation);
    end
    info_nxt.round_shift = ROUND_SHIFT_W'(exp - 1'b1);
    info_nxt.step_shift  = STEP_SHIFT_W'(exp) + STEP_SHIFT_W'(in_r.mu) - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    info_r[ST_LEVEL] <= info_nxt;
    for (int c = ST_LEVEL + 1; c <= ST_SHIFT; c++) begin
      info_r[c] <= info_r[c-1];
    end
  end

  // H store read, timed so that the word meets the tone's decisions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hrd.valid <= '0;
    end else begin
      o_hrd.valid[0] <= vld_r[ST_HRD-1] && !info_r[ST_HRD-1].tone[0];
      o_hrd.valid[1] <= vld_r[ST_HRD-1] && info_r[ST_HRD-1].tone[0];
    end
  end

  always_ff @(posedge i_clk) begin
    o_hrd.word <= tone_word(info_r[ST_HRD-1].tone);
  end

  // H of the tone, kept until the new H is formed
  hmat_t h_word;
  hmat_t h_r[ST_HPROD:ST_SHIFT];

  assign h_word = i_hwords.h[info_r[ST_HWORD].tone[0]];

  always_ff @(posedge i_clk) begin
    h_r[ST_HPROD] <= h_word;
    for (int c = ST_HPROD + 1; c <= ST_SHIFT; c++) begin
      h_r[c] <= h_r[c-1];
    end
  end

  // H x: products with the levels
  hprod_t [N_ANT-1:0][N_SS_MAX-1:0] hprod_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        hprod_r[r][s].rr <= HPROD_W'(h_word[r][s].re) * HPROD_W'(info_r[ST_HWORD].level[s].re);
        hprod_r[r][s].ii <= HPROD_W'(h_word[r][s].im) * HPROD_W'(info_r[ST_HWORD].level[s].im);
        hprod_r[r][s].ri <= HPROD_W'(h_word[r][s].re) * HPROD_W'(info_r[ST_HWORD].level[s].im);
        hprod_r[r][s].ir <= HPROD_W'(h_word[r][s].im) * HPROD_W'(info_r[ST_HWORD].level[s].re);
      end
    end
  end

  // H x: streams 0 and 1, and 2 and 3
  logic signed [PAIR_W-1:0] pair_re_r[N_ANT][2];
  logic signed [PAIR_W-1:0] pair_im_r[N_ANT][2];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int p = 0; p < 2; p++) begin
        pair_re_r[r][p] <= PAIR_W'(hprod_r[r][2*p].rr) - PAIR_W'(hprod_r[r][2*p].ii)
          + PAIR_W'(hprod_r[r][2*p+1].rr) - PAIR_W'(hprod_r[r][2*p+1].ii);
        pair_im_r[r][p] <= PAIR_W'(hprod_r[r][2*p].ri) + PAIR_W'(hprod_r[r][2*p].ir)
          + PAIR_W'(hprod_r[r][2*p+1].ri) + PAIR_W'(hprod_r[r][2*p+1].ir);
      end
    end
  end

  // H x: sum over the streams, on the level grid
  logic signed [HSUM_W-1:0] hsum_re_r[N_ANT];
  logic signed [HSUM_W-1:0] hsum_im_r[N_ANT];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      hsum_re_r[r] <= HSUM_W'(pair_re_r[r][0]) + HSUM_W'(pair_re_r[r][1]);
      hsum_im_r[r] <= HSUM_W'(pair_im_r[r][0]) + HSUM_W'(pair_im_r[r][1]);
    end
  end

  // H x: unit-power factor
  logic signed [HX_W-1:0] hx_re_r[N_ANT];
  logic signed [HX_W-1:0] hx_im_r[N_ANT];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      hx_re_r[r] <= HX_W'(hsum_re_r[r]) * HX_W'(signed'({1'b0, info_r[ST_HSUM].man}));
      hx_im_r[r] <= HX_W'(hsum_im_r[r]) * HX_W'(signed'({1'b0, info_r[ST_HSUM].man}));
    end
  end

  // Error. With t = floor(c P 2^(1 - C_EXP)), y' - floor(c P + 1/2) is
  // floor((2 y' - t) / 2), so the rounding costs no adder of its own.
  logic signed [ERR_W-1:0] err_re_r[N_ANT];
  logic signed [ERR_W-1:0] err_im_r[N_ANT];

  always_ff @(posedge i_clk) begin
    logic signed [HX_W-1:0] hx_re;
    logic signed [HX_W-1:0] hx_im;
    logic signed [HX_W-1:0] twice_re;
    logic signed [HX_W-1:0] twice_im;
    for (int r = 0; r < N_ANT; r++) begin
      hx_re = hx_re_r[r] >>> info_r[ST_HX].round_shift;
      hx_im = hx_im_r[r] >>> info_r[ST_HX].round_shift;
      twice_re = (HX_W'(turned[r].re) <<< 1) - hx_re;
      twice_im = (HX_W'(turned[r].im) <<< 1) - hx_im;
      err_re_r[r] <= ERR_W'(twice_re >>> 1);
      err_im_r[r] <= ERR_W'(twice_im >>> 1);
    end
  end

  // Step: error times the unit-power factor
  logic signed [SCALED_W-1:0] scaled_re_r[N_ANT];
  logic signed [SCALED_W-1:0] scaled_im_r[N_ANT];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      scaled_re_r[r] <= SCALED_W'(err_re_r[r]) * SCALED_W'(signed'({1'b0, info_r[ST_ERROR].man}));
      scaled_im_r[r] <= SCALED_W'(err_im_r[r]) * SCALED_W'(signed'({1'b0, info_r[ST_ERROR].man}));
    end
  end

  // Step: products with the conjugate levels
  uprod_t [N_ANT-1:0][N_SS_MAX-1:0] uprod_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        uprod_r[r][s].rr <= UPROD_W'(scaled_re_r[r]) * UPROD_W'(info_r[ST_SCALED].level[s].re);
        uprod_r[r][s].ii <= UPROD_W'(scaled_im_r[r]) * UPROD_W'(info_r[ST_SCALED].level[s].im);
        uprod_r[r][s].ri <= UPROD_W'(scaled_re_r[r]) * UPROD_W'(info_r[ST_SCALED].level[s].im);
        uprod_r[r][s].ir <= UPROD_W'(scaled_im_r[r]) * UPROD_W'(info_r[ST_SCALED].level[s].re);
      end
    end
  end

  // Step: e conj(l) on the scaled grid
  logic signed [USUM_W-1:0] usum_re_r[N_ANT][N_SS_MAX];
  logic signed [USUM_W-1:0] usum_im_r[N_ANT][N_SS_MAX];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        usum_re_r[r][s] <= USUM_W'(uprod_r[r][s].rr) + USUM_W'(uprod_r[r][s].ii);
        usum_im_r[r][s] <= USUM_W'(uprod_r[r][s].ir) - USUM_W'(uprod_r[r][s].ri);
      end
    end
  end

  // Step: 2^-mu and the exponent of the factor, all but the rounding bit
  logic signed [STEP_W-1:0] step_re_r[N_ANT][N_SS_MAX];
  logic signed [STEP_W-1:0] step_im_r[N_ANT][N_SS_MAX];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        step_re_r[r][s] <= STEP_W'(usum_re_r[r][s] >>> info_r[ST_USUM].step_shift);
        step_im_r[r][s] <= STEP_W'(usum_im_r[r][s] >>> info_r[ST_USUM].step_shift);
      end
    end
  end

  // New H. H + floor((t + 1) / 2) is floor((2 H + t + 1) / 2), one adder
  // with a carry in, then saturation to 16 bits.
  hmat_t h_new;

  always_comb begin
    logic signed [NEW_W-1:0] sum_re;
    logic signed [NEW_W-1:0] sum_im;
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        sum_re = ((NEW_W'(h_r[ST_SHIFT][r][s].re) <<< 1) + NEW_W'(step_re_r[r][s]) + NEW_W'(1))
          >>> 1;
        sum_im = ((NEW_W'(h_r[ST_SHIFT][r][s].im) <<< 1) + NEW_W'(step_im_r[r][s]) + NEW_W'(1))
          >>> 1;
        if (sum_re > H_MAX) begin
          h_new[r][s].re = SIG_W'(H_MAX);
        end else if (sum_re < H_MIN) begin
          h_new[r][s].re = SIG_W'(H_MIN);
        end else begin
          h_new[r][s].re = SIG_W'(sum_re);
        end
        if (sum_im > H_MAX) begin
          h_new[r][s].im = SIG_W'(H_MAX);
        end else if (sum_im < H_MIN) begin
          h_new[r][s].im = SIG_W'(H_MIN);
        end else begin
          h_new[r][s].im = SIG_W'(sum_im);
        end
      end
    end
  end

  // Noise variance per context entry, from the MIMO and midamble passes
  mfloat_t sigma2_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma2_r[0] <= '0;
      sigma2_r[1] <= '0;
    end else if (i_hrec.valid && i_hrec.pass != PASS_HDR) begin
      sigma2_r[i_hrec.ppdu[0]] <= i_hrec.sigma2;
    end
  end

  // Refresh record, write pointer and skip pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_href.valid <= 1'b0;
      o_skip <= 1'b0;
      o_wptr.valid <= 1'b0;
    end else begin
      o_href.valid <= vld_r[ST_SHIFT];
      o_skip <= vld_r[ST_SHIFT] && info_r[ST_SHIFT].gate;
      if (vld_r[ST_SHIFT]) begin
        o_wptr.valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_href.skip <= info_r[ST_SHIFT].skip;
    o_href.ppdu <= info_r[ST_SHIFT].ppdu;
    o_href.dsym <= info_r[ST_SHIFT].dsym;
    o_href.n_ss_m1 <= info_r[ST_SHIFT].n_ss_m1;
    o_href.tone <= info_r[ST_SHIFT].tone;
    o_href.h <= info_r[ST_SHIFT].skip ? h_r[ST_SHIFT] : h_new;
    o_href.sigma2 <= sigma2_r[info_r[ST_SHIFT].ppdu[0]];
    if (vld_r[ST_SHIFT]) begin
      o_wptr.ppdu <= info_r[ST_SHIFT].ppdu;
      o_wptr.dsym <= info_r[ST_SHIFT].dsym;
      o_wptr.tone <= info_r[ST_SHIFT].tone;
    end
  end

  // Busy while a taken tone is inside, its record included
  always_comb begin
    o_busy = o_href.valid;
    for (int c = ST_IN; c <= ST_SHIFT; c++) begin
      o_busy = o_busy || vld_r[c];
    end
  end

  // Assertions
  if (ST_OUT != TRACK_LAT || ST_HRD != TRACK_HRD_LAT) begin : g_latency_check
    $error("ane_chan_update: stages do not match TRACK_LAT and TRACK_HRD_LAT");
  end

  if (TRACK_HLOOP_LAT % 2 != 1) begin : g_loop_check
    $error("ane_chan_update: loop latency %0d is not odd", TRACK_HLOOP_LAT);
  end

  if (Y_DELAY < 2 || Y_DELAY > DELAY_DEPTH) begin : g_delay_check
    $error("ane_chan_update: bin delay of %0d outside the delay line", Y_DELAY);
  end

  // The refresh loop sizes its busy window and TRACK_WLOOP_LAT from
  // TRACK_Y_DELAY, so the bin delay must be that value
  if (LOOP_DELAY_CHECK && Y_DELAY != TRACK_Y_DELAY) begin : g_loop_delay_check
    $error("ane_chan_update: bin delay %0d is not TRACK_Y_DELAY (%0d)", Y_DELAY, TRACK_Y_DELAY);
  end

`ifndef SYNTHESIS
  // The disable condition reads current values, so a check that looks back
  // also needs the reset high on every edge it reaches, which this counter
  // of edges since the reset tells.
  localparam int unsigned SVA_SETTLED_W = $clog2(HSTORE_WB_LAT + 1);

  logic [SVA_SETTLED_W-1:0] sva_settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_settled_r <= '0;
    end else if (sva_settled_r != SVA_SETTLED_W'(HSTORE_WB_LAT)) begin
      sva_settled_r <= sva_settled_r + 1'b1;
    end
  end

  localparam int unsigned LOOP = TRACK_LAT - TRACK_HRD_LAT;

  // Reads of the last LOOP cycles, for the loop checks
  hrd_t hrd_seen_r[LOOP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < int'(LOOP); c++) begin
        hrd_seen_r[c].valid <= '0;
      end
    end else begin
      hrd_seen_r[0] <= o_hrd;
      for (int c = 1; c < int'(LOOP); c++) begin
        hrd_seen_r[c] <= hrd_seen_r[c-1];
      end
    end
  end

  // Input order and slots
  logic signed [TONE_W-1:0] last_tone_r;
  logic [PPDU_W-1:0] last_ppdu_r;
  logic [DSYM_W-1:0] last_dsym_r;
  logic cycle_r;
  logic slot_r;
  logic slot_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 1'b0;
      slot_set_r <= 1'b0;
    end else begin
      cycle_r <= !cycle_r;
      if (take && !slot_set_r) begin
        slot_r <= i_upd.tone[0] ^ cycle_r;
        slot_set_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      last_tone_r <= i_upd.tone;
      last_ppdu_r <= i_upd.tag.ppdu;
      last_dsym_r <= i_upd.tag.dsym;
    end
  end

  // The order checks look only at tones taken out of reset, because the
  // tracker may still offer a tone in the cycle in which reset is released
  // and the disable condition no longer holds
  logic order_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_known_r <= 1'b0;
    end else if (take) begin
      order_known_r <= 1'b1;
    end
  end

  a_first_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take && i_upd.first |-> i_upd.tone == -TONE_W'(tone_max(
      i_carrier.bw
  )))
  else $error("ane_chan_update: symbol starts at tone %0d", i_upd.tone);

  a_tones_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && order_known_r && take && !i_upd.first |-> i_upd.tone > last_tone_r
      && i_upd.tag.ppdu == last_ppdu_r
      && i_upd.tag.dsym == last_dsym_r)
  else $error("ane_chan_update: tone %0d after %0d", i_upd.tone, last_tone_r);

  a_tone_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take && slot_set_r |-> (i_upd.tone[0] ^ cycle_r) == slot_r)
  else $error("ane_chan_update: tone %0d outside its parity slot", i_upd.tone);

  // Symbol framing. Every occupied tone of a symbol comes in order, from the
  // first flag at -k_max to the last flag at +k_max, before the next
  // symbol's first tone. A symbol of a PPDU that was aborted or has left its
  // entry may stop short, since its remaining tones are no longer taken.
  logic framed_r;
  logic symbol_open_r;
  logic [PPDU_W-1:0] symbol_ppdu_r;
  logic symbol_live;
  logic signed [TONE_W-1:0] next_tone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framed_r <= 1'b0;
      symbol_open_r <= 1'b0;
    end else if (take) begin
      framed_r <= framed_r || i_upd.first;
      symbol_open_r <= !i_upd.last && (symbol_open_r || i_upd.first);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_upd.first) begin
      symbol_ppdu_r <= i_upd.tag.ppdu;
    end
  end

  always_comb begin
    symbol_live = symbol_open_r && i_ctx[symbol_ppdu_r[0]].valid
      && !i_ctx[symbol_ppdu_r[0]].aborted && i_ctx[symbol_ppdu_r[0]].ppdu == symbol_ppdu_r;
    next_tone = last_tone_r == -TONE_W'(2) ? TONE_W'(2) : last_tone_r + 1'b1;
  end

  a_last_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && i_upd.last |-> i_upd.tone == TONE_W'(tone_max(
      i_carrier.bw
  )))
  else $error("ane_chan_update: symbol ends at tone %0d", $sampled(i_upd.tone));

  a_symbol_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_upd.first |-> !symbol_live)
  else
    $error(
        "ane_chan_update: symbol %0d stopped at %0d", $sampled(last_dsym_r), $sampled(last_tone_r)
    );

  a_tone_in_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && framed_r && !i_upd.first |-> symbol_open_r)
  else $error("ane_chan_update: tone %0d after the last tone of its symbol", $sampled(i_upd.tone));

  a_tones_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && symbol_open_r && !i_upd.first |-> i_upd.tone == next_tone)
  else
    $error(
        "ane_chan_update: tone %0d follows tone %0d", $sampled(i_upd.tone), $sampled(last_tone_r)
    );

  // Tags of the delayed bins
  // The tags travel in a simulation-only copy of the delay line, because no
  // logic reads them and synthesis would drop their RAM column anyway. The
  // copy shares the bins' pointers, enables and wrapper, so the join check
  // still covers their addressing and read timing.
  typedef struct packed {
    logic signed [TONE_W-1:0] tone;
    logic [PPDU_W-1:0] ppdu;
    kind_e kind;
    logic [DSYM_W-1:0] dsym;
  } ytag_t;

  ytag_t ytag_r;
  ytag_t ytag_out;

  always_ff @(posedge i_clk) begin
    ytag_r.tone <= i_ytone.tone;
    ytag_r.ppdu <= i_ytone.tag.ppdu;
    ytag_r.kind <= i_ytone.tag.kind;
    ytag_r.dsym <= i_ytone.tag.dsym;
  end

  ane_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH($bits(ytag_t))
  ) u_tag_delay (
      .i_clk    (i_clk),
      .i_wr_en  (ybin_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(ytag_r),
      .i_rd_en  (i_upd.valid),
      .i_rd_addr(read_addr_r),
      .o_rd_data(ytag_out)
  );

  // Join of the tracker's tone and its bins
  a_join_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[ST_IN] |-> ytag_out.tone == in_r.tone && ytag_out.ppdu == in_r.ppdu
      && ytag_out.kind == in_r.kind && ytag_out.dsym == in_r.dsym)
  else
    $error(
        "ane_chan_update: tone %0d of symbol %0d met the bins of tone %0d of symbol %0d",
        in_r.tone,
        in_r.dsym,
        ytag_out.tone,
        ytag_out.dsym
    );

  a_read_trails_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_addr_r == write_addr_r - DELAY_AW'(Y_DELAY - 1))
  else $error("ane_chan_update: delay line read out of step with its write");

  // H store loop
  a_one_half_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hrd.valid != 2'b11)
  else $error("ane_chan_update: read of both halves");

  a_hword_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[ST_HWORD] |-> i_hwords.valid[info_r[ST_HWORD].tone[0]])
  else $error("ane_chan_update: no H store word for tone %0d", info_r[ST_HWORD].tone);

  a_loop_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_href.valid |-> hrd_seen_r[LOOP-1].valid[o_href.tone[0]]
      && hrd_seen_r[LOOP-1].word == tone_word(
      o_href.tone
  ))
  else $error("ane_chan_update: record of tone %0d out of step with its read", o_href.tone);

  a_read_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hrd_seen_r[LOOP-1].valid != '0 |-> o_href.valid)
  else $error("ane_chan_update: read of word %0d without a record", hrd_seen_r[LOOP-1].word);

  for (genvar h = 0; h < N_LANES; h++) begin : g_half_check
    a_read_clear_of_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_settled_r == SVA_SETTLED_W'(HSTORE_WB_LAT) && o_hrd.valid[h] |-> !$past(
        o_href.valid && !o_href.skip && o_href.tone[0] == 1'(h), HSTORE_WB_LAT
    ))
    else $error("ane_chan_update: read of half %0d meets a write-back", h);
  end

  // Outputs
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_href.valid && o_hrd.valid == '0 && !o_skip
      && !o_busy && !o_wptr.valid)
  else $error("ane_chan_update: output valid in reset");

  a_skip_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_skip |-> o_href.valid && o_href.skip)
  else $error("ane_chan_update: skip pulse without a skipped record");
`endif

endmodule
