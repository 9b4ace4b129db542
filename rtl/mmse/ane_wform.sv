// Weight former. G = P^-1 H^H is formed per tone with H taken from a RAM delay
// line, each row is unbiased by 1 / (1 - b) with b = sigma^2 [P^-1]_ii and
// scaled to the Q8 grid of the PPDU's modulation, and the SINR (1 - b) / b
// goes out as a mini-float. On the header pass b is taken as [P^-1]_00 alone,
// so the SINR written is |h|^2, and the store applies 1 / sigma^2 at read. A
// zero P^-1, which the inverter gives a singular P, writes SINR 0 and zero
// weights.
module ane_wform
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // The other fields of the record come along with P^-1, so only H, the
    // tone and valid are taken here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrec_t      i_hrec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  herm_t      i_pinv,
    input  ctx_table_t i_ctx,
    output wwr_t       o_wwr
);

  localparam int unsigned H_DELAY = GRAM_LAT + INV_LAT;
  localparam int unsigned H_DEPTH = 1 << H_DELAY_AW;
  localparam int unsigned HX_W = M_W + SIG_W;
  localparam int unsigned G_W = HX_W + 3;
  localparam int unsigned SUM_W = 2 * M_W + 2;
  localparam int unsigned C_FRAC = 30;
  localparam int unsigned B_W = M_W + MAN_W;
  localparam int unsigned SP_W = C_FRAC + 1 + RECIP_OUT_W + 1;
  localparam int unsigned Q_W = 16;
  localparam int unsigned K_LOW_W = M_W / 2;
  localparam int unsigned HALF_PROD_W = M_W + K_LOW_W + 1;
  localparam int unsigned SIDE_W = $bits(mside_t);
  localparam int unsigned W_LAST = WFORM_LAT - 1;
  localparam logic signed [5:0] EXP_MAX = 6'sd31;
  localparam logic signed [5:0] EXP_MIN = -6'sd32;

  typedef logic signed [HX_W-1:0] hx_t;
  typedef logic signed [G_W-1:0] g_t;

  typedef struct packed {
    hx_t rr;
    hx_t ii;
    hx_t ri;
    hx_t ir;
  } cprod_t;

  // Grid scale 256 sqrt(2 (M - 1) / 3) as mantissa and exponent
  function automatic logic [Q_W+5:0] grid_scale(input mod_e modulation);
    case (modulation)
      MOD_QPSK:    return {16'd46341, -6'sd7};
      MOD_QAM16:   return {16'd51811, -6'sd6};
      MOD_QAM64:   return {16'd53090, -6'sd5};
      MOD_QAM256:  return {16'd53405, -6'sd4};
      MOD_QAM1024: return {16'd53484, -6'sd3};
      MOD_QAM4096: return {16'd53503, -6'sd2};
      default:     return {16'd32768, -6'sd7};
    endcase
  endfunction

  // Mini-float from a normalized 12-bit mantissa and exponent of its LSB
  function automatic mfloat_t to_mfloat(input logic [MAN_W-1:0] man, input mexp_t lsb_exp);
    mexp_wide_t exp;
    exp = mexp_wide_t'(lsb_exp) + mexp_wide_t'(MAN_W - 1);
    if (man == '0 || exp < mexp_wide_t'(EXP_MIN)) begin
      return '{exp: EXP_MIN, man: '0};
    end else if (exp > mexp_wide_t'(EXP_MAX)) begin
      return '{exp: EXP_MAX, man: '1};
    end else begin
      return '{exp: EXP_W'(exp), man: man};
    end
  endfunction

  // Only the PPDU number of the side information is checked
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ctx_live(input ctx_table_t ctx, input mside_t side);
    return ctx[side.ppdu[0]].valid && ctx[side.ppdu[0]].ppdu == side.ppdu
        && !ctx[side.ppdu[0]].aborted;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // H delay line

  localparam int unsigned H_LINE_W = $bits(hmat_t) + TONE_W;
  localparam int unsigned H_GROUP_W = 64;
  localparam int unsigned H_GROUPS = (H_LINE_W + H_GROUP_W - 1) / H_GROUP_W;

  logic [H_LINE_W-1:0] h_wr_data;
  logic [H_LINE_W-1:0] h_rd_data;
  hmat_t h_d;
  logic signed [TONE_W-1:0] h_tone_d;

  assign h_wr_data = {i_hrec.h, i_hrec.tone};

  // Reads due: a tone written now is read H_DELAY - 1 cycles later. The last
  // stage sits in each column below.
  logic [H_DELAY-3:0] h_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_due_r <= '0;
    end else begin
      h_due_r <= {h_due_r[H_DELAY-4:0], i_hrec.valid};
    end
  end

  // One RAM per macro column, each with its own write and read pointers and
  // read enable, because a shared read address into all nine macros missed
  // the clock by 2 ns. The read pointer runs H_DELAY - 1 entries behind the
  // write pointer. The macros are enabled only to write an incoming tone and
  // to read it back, so they stay idle between passes. keep stops synthesis
  // from joining the copies again.
  for (genvar g = 0; g < H_GROUPS; g++) begin : g_h_group
    localparam int unsigned LSB = g * H_GROUP_W;
    localparam int unsigned WIDTH = (H_LINE_W - LSB < H_GROUP_W) ? H_LINE_W - LSB : H_GROUP_W;

    logic [H_DELAY_AW-1:0] wr_ptr_r;
    logic [H_DELAY_AW-1:0] rd_ptr_r;
    logic rd_en_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= -H_DELAY_AW'(H_DELAY - 1);
        rd_en_r  <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
        rd_ptr_r <= rd_ptr_r + 1'b1;
        rd_en_r  <= h_due_r[H_DELAY-3];
      end
    end

    ane_ram_1r1w #(
        .DEPTH(H_DEPTH),
        .WIDTH(WIDTH)
    ) u_h_delay (
        .i_clk    (i_clk),
        .i_wr_en  (i_hrec.valid),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(h_wr_data[LSB+:WIDTH]),
        .i_rd_en  (rd_en_r),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(h_rd_data[LSB+:WIDTH])
    );
  end

  assign {h_d, h_tone_d} = h_rd_data;

  // Valid and side pipeline

  logic [W_LAST:0] valid_pipe_r;
  mside_t side_s[WFORM_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[W_LAST-1:0], i_pinv.side.valid};
    end
  end

  assign side_s[0] = i_pinv.side;

  for (genvar k = 1; k < WFORM_LAT; k++) begin : g_side
    ane_delay #(
        .WIDTH(SIDE_W),
        .DELAY(1)
    ) u_side (
        .i_clk(i_clk),
        .i_d  (side_s[k-1]),
        .o_q  (side_s[k])
    );
  end

  // G0 = P^-1 H^H

  mcplx_t [N_SS_MAX-1:0][N_SS_MAX-1:0] x_full;

  always_comb begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int j = 0; j < N_SS_MAX; j++) begin
        if (i == j) begin
          x_full[i][j] = '{re: i_pinv.diag[i], im: '0};
        end else if (i < j) begin
          x_full[i][j] = i_pinv.off[off_index(i, j)];
        end else begin
          x_full[i][j].re = i_pinv.off[off_index(j, i)].re;
          x_full[i][j].im = -i_pinv.off[off_index(j, i)].im;
        end
      end
    end
  end

  cprod_t [N_SS_MAX-1:0][N_ANT-1:0][N_SS_MAX-1:0] g_p_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int r = 0; r < N_ANT; r++) begin
        for (int j = 0; j < N_SS_MAX; j++) begin
          g_p_r[i][r][j].rr <= x_full[i][j].re * h_d[r][j].re;
          g_p_r[i][r][j].ii <= x_full[i][j].im * h_d[r][j].im;
          g_p_r[i][r][j].ri <= x_full[i][j].re * h_d[r][j].im;
          g_p_r[i][r][j].ir <= x_full[i][j].im * h_d[r][j].re;
        end
      end
    end
  end

  // x conj(h) = (rr + ii) + j (ir - ri)
  g_t [N_SS_MAX-1:0][N_ANT-1:0][1:0] g_half_re_r;
  g_t [N_SS_MAX-1:0][N_ANT-1:0][1:0] g_half_im_r;
  logic signed [G_W-1:0] g_sum_r[N_SS_MAX][2*N_ANT];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int r = 0; r < N_ANT; r++) begin
        for (int k = 0; k < 2; k++) begin
          g_half_re_r[i][r][k] <= g_t'(g_p_r[i][r][2*k].rr) + g_t'(g_p_r[i][r][2*k].ii)
              + g_t'(g_p_r[i][r][2*k+1].rr) + g_t'(g_p_r[i][r][2*k+1].ii);
          g_half_im_r[i][r][k] <= g_t'(g_p_r[i][r][2*k].ir) - g_t'(g_p_r[i][r][2*k].ri)
              + g_t'(g_p_r[i][r][2*k+1].ir) - g_t'(g_p_r[i][r][2*k+1].ri);
        end
      end
    end
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int r = 0; r < N_ANT; r++) begin
        g_sum_r[i][2*r]   <= g_half_re_r[i][r][0] + g_half_re_r[i][r][1];
        g_sum_r[i][2*r+1] <= g_half_im_r[i][r][0] + g_half_im_r[i][r][1];
      end
    end
  end

  mexp_t pinv_exp_s3;

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(3)
  ) u_pinv_exp_s3 (
      .i_clk(i_clk),
      .i_d  (i_pinv.exp),
      .o_q  (pinv_exp_s3)
  );

  logic signed [M_W-1:0] g0_n[N_SS_MAX][2*N_ANT];
  mexp_t g0_exp[N_SS_MAX];

  for (genvar i = 0; i < N_SS_MAX; i++) begin : g_row_norm
    ane_mmse_norm #(
        .N_VAL(2 * N_ANT),
        .IN_W (G_W),
        .OUT_W(M_W),
        .EXP_W(MEXP_W)
    ) u_norm (
        .i_clk(i_clk),
        .i_val(g_sum_r[i]),
        .i_exp(pinv_exp_s3),
        .o_val(g0_n[i]),
        .o_exp(g0_exp[i])
    );
  end

  // Bias term b = s [P^-1]_ii

  logic [B_W-1:0] b_prod_r[N_SS_MAX];
  mexp_t b_exp_r;
  logic [C_FRAC:0] b_fix_r[N_SS_MAX];
  logic [C_FRAC:0] c_fix_r[N_SS_MAX];

  always_ff @(posedge i_clk) begin
    mfloat_t s;
    s = (i_pinv.side.pass == PASS_HDR) ? MFLOAT_ONE : i_pinv.side.sigma2;
    for (int i = 0; i < N_SS_MAX; i++) begin
      b_prod_r[i] <= i_pinv.diag[i][M_W-1] ? '0 : B_W'(i_pinv.diag[i]) * B_W'(s.man);
    end
    b_exp_r <= exp_sat(mexp_wide_t'(i_pinv.exp) + mexp_wide_t'(s.exp) - mexp_wide_t'(MAN_W - 1));
  end

  // b on a fixed grid of C_FRAC bits, saturated at one
  always_ff @(posedge i_clk) begin
    mexp_wide_t shift;
    shift = mexp_wide_t'(b_exp_r) + mexp_wide_t'(C_FRAC);
    for (int i = 0; i < N_SS_MAX; i++) begin
      if (b_prod_r[i] == '0) begin
        b_fix_r[i] <= '0;
      end else if (shift >= 0) begin
        b_fix_r[i] <= (C_FRAC + 1)'(1) << C_FRAC;
      end else if (shift <= -mexp_wide_t'(B_W)) begin
        b_fix_r[i] <= '0;
      end else begin
        logic [B_W-1:0] shifted;
        shifted = b_prod_r[i] >> (-shift);
        b_fix_r[i] <= (shifted >= (B_W'(1) << C_FRAC)) ? (C_FRAC + 1)'(1) << C_FRAC :
            (C_FRAC + 1)'(shifted);
      end
    end
  end

  // c = 1 - b, kept above zero
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      if (side_s[2].pass == PASS_HDR) begin
        c_fix_r[i] <= (C_FRAC + 1)'(1) << C_FRAC;
      end else if (b_fix_r[i] >= (C_FRAC + 1)'(1) << C_FRAC) begin
        c_fix_r[i] <= (C_FRAC + 1)'(1);
      end else begin
        c_fix_r[i] <= ((C_FRAC + 1)'(1) << C_FRAC) - b_fix_r[i];
      end
    end
  end

  // 1 / b from stage 1, 1 / c from stage 3
  logic [N_SS_MAX-1:0] recip_b_valid;
  mman_t recip_b_man[N_SS_MAX];
  logic signed [7:0] recip_b_exp[N_SS_MAX];
  logic [N_SS_MAX-1:0] recip_b_zero;
  logic [N_SS_MAX-1:0] recip_c_valid;
  mman_t recip_c_man[N_SS_MAX];
  logic signed [7:0] recip_c_exp[N_SS_MAX];
  /* verilator lint_off UNUSEDSIGNAL */
  // A zero input already gives the largest mantissa, so the flag is not needed
  logic [N_SS_MAX-1:0] recip_c_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < N_SS_MAX; i++) begin : g_recip
    ane_recip #(
        .IN_W (B_W),
        .OUT_W(RECIP_OUT_W)
    ) u_recip_b (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_pipe_r[0]),
        .i_x    (b_prod_r[i]),
        .o_valid(recip_b_valid[i]),
        .o_man  (recip_b_man[i]),
        .o_exp  (recip_b_exp[i]),
        .o_zero (recip_b_zero[i])
    );

    ane_recip #(
        .IN_W (C_FRAC + 1),
        .OUT_W(RECIP_OUT_W)
    ) u_recip_c (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_pipe_r[2]),
        .i_x    (c_fix_r[i]),
        .o_valid(recip_c_valid[i]),
        .o_man  (recip_c_man[i]),
        .o_exp  (recip_c_exp[i]),
        .o_zero (recip_c_zero[i])
    );
  end

  // SINR = c / b

  localparam int unsigned ST_RB = 1 + RECIP_LAT;
  localparam int unsigned ST_RC = 3 + RECIP_LAT;

  mexp_t b_exp_rb;
  logic [N_SS_MAX*(C_FRAC+1)-1:0] c_fix_rb;
  logic signed [SP_W-1:0] sinr_prod_r[N_SS_MAX];
  mexp_t sinr_exp_r[N_SS_MAX];

  ane_delay #(
      .WIDTH(MEXP_W),
      .DELAY(RECIP_LAT)
  ) u_b_exp_rb (
      .i_clk(i_clk),
      .i_d  (b_exp_r),
      .o_q  (b_exp_rb)
  );

  ane_delay #(
      .WIDTH(N_SS_MAX * (C_FRAC + 1)),
      .DELAY(ST_RB - 3)
  ) u_c_fix_rb (
      .i_clk(i_clk),
      .i_d  ({c_fix_r[3], c_fix_r[2], c_fix_r[1], c_fix_r[0]}),
      .o_q  (c_fix_rb)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      sinr_prod_r[i] <= SP_W'(c_fix_rb[i*(C_FRAC+1)+:C_FRAC+1]) * SP_W'(recip_b_man[i]);
      sinr_exp_r[i] <= exp_sat(
          mexp_wide_t'(recip_b_exp[i]) - mexp_wide_t'(RECIP_OUT_W - 1)
                               - mexp_wide_t'(b_exp_rb) - mexp_wide_t'(C_FRAC)
      );
    end
  end

  logic signed [MAN_W:0] sinr_n[N_SS_MAX][1];
  mexp_t sinr_n_exp[N_SS_MAX];
  mfloat_t [N_SS_MAX-1:0] sinr_r;

  for (genvar i = 0; i < N_SS_MAX; i++) begin : g_sinr_norm
    logic signed [SP_W-1:0] sinr_in[1];

    assign sinr_in[0] = sinr_prod_r[i];

    ane_mmse_norm #(
        .N_VAL(1),
        .IN_W (SP_W),
        .OUT_W(MAN_W + 1),
        .EXP_W(MEXP_W)
    ) u_norm (
        .i_clk(i_clk),
        .i_val(sinr_in),
        .i_exp(sinr_exp_r[i]),
        .o_val(sinr_n[i]),
        .o_exp(sinr_n_exp[i])
    );
  end

  localparam int unsigned ST_SINR = ST_RB + 2 + NORM_LAT;

  // A b of zero on a regular P is an SINR past the format, so it saturates
  logic [N_SS_MAX-1:0] b_zero_n;

  ane_delay #(
      .WIDTH(N_SS_MAX),
      .DELAY(1 + NORM_LAT)
  ) u_b_zero_n (
      .i_clk(i_clk),
      .i_d  (recip_b_zero),
      .o_q  (b_zero_n)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      if (b_zero_n[i]) begin
        sinr_r[i] <= '{exp: EXP_MAX, man: '1};
      end else begin
        sinr_r[i] <= to_mfloat(sinr_n[i][0][MAN_W-1:0], sinr_n_exp[i]);
      end
    end
  end

  // Row scale k = grid / c

  logic [M_W+Q_W-1:0] k_prod_r[N_SS_MAX];
  mexp_t k_exp_r[N_SS_MAX];
  mman_t k_man_r[N_SS_MAX];
  mexp_t k_exp2_r[N_SS_MAX];

  always_ff @(posedge i_clk) begin
    logic [Q_W+5:0] grid;
    // The pass and the PPDU number pick the grid
    /* verilator lint_off UNUSEDSIGNAL */
    mside_t side;
    /* verilator lint_on UNUSEDSIGNAL */
    side = side_s[ST_RC];
    if (side.pass == PASS_HDR) begin
      grid = grid_scale(MOD_BPSK);
    end else begin
      grid = grid_scale(i_ctx[side.ppdu[0]].hdr.modulation);
    end
    for (int i = 0; i < N_SS_MAX; i++) begin
      k_prod_r[i] <= recip_c_man[i] * grid[Q_W+5-:Q_W];
      k_exp_r[i] <= mexp_t'(recip_c_exp[i]) - mexp_t'(RECIP_OUT_W - 1) + mexp_t'(C_FRAC)
          + mexp_t'($signed(
          grid[5:0]
      ));
      k_man_r[i] <= k_prod_r[i][M_W+Q_W-1] ? k_prod_r[i][M_W+Q_W-1-:M_W] :
          k_prod_r[i][M_W+Q_W-2-:M_W];
      k_exp2_r[i] <= k_exp_r[i] + (k_prod_r[i][M_W+Q_W-1] ? mexp_t'(Q_W) : mexp_t'(Q_W - 1));
    end
  end

  // Grid weights

  localparam int unsigned ST_K = ST_RC + 2;

  logic [N_SS_MAX*(2*N_ANT*M_W+MEXP_W)-1:0] g0_packed;
  logic [N_SS_MAX*(2*N_ANT*M_W+MEXP_W)-1:0] g0_k;

  always_comb begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int v = 0; v < 2 * N_ANT; v++) begin
        g0_packed[i*(2*N_ANT*M_W+MEXP_W)+MEXP_W+(2*N_ANT-1-v)*M_W+:M_W] = g0_n[i][v];
      end
      g0_packed[i*(2*N_ANT*M_W+MEXP_W)+:MEXP_W] = g0_exp[i];
    end
  end
  logic signed [HALF_PROD_W-1:0] gg_low_r[N_SS_MAX][2*N_ANT];
  logic signed [HALF_PROD_W-1:0] gg_high_r[N_SS_MAX][2*N_ANT];
  mexp_t gg_exp_early_r[N_SS_MAX];
  logic signed [SUM_W-1:0] gg_r[N_SS_MAX][2*N_ANT];
  mexp_t gg_exp_r[N_SS_MAX];

  ane_delay #(
      .WIDTH(N_SS_MAX * (2 * N_ANT * M_W + MEXP_W)),
      .DELAY(ST_K - (3 + NORM_LAT))
  ) u_g0_k (
      .i_clk(i_clk),
      .i_d  (g0_packed),
      .o_q  (g0_k)
  );

  // Each product of k is taken as two half products, one per half of the
  // mantissa, and added in the next stage, because the whole product
  // missed the clock in synthesis of the block
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      logic [2*N_ANT*M_W+MEXP_W-1:0] row;
      row = g0_k[i*(2*N_ANT*M_W+MEXP_W)+:2*N_ANT*M_W+MEXP_W];
      for (int v = 0; v < 2 * N_ANT; v++) begin
        logic signed [HALF_PROD_W-1:0] entry;
        entry = HALF_PROD_W'($signed(row[MEXP_W+(2*N_ANT-1-v)*M_W+:M_W]));
        gg_low_r[i][v]  <= entry * $signed({1'b0, k_man_r[i][K_LOW_W-1:0]});
        gg_high_r[i][v] <= entry * $signed({1'b0, k_man_r[i][M_W-1:K_LOW_W]});
      end
      gg_exp_early_r[i] <= exp_add($signed(row[MEXP_W-1:0]), k_exp2_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      for (int v = 0; v < 2 * N_ANT; v++) begin
        gg_r[i][v] <= (SUM_W'(gg_high_r[i][v]) <<< K_LOW_W) + SUM_W'(gg_low_r[i][v]);
      end
      gg_exp_r[i] <= gg_exp_early_r[i];
    end
  end

  logic signed [SIG_W-1:0] g_n[N_SS_MAX][2*N_ANT];
  mexp_t g_n_exp[N_SS_MAX];

  for (genvar i = 0; i < N_SS_MAX; i++) begin : g_grid_norm
    ane_mmse_norm #(
        .N_VAL(2 * N_ANT),
        .IN_W (SUM_W),
        .OUT_W(SIG_W),
        .EXP_W(MEXP_W)
    ) u_norm (
        .i_clk(i_clk),
        .i_val(gg_r[i]),
        .i_exp(gg_exp_r[i]),
        .o_val(g_n[i]),
        .o_exp(g_n_exp[i])
    );
  end

  // 1 / sigma^2 for the header bank

  logic recip_s_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The scale keeps the top MAN_W bits only
  logic [RECIP_OUT_W-1:0] recip_s_man;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [7:0] recip_s_exp;
  // A zero sigma^2 already gives the largest reciprocal, which to_mfloat
  // clamps, and only the exponent of sigma^2 is needed past the reciprocal
  /* verilator lint_off UNUSEDSIGNAL */
  logic recip_s_zero;
  mfloat_t sigma_s;
  /* verilator lint_on UNUSEDSIGNAL */
  mfloat_t sinr_scale_nxt;
  mfloat_t sinr_scale_out;

  ane_recip #(
      .IN_W (MAN_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip_s (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pinv.side.valid),
      .i_x    (i_pinv.side.sigma2.man),
      .o_valid(recip_s_valid),
      .o_man  (recip_s_man),
      .o_exp  (recip_s_exp),
      .o_zero (recip_s_zero)
  );

  assign sigma_s = side_s[RECIP_LAT].sigma2;

  // 1 / (man 2^(exp - 11)) = recip_man 2^(recip_exp - exp)
  assign sinr_scale_nxt = to_mfloat(
      recip_s_man[RECIP_OUT_W-1-:MAN_W], mexp_t'(recip_s_exp) - mexp_t'(sigma_s.exp)
  );

  ane_delay #(
      .WIDTH($bits(mfloat_t)),
      .DELAY(W_LAST - RECIP_LAT)
  ) u_scale_out (
      .i_clk(i_clk),
      .i_d  (sinr_scale_nxt),
      .o_q  (sinr_scale_out)
  );

  // Singular P, marked by a zero P^-1

  logic singular_in;
  logic singular_out;

  assign singular_in = i_pinv.diag == '0;

  ane_delay #(
      .WIDTH(1),
      .DELAY(W_LAST)
  ) u_singular_out (
      .i_clk(i_clk),
      .i_d  (singular_in),
      .o_q  (singular_out)
  );

  // Weight record

  mfloat_t [N_SS_MAX-1:0] sinr_out;
  wwr_t wwr_nxt;

  ane_delay #(
      .WIDTH($bits(mfloat_t) * N_SS_MAX),
      .DELAY(W_LAST - ST_SINR)
  ) u_sinr_out (
      .i_clk(i_clk),
      .i_d  (sinr_r),
      .o_q  (sinr_out)
  );

  always_comb begin
    mside_t side;
    side = side_s[W_LAST];
    wwr_nxt = '0;
    wwr_nxt.valid = valid_pipe_r[W_LAST-1] && ctx_live(i_ctx, side);
    wwr_nxt.pass = side.pass;
    wwr_nxt.first = side.first;
    wwr_nxt.last = side.last;
    wwr_nxt.bank = side.ppdu[0];
    wwr_nxt.ppdu = side.ppdu;
    wwr_nxt.tone = side.tone;
    wwr_nxt.sinr_scale = (side.pass == PASS_HDR) ? sinr_scale_out : MFLOAT_ONE;
    for (int i = 0; i < N_SS_MAX; i++) begin
      if (2'(i) <= side.n_ss_m1) begin
        mexp_wide_t wexp;
        logic row_zero;
        wexp = mexp_wide_t'(g_n_exp[i]) + mexp_wide_t'(SIG_W - 1);
        row_zero = singular_out || wexp < mexp_wide_t'(EXP_MIN);
        for (int r = 0; r < N_ANT; r++) begin
          wwr_nxt.w.g[i][r].re = row_zero ? '0 : g_n[i][2*r];
          wwr_nxt.w.g[i][r].im = row_zero ? '0 : g_n[i][2*r+1];
        end
        if (row_zero) begin
          wwr_nxt.w.exp[i] = EXP_MIN;
        end else if (wexp > mexp_wide_t'(EXP_MAX)) begin
          wwr_nxt.w.exp[i] = EXP_MAX;
        end else begin
          wwr_nxt.w.exp[i] = EXP_W'(wexp);
        end
        wwr_nxt.w.sinr[i] = singular_out ? '{exp: EXP_MIN, man: '0} : sinr_out[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wwr <= '0;
    end else begin
      o_wwr <= wwr_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (ST_K + 2 + NORM_LAT == W_LAST)
    else $error("ane_wform: schedule does not match WFORM_LAT");
  end

  a_h_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pinv.side.valid |-> h_tone_d == i_pinv.side.tone)
  else $error("ane_wform: delayed H out of step with P^-1");

  // Tones between their H write and their P^-1
  logic [H_DELAY_AW-1:0] h_in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_in_flight_r <= '0;
    end else begin
      h_in_flight_r <= h_in_flight_r + H_DELAY_AW'(i_hrec.valid) - H_DELAY_AW'(i_pinv.side.valid);
    end
  end

  a_h_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) h_in_flight_r <= H_DELAY_AW'(H_DELAY))
  else $error("ane_wform: %0d tones between H and P^-1", h_in_flight_r);

  for (genvar g = 0; g < H_GROUPS; g++) begin : g_h_checks
    a_h_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_h_group[g].wr_ptr_r == g_h_group[0].wr_ptr_r
        && g_h_group[g].rd_ptr_r == g_h_group[0].wr_ptr_r - H_DELAY_AW'(H_DELAY - 1))
    else $error("ane_wform: H delay pointers of column %0d out of step", g);

    a_h_read_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && g_h_group[g].u_h_delay.i_rd_en |-> h_in_flight_r != '0 ##1 i_pinv.side.valid)
    else $error("ane_wform: H delay column %0d read with no tone in flight", g);
  end

  a_recip_b_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[ST_RB-1] |-> &recip_b_valid)
  else $error("ane_wform: reciprocal of b out of step");

  a_recip_c_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[ST_RC-1] |-> &recip_c_valid)
  else $error("ane_wform: reciprocal of c out of step");

  a_recip_s_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_pipe_r[RECIP_LAT-1] |-> recip_s_valid)
  else $error("ane_wform: reciprocal of sigma^2 out of step");

  a_header_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wwr.valid && o_wwr.last && o_wwr.pass == PASS_HDR |-> o_wwr.sinr_scale.man[MAN_W-1])
  else $error("ane_wform: header SINR scale not normalized");
`endif

endmodule
