// Linear detector: x = G y for one tone per cycle with 16 complex multiplies.
// The weight row of the tone is read from the store, which answers a fixed
// number of cycles later, so the bins wait in a delay line. Each row carries
// its own exponent, x[s] = round(2^(exp[s] - G_FRAC) sum_r G[s][r] y[r]),
// saturated to 16 bits on the Q8 grid. HDR has one stream, DATA n_ss.
module ane_detector
  import ane_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  ytone_t     i_ytone,
    input  ctx_table_t i_ctx,
    output wrd_t       o_wrd,
    input  wrec_t      i_wrec,
    output eq_t        o_eq
);

  localparam int unsigned G_FRAC = 15;
  localparam int unsigned CMUL_LATENCY = 2;
  localparam int unsigned PRODUCT_W = 2 * SIG_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned LEFT_MAX = 16;
  localparam int unsigned SHIFTED_W = SUM_W + LEFT_MAX + 1;
  localparam int unsigned SHIFT_W = 8;
  // Weight arrival to the shift stage
  localparam int unsigned EXP_DELAY = CMUL_LATENCY + 2;
  // Weight arrival to the output register input
  localparam int unsigned INFO_DELAY = EXP_DELAY + 1;
  localparam logic signed [SHIFTED_W-1:0] X_MAX = SHIFTED_W'(32767);
  localparam logic signed [SHIFTED_W-1:0] X_MIN = -SHIFTED_W'(32768);

  typedef struct packed {
    logic first;
    logic last;
    logic pilot;
    logic [PILOT_IDX_W-1:0] pidx;
    logic signed [TONE_W-1:0] tone;
    tag_t tag;
    logic [2:0] n_ss;
  } info_t;

  // Input register and weight read
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t   ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   keep;
  ant16_t y_r;
  info_t  info_r;
  logic   valid_r;

  always_comb begin
    ctx = i_ctx[i_ytone.tag.ppdu[0]];
    keep = i_ytone.valid && ctx.valid && !ctx.aborted && ctx.ppdu == i_ytone.tag.ppdu
      && (i_ytone.tag.kind == KIND_HDR || i_ytone.tag.kind == KIND_DATA);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_wrd.valid <= 1'b0;
    end else begin
      valid_r <= keep;
      o_wrd.valid <= keep;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wrd.bank <= i_ytone.tag.ppdu[0];
    o_wrd.tone <= i_ytone.tone;
    y_r <= i_ytone.y;
    info_r.first <= i_ytone.first;
    info_r.last <= i_ytone.last;
    info_r.pilot <= i_ytone.pilot;
    info_r.pidx <= i_ytone.pidx;
    info_r.tone <= i_ytone.tone;
    info_r.tag <= i_ytone.tag;
    info_r.n_ss <= i_ytone.tag.kind == KIND_HDR ? 3'd1 : 3'(ctx.hdr.n_ss_m1) + 3'd1;
  end

  // Bins wait for the weights
  ant16_t y_w;
  info_t info_w;
  logic [WSTORE_RD_LAT-1:0] valid_w_r;

  ane_delay #(
      .WIDTH($bits(ant16_t) + $bits(info_t)),
      .DELAY(WSTORE_RD_LAT)
  ) u_bin_delay (
      .i_clk(i_clk),
      .i_d  ({y_r, info_r}),
      .o_q  ({y_w, info_w})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_w_r <= '0;
    end else begin
      valid_w_r <= {valid_w_r[WSTORE_RD_LAT-2:0], valid_r};
    end
  end

  // Products
  logic signed [PRODUCT_W-1:0] product_re[N_SS_MAX][N_ANT];
  logic signed [PRODUCT_W-1:0] product_im[N_SS_MAX][N_ANT];

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_row
    for (genvar r = 0; r < N_ANT; r++) begin : g_col
      ane_cmul #(
          .A_W   (SIG_W),
          .B_W   (SIG_W),
          .OUT_W (PRODUCT_W),
          .SHIFT (0),
          .CONJ_B(1'b0)
      ) u_cmul (
          .i_clk (i_clk),
          .i_a_re(i_wrec.g[s][r].re),
          .i_a_im(i_wrec.g[s][r].im),
          .i_b_re(y_w[r].re),
          .i_b_im(y_w[r].im),
          .o_p_re(product_re[s][r]),
          .o_p_im(product_im[s][r])
      );
    end
  end

  // Row sums
  logic signed [SUM_W-1:0] pair_re_r[N_SS_MAX] [2];
  logic signed [SUM_W-1:0] pair_im_r[N_SS_MAX] [2];
  logic signed [SUM_W-1:0] sum_re_r [N_SS_MAX];
  logic signed [SUM_W-1:0] sum_im_r [N_SS_MAX];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      for (int half = 0; half < 2; half++) begin
        pair_re_r[s][half] <= SUM_W'(product_re[s][2*half]) + SUM_W'(product_re[s][2*half+1]);
        pair_im_r[s][half] <= SUM_W'(product_im[s][2*half]) + SUM_W'(product_im[s][2*half+1]);
      end
      sum_re_r[s] <= pair_re_r[s][0] + pair_re_r[s][1];
      sum_im_r[s] <= pair_im_r[s][0] + pair_im_r[s][1];
    end
  end

  // Row exponent: left shift, or right shift keeping the rounding bit
  logic signed [N_SS_MAX-1:0][EXP_W-1:0] exp_d;
  logic signed [SHIFTED_W-1:0] shifted_re_r[N_SS_MAX];
  logic signed [SHIFTED_W-1:0] shifted_im_r[N_SS_MAX];
  logic [N_SS_MAX-1:0] round_r;

  ane_delay #(
      .WIDTH(N_SS_MAX * EXP_W),
      .DELAY(EXP_DELAY)
  ) u_exp_delay (
      .i_clk(i_clk),
      .i_d  (i_wrec.exp),
      .o_q  (exp_d)
  );

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      logic signed [SHIFT_W-1:0] right;
      right = SHIFT_W'(G_FRAC) - SHIFT_W'($signed(exp_d[s]));
      if (right <= 0) begin
        shifted_re_r[s] <= SHIFTED_W'(sum_re_r[s]) <<< (-right);
        shifted_im_r[s] <= SHIFTED_W'(sum_im_r[s]) <<< (-right);
        round_r[s] <= 1'b0;
      end else begin
        shifted_re_r[s] <= SHIFTED_W'(sum_re_r[s]) >>> (right - 1);
        shifted_im_r[s] <= SHIFTED_W'(sum_im_r[s]) >>> (right - 1);
        round_r[s] <= 1'b1;
      end
    end
  end

  // Round, saturate and mask the unused streams
  info_t info_d;
  sinr_vec_t sinr_d;
  logic [EXP_DELAY:0] valid_d_r;
  cs16_t [N_SS_MAX-1:0] x_nxt;

  ane_delay #(
      .WIDTH($bits(info_t)),
      .DELAY(INFO_DELAY)
  ) u_info_delay (
      .i_clk(i_clk),
      .i_d  (info_w),
      .o_q  (info_d)
  );

  ane_delay #(
      .WIDTH($bits(sinr_vec_t)),
      .DELAY(INFO_DELAY)
  ) u_sinr_delay (
      .i_clk(i_clk),
      .i_d  (i_wrec.sinr),
      .o_q  (sinr_d)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d_r <= '0;
    end else begin
      valid_d_r <= {valid_d_r[EXP_DELAY-1:0], valid_w_r[WSTORE_RD_LAT-1]};
    end
  end

  function automatic logic signed [SIG_W-1:0] round_saturate(
      input logic signed [SHIFTED_W-1:0] value, input logic round);
    logic signed [SHIFTED_W-1:0] rounded;
    rounded = round ? (value + SHIFTED_W'(1)) >>> 1 : value;
    if (rounded > X_MAX) begin
      return SIG_W'(X_MAX);
    end else if (rounded < X_MIN) begin
      return SIG_W'(X_MIN);
    end
    return rounded[SIG_W-1:0];
  endfunction

  always_comb begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      if (s < int'(info_d.n_ss)) begin
        x_nxt[s].re = round_saturate(shifted_re_r[s], round_r[s]);
        x_nxt[s].im = round_saturate(shifted_im_r[s], round_r[s]);
      end else begin
        x_nxt[s] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eq.valid <= 1'b0;
    end else begin
      o_eq.valid <= valid_d_r[EXP_DELAY];
    end
  end

  always_ff @(posedge i_clk) begin
    o_eq.first <= info_d.first;
    o_eq.last <= info_d.last;
    o_eq.pilot <= info_d.pilot;
    o_eq.pidx <= info_d.pidx;
    o_eq.tone <= info_d.tone;
    o_eq.x <= x_nxt;
    o_eq.sinr <= sinr_d;
    o_eq.tag <= info_d.tag;
  end

  // Assertions
`ifndef SYNTHESIS
  a_one_read_per_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_wrd.valid |-> ##(WSTORE_RD_LAT + CMUL_LATENCY + 4) o_eq.valid)
  else $error("ane_detector: weight read without its equalized tone");

  a_streams_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> info_r.n_ss inside {[3'd1 : 3'd4]})
  else $error("ane_detector: %0d streams", info_r.n_ss);
`endif

endmodule
