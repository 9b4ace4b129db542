// MIMO and midamble training path, two adjacent tones per cycle. Each MLTF
// or MID symbol is turned back by the phase and slope that the LTF predicts
// for its window offset, plus the delay ramp, and multiplied by L[k]. All
// symbols of a group but the last are stored, and the last reads them back
// pair by pair to despread the Hadamard cover and feed the smoother, so the
// pass runs at the rate of the last symbol with a fixed latency. A group is
// the four MLTF symbols or the n_mid symbols of a midamble.
module ane_chest_mimo
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  logic                        i_last,
    input  logic signed [   TONE_W-1:0] i_tone,
    input  logic        [MID_IDX_W-1:0] i_symbol,
    input  logic        [MID_IDX_W-1:0] i_last_symbol,
    input  logic        [ OFFSET_W-1:0] i_offset,
    input  ant16_pair_t                 i_y,
    input  bw_e                         i_bw,
    input  logic signed [  OMEGA_W-1:0] i_omega,
    input  logic signed [    EPS_W-1:0] i_eps,
    input  logic signed [  ANGLE_W-1:0] i_ramp,
    input  logic                        i_smooth,
    input  logic        [          1:0] i_n_ss_m1,
    input  logic                        i_live,
    // Stores of the first three symbols of a group
    output logic        [  N_STORE-1:0] o_wr_en,
    output logic signed [   TONE_W-1:0] o_wr_tone,
    output ant16_pair_t                 o_wr_data,
    output logic                        o_rd_en,
    output logic signed [   TONE_W-1:0] o_rd_tone,
    input  ant16_pair_t                 i_rd_data    [N_STORE],
    // Despread and smoothed H
    output logic                        o_valid,
    output logic                        o_first,
    output logic                        o_last,
    output logic signed [   TONE_W-1:0] o_tone,
    output hrow_t       [    N_ANT-1:0] o_h          [N_LANES]
);
  localparam int unsigned ROT_W = BIN_W + 1;
  localparam int unsigned DT_W = OFFSET_W + 1;
  localparam int unsigned SPREAD_W = BIN_W + 2;
  localparam int unsigned N_CH = N_ANT * N_SS_MAX;
  localparam logic signed [BIN_W-1:0] BIN_MAX = signed'({1'b0, {(BIN_W - 1) {1'b1}}});
  localparam logic signed [BIN_W-1:0] BIN_MIN = signed'({1'b1, {(BIN_W - 1) {1'b0}}});

  function automatic logic signed [BIN_W-1:0] to_bin(input logic signed [ROT_W-1:0] value,
                                                     input logic negate);
    logic signed [ROT_W:0] signed_value;
    signed_value = negate ? -(ROT_W + 1)'(value) : (ROT_W + 1)'(value);
    if (signed_value > (ROT_W + 1)'(BIN_MAX)) begin
      return BIN_MAX;
    end else if (signed_value < (ROT_W + 1)'(BIN_MIN)) begin
      return BIN_MIN;
    end
    return BIN_W'(signed_value);
  endfunction

  // Phase prediction for the window: dt = offset - N/2
  logic        [           3:0] valid_r;
  logic                         first_r              [      4];
  logic                         last_r               [      4];
  logic signed [    TONE_W-1:0] tone_r               [      4];
  logic        [ MID_IDX_W-1:0] symbol_r             [      4];
  logic        [ MID_IDX_W-1:0] last_symbol_r        [      4];
  ant16_pair_t                  y_r                  [      4];
  logic signed [      DT_W-1:0] dt_r;
  logic signed [          31:0] base_r;
  logic signed [          31:0] base_rr;
  logic signed [          31:0] base_rrr;
  logic signed [     DT_W+23:0] slope_wide_r;
  logic signed [     DT_W+23:0] slope_wide_rr;
  logic signed [          31:0] slope_r;
  logic signed [     ROT_W-1:0] rot_in_re            [N_LANES] [N_ANT];
  logic signed [     ROT_W-1:0] rot_in_im            [N_LANES] [N_ANT];

  // After the derotator
  logic                         rot_valid;
  logic                         rot_first;
  logic                         rot_last;
  logic signed [    TONE_W-1:0] rot_tone;
  logic signed [     ROT_W-1:0] rot_re               [N_LANES] [N_ANT];
  logic signed [     ROT_W-1:0] rot_im               [N_LANES] [N_ANT];
  logic        [ MID_IDX_W-1:0] rot_symbol;
  logic        [ MID_IDX_W-1:0] rot_last_symbol;
  logic                         rot_despread;
  logic        [           2:0] lseq_occ_unused;
  logic        [           2:0] lseq_neg;
  logic                         coded_first_r;
  logic                         coded_last_r;
  logic                         coded_despread_r;
  logic        [ MID_IDX_W-1:0] coded_last_symbol_r;
  logic signed [    TONE_W-1:0] coded_tone_r;
  ant16_pair_t                  coded_r;

  // Despreading
  logic                         spread_valid_r;
  logic                         spread_first_r;
  logic                         spread_last_r;
  logic signed [    TONE_W-1:0] spread_tone_r;
  logic        [ MID_IDX_W-1:0] spread_last_symbol_r;
  ant16_pair_t                  stream_r;
  ant16_pair_t                  sym                  [ N_MLTF];
  logic signed [  SPREAD_W-1:0] half_re_r            [N_LANES] [N_ANT] [N_MLTF];
  logic signed [  SPREAD_W-1:0] half_im_r            [N_LANES] [N_ANT] [N_MLTF];
  logic                         half_valid_r;
  logic                         half_first_r;
  logic                         half_last_r;
  logic signed [    TONE_W-1:0] half_tone_r;
  logic signed [    SPREAD_W:0] col_re               [N_LANES] [ N_CH];
  logic signed [    SPREAD_W:0] col_im               [N_LANES] [ N_CH];
  logic        [           1:0] n_ss_m1_r;
  logic signed [     BIN_W-1:0] smooth_re            [N_LANES] [ N_CH];
  logic signed [     BIN_W-1:0] smooth_im            [N_LANES] [ N_CH];
  logic                         smooth_valid;
  logic        [TONE_MAX_W-1:0] k_max;

  assign k_max = tone_max(i_bw);

  // Stage 1: window offset relative to the LTF midpoint
  always_ff @(posedge i_clk) begin
    first_r[0] <= i_first;
    last_r[0] <= i_last;
    tone_r[0] <= i_tone;
    symbol_r[0] <= i_symbol;
    last_symbol_r[0] <= i_last_symbol;
    y_r[0] <= i_y;
    dt_r <= signed'(DT_W'(i_offset)) - signed'(DT_W'(fft_size(i_bw) >> 1));
    for (int unsigned s = 1; s < 4; s++) begin
      first_r[s] <= first_r[s-1];
      last_r[s] <= last_r[s-1];
      tone_r[s] <= tone_r[s-1];
      symbol_r[s] <= symbol_r[s-1];
      last_symbol_r[s] <= last_symbol_r[s-1];
      y_r[s] <= y_r[s-1];
    end
  end

  // Stages 2 and 3: products, with a spare register for retiming
  always_ff @(posedge i_clk) begin
    base_r <= i_omega * 32'(dt_r);
    slope_wide_r <= (DT_W + 24)'(i_eps) * (DT_W + 24)'(dt_r);
    base_rr <= base_r;
    slope_wide_rr <= slope_wide_r;
  end

  // Stage 4: slope in 2^-32 turns per tone, with the delay ramp added
  always_ff @(posedge i_clk) begin
    slope_r  <= 32'(slope_wide_rr >>> 8) + (32'(i_ramp) <<< 16);
    base_rrr <= base_rr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar a = 0; a < N_ANT; a++) begin : g_rot_in
      assign rot_in_re[l][a] = ROT_W'(y_r[3][l][a].re);
      assign rot_in_im[l][a] = ROT_W'(y_r[3][l][a].im);
    end
  end

  ane_chest_derot #(
      .W(ROT_W)
  ) u_derot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[3]),
      .i_first(first_r[3]),
      .i_last (last_r[3]),
      .i_tone (tone_r[3]),
      .i_re   (rot_in_re),
      .i_im   (rot_in_im),
      .i_base (base_rrr),
      .i_slope(slope_r),
      .o_valid(rot_valid),
      .o_first(rot_first),
      .o_last (rot_last),
      .o_tone (rot_tone),
      .o_re   (rot_re),
      .o_im   (rot_im)
  );

  ane_delay #(
      .WIDTH(2 * MID_IDX_W),
      .DELAY(DEROT_LATENCY)
  ) u_symbol_delay (
      .i_clk(i_clk),
      .i_d  ({symbol_r[3], last_symbol_r[3]}),
      .o_q  ({rot_symbol, rot_last_symbol})
  );

  assign rot_despread = rot_valid && (rot_symbol == rot_last_symbol);

  // Times L[k]
  ane_chest_lseq u_lseq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rot_valid),
      .i_first(rot_first),
      .i_tone (rot_tone),
      .i_k_max(k_max),
      .o_occ  (lseq_occ_unused),
      .o_neg  (lseq_neg)
  );

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        coded_r[l][a].re <= to_bin(rot_re[l][a], lseq_neg[l]);
        coded_r[l][a].im <= to_bin(rot_im[l][a], lseq_neg[l]);
      end
    end
    coded_first_r <= rot_first;
    coded_last_r <= rot_last;
    coded_tone_r <= rot_tone;
    coded_last_symbol_r <= rot_last_symbol;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coded_despread_r <= 1'b0;
      spread_valid_r <= 1'b0;
      half_valid_r <= 1'b0;
    end else begin
      coded_despread_r <= rot_despread;
      spread_valid_r <= coded_despread_r;
      half_valid_r <= spread_valid_r;
    end
  end

  // Symbol m of a group is written to store m a cycle after the derotator.
  // The last symbol reads the stores straight from the derotator, so the read
  // data meet it two cycles later, at the despreading stage. Once the PPDU is
  // no longer live the pass neither writes nor reads, so that the next PPDU's
  // LTF1 may follow an abort at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_en <= '0;
    end else begin
      for (int unsigned m = 0; m < N_STORE; m++) begin
        o_wr_en[m] <= rot_valid && i_live && !rot_despread && (32'(rot_symbol) == m);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_tone <= rot_tone;
  end

  assign o_rd_en   = rot_despread && i_live && (rot_last_symbol != '0);
  assign o_rd_tone = rot_tone;

  assign o_wr_data = coded_r;

  // Despread: H_i = 1/n sum_m A[i][m] Y_m L over the n symbols of the group,
  // kept as 4 H
  always_ff @(posedge i_clk) begin
    spread_first_r <= coded_first_r;
    spread_last_r <= coded_last_r;
    spread_tone_r <= coded_tone_r;
    spread_last_symbol_r <= coded_last_symbol_r;
    stream_r <= coded_r;
  end

  // A group of two enters the four-point transform twice and a single symbol
  // four times, which gives 4 H in the first n columns without a shift
  always_comb begin
    case (spread_last_symbol_r)
      MID_IDX_W'(0): begin
        for (int unsigned m = 0; m < N_MLTF; m++) begin
          sym[m] = stream_r;
        end
      end
      MID_IDX_W'(1): begin
        sym[0] = i_rd_data[0];
        sym[1] = stream_r;
        sym[2] = i_rd_data[0];
        sym[3] = stream_r;
      end
      default: begin
        for (int unsigned m = 0; m < N_STORE; m++) begin
          sym[m] = i_rd_data[m];
        end
        sym[N_MLTF-1] = stream_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    half_first_r <= spread_first_r;
    half_last_r  <= spread_last_r;
    half_tone_r  <= spread_tone_r;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        half_re_r[l][a][0] <= SPREAD_W'(sym[0][l][a].re) + SPREAD_W'(sym[1][l][a].re);
        half_re_r[l][a][1] <= SPREAD_W'(sym[0][l][a].re) - SPREAD_W'(sym[1][l][a].re);
        half_re_r[l][a][2] <= SPREAD_W'(sym[2][l][a].re) + SPREAD_W'(sym[3][l][a].re);
        half_re_r[l][a][3] <= SPREAD_W'(sym[2][l][a].re) - SPREAD_W'(sym[3][l][a].re);
        half_im_r[l][a][0] <= SPREAD_W'(sym[0][l][a].im) + SPREAD_W'(sym[1][l][a].im);
        half_im_r[l][a][1] <= SPREAD_W'(sym[0][l][a].im) - SPREAD_W'(sym[1][l][a].im);
        half_im_r[l][a][2] <= SPREAD_W'(sym[2][l][a].im) + SPREAD_W'(sym[3][l][a].im);
        half_im_r[l][a][3] <= SPREAD_W'(sym[2][l][a].im) - SPREAD_W'(sym[3][l][a].im);
      end
    end
  end

  // Columns beyond n_ss are zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_ss_m1_r <= '0;
    end else if (coded_despread_r && coded_first_r) begin
      n_ss_m1_r <= i_n_ss_m1;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        col_re[l][a*N_SS_MAX+0] = (SPREAD_W + 1)'(half_re_r[l][a][0]) +
            (SPREAD_W + 1)'(half_re_r[l][a][2]);
        col_re[l][a*N_SS_MAX+1] = (SPREAD_W + 1)'(half_re_r[l][a][1]) +
            (SPREAD_W + 1)'(half_re_r[l][a][3]);
        col_re[l][a*N_SS_MAX+2] = (SPREAD_W + 1)'(half_re_r[l][a][0]) -
            (SPREAD_W + 1)'(half_re_r[l][a][2]);
        col_re[l][a*N_SS_MAX+3] = (SPREAD_W + 1)'(half_re_r[l][a][1]) -
            (SPREAD_W + 1)'(half_re_r[l][a][3]);
        col_im[l][a*N_SS_MAX+0] = (SPREAD_W + 1)'(half_im_r[l][a][0]) +
            (SPREAD_W + 1)'(half_im_r[l][a][2]);
        col_im[l][a*N_SS_MAX+1] = (SPREAD_W + 1)'(half_im_r[l][a][1]) +
            (SPREAD_W + 1)'(half_im_r[l][a][3]);
        col_im[l][a*N_SS_MAX+2] = (SPREAD_W + 1)'(half_im_r[l][a][0]) -
            (SPREAD_W + 1)'(half_im_r[l][a][2]);
        col_im[l][a*N_SS_MAX+3] = (SPREAD_W + 1)'(half_im_r[l][a][1]) -
            (SPREAD_W + 1)'(half_im_r[l][a][3]);
        for (int unsigned s = 0; s < N_SS_MAX; s++) begin
          if (s > 32'(n_ss_m1_r)) begin
            col_re[l][a*N_SS_MAX+s] = '0;
            col_im[l][a*N_SS_MAX+s] = '0;
          end
        end
      end
    end
  end

  // The smoother adds the despreading sum and the final divide by four
  ane_chest_smooth #(
      .N_CH (N_CH),
      .IN_W (SPREAD_W + 1),
      .FRAC (2),
      .OUT_W(BIN_W)
  ) u_smooth (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (half_valid_r),
      .i_first (half_first_r),
      .i_last  (half_last_r),
      .i_tone  (half_tone_r),
      .i_re    (col_re),
      .i_im    (col_im),
      .i_enable(i_smooth),
      .i_k_max (k_max),
      .o_valid (smooth_valid),
      .o_first (o_first),
      .o_last  (o_last),
      .o_tone  (o_tone),
      .o_re    (smooth_re),
      .o_im    (smooth_im)
  );

  // Records of a PPDU that is no longer live are dropped
  assign o_valid = smooth_valid && i_live;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        for (int unsigned s = 0; s < N_SS_MAX; s++) begin
          o_h[l][a][s].re = smooth_re[l][a*N_SS_MAX+s];
          o_h[l][a][s].im = smooth_im[l][a*N_SS_MAX+s];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The last symbol of a group must find the others of its PPDU stored
  a_no_store_during_despread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> o_wr_en == '0)
  else $error("ane_chest_mimo: store written during the despread reads");

  // Groups of 1, 2 or 4 symbols, each symbol inside its group
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_last_symbol != MID_IDX_W'(2) && i_symbol <= i_last_symbol)
  else $error("ane_chest_mimo: symbol %0d of a group ending at %0d", i_symbol, i_last_symbol);
`endif

endmodule
