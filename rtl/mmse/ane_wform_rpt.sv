// Mean SINR per stream over the tones of a MIMO pass, for the PPDU report.
// The SINR of every tone written by either lane is put on a fixed grid, the
// two lanes' values are added, and the pair sums are accumulated with the
// tone count. At the pass's last pair the sums are multiplied by the
// reciprocal of the count.
module ane_wform_rpt
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the SINR, the framing and the PPDU's stream count are used
    input  wwr_lanes_t i_wwr,
    input  ctx_table_t i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output sinr_rpt_t  o_sinr_rpt
);

  localparam int unsigned RPT_FRAC = 8;
  localparam int unsigned FIX_W = MAN_W + 31 - (MAN_W - 1) + RPT_FRAC;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned ACC_W = FIX_W + COUNT_W;
  localparam int unsigned MEAN_W = 16;
  localparam logic signed [5:0] EXP_MAX = 6'sd31;
  localparam logic signed [5:0] EXP_MIN = -6'sd32;

  typedef logic [ACC_W-1:0] acc_t;

  // SINR on the fixed grid, in units of 2^-RPT_FRAC, per lane
  acc_t [N_LANES-1:0][N_SS_MAX-1:0] fix_r;
  logic [N_LANES-1:0] tone_valid_r;
  logic tone_first_r;
  logic tone_last_r;
  logic [PPDU_W-1:0] ppdu_r;
  logic [1:0] n_ss_m1_r;
  logic [1:0] n_ss_m1;

  assign n_ss_m1 = i_ctx[i_wwr[0].ppdu[0]].hdr.n_ss_m1;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_LANES; l++) begin
      for (int i = 0; i < N_SS_MAX; i++) begin
        int shift;
        shift = int'(i_wwr[l].w.sinr[i].exp) - (MAN_W - 1) + RPT_FRAC;
        if (2'(i) > n_ss_m1) begin
          fix_r[l][i] <= '0;
        end else if (shift >= 0) begin
          fix_r[l][i] <= acc_t'(i_wwr[l].w.sinr[i].man) << shift;
        end else if (shift > -int'(MAN_W)) begin
          fix_r[l][i] <= acc_t'(i_wwr[l].w.sinr[i].man) >> (-shift);
        end else begin
          fix_r[l][i] <= '0;
        end
      end
    end
    ppdu_r <= i_wwr[0].ppdu;
    n_ss_m1_r <= n_ss_m1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_valid_r <= '0;
      tone_first_r <= 1'b0;
      tone_last_r  <= 1'b0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        tone_valid_r[l] <= i_wwr[l].valid && i_wwr[l].pass == PASS_MIMO;
      end
      tone_first_r <= i_wwr[0].first;
      tone_last_r  <= i_wwr[0].last;
    end
  end

  // Pair sums
  acc_t [N_SS_MAX-1:0] pair_r;
  logic [1:0] pair_count_r;
  logic pair_valid_r;
  logic pair_first_r;
  logic pair_last_r;
  logic [PPDU_W-1:0] pair_ppdu_r;
  logic [1:0] pair_n_ss_m1_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      pair_r[i] <= (tone_valid_r[0] ? fix_r[0][i] : '0) + (tone_valid_r[1] ? fix_r[1][i] : '0);
    end
    pair_count_r <= 2'(tone_valid_r[0]) + 2'(tone_valid_r[1]);
    pair_first_r <= tone_first_r;
    pair_last_r <= tone_last_r;
    pair_ppdu_r <= ppdu_r;
    pair_n_ss_m1_r <= n_ss_m1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= tone_valid_r != '0;
    end
  end

  // Sums and count. The sums are accumulated in two halves, the high half a
  // cycle behind the low half and taking its carry, because the 52-bit
  // accumulator left no room in the clock.
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic [N_SS_MAX-1:0][LOW_W-1:0] low_r;
  logic [N_SS_MAX-1:0] carry_r;
  logic [N_SS_MAX-1:0][HIGH_W-1:0] pair_high_r;
  logic [N_SS_MAX-1:0][HIGH_W-1:0] high_r;
  acc_t [N_SS_MAX-1:0] acc_sum;
  logic [COUNT_W-1:0] count_r;
  logic high_valid_r;
  logic high_first_r;
  logic high_last_r;
  logic [PPDU_W-1:0] high_ppdu_r;
  logic [1:0] high_n_ss_m1_r;
  logic done_r;
  logic [PPDU_W-1:0] done_ppdu_r;
  logic [1:0] done_n_ss_m1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
      carry_r <= '0;
      count_r <= '0;
      high_valid_r <= 1'b0;
      high_first_r <= 1'b0;
      high_last_r <= 1'b0;
    end else begin
      carry_r <= '0;
      if (pair_valid_r) begin
        for (int i = 0; i < N_SS_MAX; i++) begin
          {carry_r[i], low_r[i]} <= (LOW_W + 1)'(pair_first_r ? '0 : low_r[i])
              + (LOW_W + 1)'(pair_r[i][LOW_W-1:0]);
        end
        count_r <= (pair_first_r ? '0 : count_r) + COUNT_W'(pair_count_r);
      end
      high_valid_r <= pair_valid_r;
      high_first_r <= pair_first_r;
      high_last_r  <= pair_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      pair_high_r[i] <= pair_r[i][ACC_W-1:LOW_W];
    end
    high_ppdu_r <= pair_ppdu_r;
    high_n_ss_m1_r <= pair_n_ss_m1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
      done_r <= 1'b0;
      done_ppdu_r <= '0;
      done_n_ss_m1_r <= '0;
    end else begin
      if (high_valid_r) begin
        for (int i = 0; i < N_SS_MAX; i++) begin
          high_r[i] <= (high_first_r ? '0 : high_r[i]) + pair_high_r[i] + HIGH_W'(carry_r[i]);
        end
      end
      done_r <= high_valid_r && high_last_r;
      if (high_valid_r && high_last_r) begin
        done_ppdu_r <= high_ppdu_r;
        done_n_ss_m1_r <= high_n_ss_m1_r;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      acc_sum[i] = {high_r[i], low_r[i]};
    end
  end

  // Mean = sum * (1 / count)
  logic recip_valid;
  logic [MEAN_W-1:0] recip_man;
  logic signed [7:0] recip_exp;
  logic recip_zero;

  ane_recip #(
      .IN_W (COUNT_W),
      .OUT_W(MEAN_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_r),
      .i_x    (count_r),
      .o_valid(recip_valid),
      .o_man  (recip_man),
      .o_exp  (recip_exp),
      .o_zero (recip_zero)
  );

  logic signed [MEAN_W:0] sum_n[N_SS_MAX][1];
  mexp_t sum_n_exp[N_SS_MAX];
  logic [N_SS_MAX*(MEAN_W+1+MEXP_W)-1:0] sum_rc;

  for (genvar i = 0; i < N_SS_MAX; i++) begin : g_sum_norm
    logic signed [ACC_W:0] sum_in[1];

    assign sum_in[0] = {1'b0, acc_sum[i]};

    ane_mmse_norm #(
        .N_VAL(1),
        .IN_W (ACC_W + 1),
        .OUT_W(MEAN_W + 1),
        .EXP_W(MEXP_W)
    ) u_norm (
        .i_clk(i_clk),
        .i_val(sum_in),
        .i_exp(-mexp_t'(RPT_FRAC)),
        .o_val(sum_n[i]),
        .o_exp(sum_n_exp[i])
    );
  end

  ane_delay #(
      .WIDTH(N_SS_MAX * (MEAN_W + 1 + MEXP_W)),
      .DELAY(RECIP_LAT - NORM_LAT)
  ) u_sum_rc (
      .i_clk(i_clk),
      .i_d({
        sum_n[3][0],
        sum_n_exp[3],
        sum_n[2][0],
        sum_n_exp[2],
        sum_n[1][0],
        sum_n_exp[1],
        sum_n[0][0],
        sum_n_exp[0]
      }),
      .o_q(sum_rc)
  );

  logic [2*MEAN_W-1:0] mean_prod_r[N_SS_MAX];
  mexp_t mean_exp_r[N_SS_MAX];
  logic mean_valid_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SS_MAX; i++) begin
      logic [MEAN_W+MEXP_W-1:0] entry;
      entry = sum_rc[i*(MEAN_W+1+MEXP_W)+:MEAN_W+MEXP_W];
      mean_prod_r[i] <= entry[MEXP_W+:MEAN_W] * recip_man;
      mean_exp_r[i] <= exp_sat(
          mexp_wide_t'($signed(
              entry[MEXP_W-1:0])) + mexp_wide_t'(recip_exp) - mexp_wide_t'(MEAN_W - 1)
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_valid_r <= 1'b0;
    end else begin
      mean_valid_r <= recip_valid;
    end
  end

  // Report
  sinr_rpt_t rpt_nxt;

  always_comb begin
    rpt_nxt = '0;
    rpt_nxt.valid = mean_valid_r;
    rpt_nxt.ppdu = done_ppdu_r;
    for (int i = 0; i < N_SS_MAX; i++) begin
      logic [MAN_W-1:0] man;
      mexp_wide_t exp;
      if (mean_prod_r[i][2*MEAN_W-1]) begin
        man = mean_prod_r[i][2*MEAN_W-1-:MAN_W];
        exp = mexp_wide_t'(mean_exp_r[i]) + mexp_wide_t'(2 * MEAN_W - 1);
      end else begin
        man = mean_prod_r[i][2*MEAN_W-2-:MAN_W];
        exp = mexp_wide_t'(mean_exp_r[i]) + mexp_wide_t'(2 * MEAN_W - 2);
      end
      if (2'(i) > done_n_ss_m1_r || man == '0 || exp < mexp_wide_t'(EXP_MIN)) begin
        rpt_nxt.mean_sinr[i] = '{exp: EXP_MIN, man: '0};
      end else if (exp > mexp_wide_t'(EXP_MAX)) begin
        rpt_nxt.mean_sinr[i] = '{exp: EXP_MAX, man: '1};
      end else begin
        rpt_nxt.mean_sinr[i] = '{exp: EXP_W'(exp), man: man};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sinr_rpt <= '0;
    end else begin
      o_sinr_rpt <= rpt_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Refresh records come one tone at a time and are not counted
  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wwr[0].valid && i_wwr[0].pass != PASS_REFRESH)
      || (i_wwr[1].valid && i_wwr[1].pass != PASS_REFRESH) |-> i_wwr[0].valid && i_wwr[1].valid
      && i_wwr[0].ppdu == i_wwr[1].ppdu && i_wwr[0].pass == i_wwr[1].pass
      && i_wwr[0].first == i_wwr[1].first && i_wwr[0].last == i_wwr[1].last)
  else $error("ane_wform_rpt: lanes out of step");

  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r && !pair_first_r |-> count_r <= '1 - COUNT_W'(pair_count_r))
  else $error("ane_wform_rpt: tone count wrapped");

  a_carry_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r != '0 |-> high_valid_r)
  else $error("ane_wform_rpt: low-half carry with no high-half add");

  a_recip_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid |-> !recip_zero)
  else $error("ane_wform_rpt: mean over no tones");
`endif

endmodule
