// Two MMSE lanes, weight store and SINR report against a double-precision model,
// training passes and refresh records of the channel update
module tb_ane_mmse;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  localparam int MAX_RECS = 24576;
  localparam int MAX_PASSES = 32;
  localparam int MAX_RPTS = 16;
  // Reads in this stride share no factor with 480 or 1920 tones
  localparam int READ_STRIDE = 7;
  localparam int N_REC = 42;
  localparam int N_GOLD = 79;
  localparam int WATCHDOG = 400000;
  localparam int N_KINDS = 7;
  localparam int PASS_ID_HDR = 0;
  localparam int PASS_ID_MIMO = 1;
  localparam int PASS_ID_MID = 2;
  localparam int PASS_ID_REFRESH = 3;

  // Gold columns
  localparam int G_BOUND_COL = 0;
  localparam int G_COL = 1;
  localparam int SINR_COL = 33;
  localparam int Y_COL = 37;
  localparam int X_COL = 45;
  localparam int SYM_COL = 53;
  localparam int P_COL = 61;
  localparam int EDGE_COL = 77;
  localparam int SINGULAR_COL = 78;

  // Bounds of the MMSE page and the accuracy page
  localparam real W_BOUND = 2.0 ** -8;
  localparam real SINR_BOUND = 2.0 ** -7;
  localparam real W_BOUND_DEGENERATE = 2.0 ** -5;
  localparam real SINR_BOUND_DEGENERATE = 2.0 ** -4;
  localparam real RPT_BOUND = 2.0 ** -6;
  localparam real EVM_LOSS_DB = 0.5;
  // The Gram unit sums exactly and rounds once to 24 bits
  localparam real P_BOUND = 2.0 ** -12;
  // A regular P whose model SINR is 0 (a zero column of H on the MIMO pass)
  // comes out within this absolute error of 0
  localparam real SINR_ZERO_BOUND = 2.0 ** -16;

  // Last record of a pass to its flag, the MMSE page's timing table
  localparam int LAST_TO_FLAG = GRAM_LAT + INV_LAT + WFORM_LAT + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  hrec_lanes_t hrec;
  ctx_table_t ctx;
  herm_lanes_t p;
  herm_lanes_t pinv;
  wwr_lanes_t wwr;
  sinr_rpt_t rpt;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;

  always #1 clk = ~clk;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    ane_gram u_gram (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_hrec (hrec[lane]),
        .o_p    (p[lane])
    );

    ane_herm_inv u_herm_inv (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_p    (p[lane]),
        .o_pinv (pinv[lane])
    );

    ane_wform u_wform (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_hrec (hrec[lane]),
        .i_pinv (pinv[lane]),
        .i_ctx  (ctx),
        .o_wwr  (wwr[lane])
    );
  end

  ane_wform_rpt u_wform_rpt (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wwr     (wwr),
      .i_ctx     (ctx),
      .o_sinr_rpt(rpt)
  );

  ane_wstore u_store (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_ctx  (ctx),
      .i_wwr  (wwr),
      .i_wrd  (wrd),
      .o_wrec (wrec),
      .o_wflag(wflag)
  );

  // Vectors
  int n_recs;
  int rec[MAX_RECS][N_REC];
  real gold[MAX_RECS][N_GOLD];
  int special[MAX_RECS];
  int n_passes;
  int pass_first[MAX_PASSES];
  int pass_tones[MAX_PASSES];
  int n_rpts;
  int rpt_ppdu[MAX_RPTS];
  real rpt_gold[MAX_RPTS][4];

  // Record fields
  function automatic int f_lane(int n);
    return rec[n][0];
  endfunction
  function automatic int f_pass(int n);
    return rec[n][1];
  endfunction
  function automatic int f_ppdu(int n);
    return rec[n][2];
  endfunction
  function automatic int f_streams(int n);
    return rec[n][3] + 1;
  endfunction
  function automatic int f_tone(int n);
    return rec[n][7];
  endfunction

  task automatic load(input string dir);
    int fd;
    int code;
    fd = $fopen({dir, "/mmse_recs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open records in %s", dir);
    n_recs = 0;
    while (n_recs < MAX_RECS) begin
      code = $fscanf(fd, "%d", rec[n_recs][0]);
      if (code != 1) break;
      for (int k = 1; k < N_REC; k++) code = $fscanf(fd, "%d", rec[n_recs][k]);
      n_recs++;
    end
    $fclose(fd);

    fd = $fopen({dir, "/mmse_gold.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the model in %s", dir);
    for (int n = 0; n < n_recs; n++) begin
      int head[4];
      code = $fscanf(fd, "%d %d %d %d %d", head[0], head[1], head[2], head[3], special[n]);
      if (code != 5 || head[2] != f_tone(n)) $fatal(1, "model line %0d does not match", n);
      for (int k = 0; k < N_GOLD; k++) code = $fscanf(fd, "%f", gold[n][k]);
    end
    $fclose(fd);

    fd = $fopen({dir, "/mmse_passes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the passes in %s", dir);
    n_passes = 0;
    while (n_passes < MAX_PASSES) begin
      int ppdu;
      int pass_id;
      int n_fft;
      code = $fscanf(fd, "%d %d %d %d %d", pass_first[n_passes], pass_tones[n_passes], ppdu,
                     pass_id, n_fft);
      if (code != 5) break;
      n_passes++;
    end
    $fclose(fd);

    fd = $fopen({dir, "/mmse_rpt.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the reports in %s", dir);
    n_rpts = 0;
    while (n_rpts < MAX_RPTS) begin
      code = $fscanf(
          fd,
          "%d %f %f %f %f",
          rpt_ppdu[n_rpts],
          rpt_gold[n_rpts][0],
          rpt_gold[n_rpts][1],
          rpt_gold[n_rpts][2],
          rpt_gold[n_rpts][3]
      );
      if (code != 5) break;
      n_rpts++;
    end
    $fclose(fd);
  endtask

  int n_checks = 0;
  int n_errors = 0;

  function automatic void fail(input string text);
    n_errors++;
    $error("%s", text);
  endfunction

  function automatic real mf_value(input mfloat_t value);
    return real'(value.man) * 2.0 ** (real'(value.exp) - 11.0);
  endfunction

  function automatic real cabs(input real re, input real im);
    return $sqrt(re * re + im * im);
  endfunction

  // Hermitian matrices from an upper triangle
  typedef real mat_t[4][4][2];

  function automatic mat_t herm_full(input herm_t m, input real scale);
    mat_t full;
    int   pairs[6][2] = '{'{0, 1}, '{0, 2}, '{0, 3}, '{1, 2}, '{1, 3}, '{2, 3}};
    for (int i = 0; i < 4; i++) begin
      full[i][i][0] = real'(m.diag[i]) * scale;
      full[i][i][1] = 0.0;
    end
    for (int k = 0; k < 6; k++) begin
      full[pairs[k][0]][pairs[k][1]][0] = real'(m.off[k].re) * scale;
      full[pairs[k][0]][pairs[k][1]][1] = real'(m.off[k].im) * scale;
      full[pairs[k][1]][pairs[k][0]][0] = real'(m.off[k].re) * scale;
      full[pairs[k][1]][pairs[k][0]][1] = -real'(m.off[k].im) * scale;
    end
    return full;
  endfunction

  function automatic mat_t gold_p(input int n);
    mat_t full;
    int   pairs[6][2] = '{'{0, 1}, '{0, 2}, '{0, 3}, '{1, 2}, '{1, 3}, '{2, 3}};
    for (int i = 0; i < 4; i++) begin
      full[i][i][0] = gold[n][P_COL+i];
      full[i][i][1] = 0.0;
    end
    for (int k = 0; k < 6; k++) begin
      full[pairs[k][0]][pairs[k][1]][0] = gold[n][P_COL+4+2*k];
      full[pairs[k][0]][pairs[k][1]][1] = gold[n][P_COL+5+2*k];
      full[pairs[k][1]][pairs[k][0]][0] = gold[n][P_COL+4+2*k];
      full[pairs[k][1]][pairs[k][0]][1] = -gold[n][P_COL+5+2*k];
    end
    return full;
  endfunction

  // Monitor state. Every sample is the value held in the cycle before the edge.
  longint now = 0;
  int rec_of_tone[int];
  herm_t p_seen[N_LANES][int];
  longint hrec_last_at[N_LANES];
  longint hrec_at[int];
  int n_refresh_writes;
  longint wwr_last_at[N_LANES];
  longint hdr_rise_at[2];
  longint mimo_rise_at[2];
  longint mid_step_at[2];
  wflag_t wflag_before;
  int n_p_seen[N_LANES];
  int n_pinv_seen[N_LANES];
  int n_wwr_seen[N_LANES];
  real worst_p;
  real worst_res[2];
  int res_fails;

  task automatic check_gram(input int lane);
    int   n;
    int   streams;
    mat_t measured;
    mat_t model;
    real  top;
    real  diff;
    n = rec_of_tone.exists(int'(p[lane].side.tone)) ? rec_of_tone[int'(p[lane].side.tone)] : -1;
    if ($isunknown(p[lane].side.tone) || n < 0 || f_lane(n) != lane) begin
      fail($sformatf(
           "lane %0d: Gram output for tone %0d, which is not this lane's", lane, p[lane].side.tone
           ));
      return;
    end
    streams = f_streams(n);
    measured = herm_full(p[lane], 2.0 ** real'(p[lane].exp));
    model = gold_p(n);
    top = 0.0;
    diff = 0.0;
    for (int i = 0; i < streams; i++) if (model[i][i][0] > top) top = model[i][i][0];
    for (int i = 0; i < streams; i++) begin
      for (int j = 0; j < streams; j++) begin
        real d;
        d = cabs(measured[i][j][0] - model[i][j][0], measured[i][j][1] - model[i][j][1]);
        if (d > diff) diff = d;
      end
    end
    // A zero model must come out exactly zero
    if (top == 0.0) diff = (diff == 0.0) ? 0.0 : 1.0;
    else diff = diff / top;
    if (diff > worst_p) worst_p = diff;
    if ($isunknown({p[lane].diag, p[lane].off, p[lane].exp}) || diff > P_BOUND)
      fail($sformatf(
           "lane %0d tone %0d: Gram error %.3g of the largest diagonal",
           lane,
           p[lane].side.tone,
           diff
           ));
    n_checks++;
  endtask

  task automatic check_inverse(input int lane);
    int   tone;
    int   n;
    int   streams;
    mat_t pm;
    mat_t xm;
    real  res;
    tone = int'(pinv[lane].side.tone);
    n = rec_of_tone.exists(tone) ? rec_of_tone[tone] : -1;
    if ($isunknown(
            pinv[lane].side.tone
        ) || n < 0 || f_lane(
            n
        ) != lane || !p_seen[lane].exists(
            tone
        )) begin
      fail($sformatf("lane %0d: inverse for tone %0d without its Gram matrix", lane, tone));
      return;
    end
    streams = f_streams(n);
    // The inverse of a singular P is zero
    if (gold[n][SINGULAR_COL] != 0.0) begin
      if (pinv[lane].diag !== '0 || pinv[lane].off !== '0)
        fail($sformatf("lane %0d tone %0d: singular P with a nonzero inverse", lane, tone));
      p_seen[lane].delete(tone);
      n_checks++;
      return;
    end
    pm  = herm_full(p_seen[lane][tone], 2.0 ** real'(p_seen[lane][tone].exp));
    xm  = herm_full(pinv[lane], 2.0 ** real'(pinv[lane].exp));
    res = 0.0;
    for (int i = 0; i < streams; i++) begin
      for (int j = 0; j < streams; j++) begin
        real acc_re;
        real acc_im;
        acc_re = (i == j) ? -1.0 : 0.0;
        acc_im = 0.0;
        for (int k = 0; k < streams; k++) begin
          acc_re += pm[i][k][0] * xm[k][j][0] - pm[i][k][1] * xm[k][j][1];
          acc_im += pm[i][k][0] * xm[k][j][1] + pm[i][k][1] * xm[k][j][0];
        end
        if (cabs(acc_re, acc_im) > res) res = cabs(acc_re, acc_im);
      end
    end
    if (res > worst_res[special[n]]) worst_res[special[n]] = res;
    if ($isunknown(
            {pinv[lane].diag, pinv[lane].off, pinv[lane].exp}
        ) || res > gold[n][G_BOUND_COL]) begin
      res_fails++;
      fail($sformatf(
           "lane %0d tone %0d (%0d streams): residual %.3g, bound %.3g",
           lane,
           tone,
           streams,
           res,
           gold[n][G_BOUND_COL]
           ));
    end
    p_seen[lane].delete(tone);
    n_checks++;
  endtask

  task automatic check_write(input int lane);
    int tone;
    int n;
    tone = int'(wwr[lane].tone);
    n = rec_of_tone.exists(tone) ? rec_of_tone[tone] : -1;
    if ($isunknown(wwr[lane].tone) || n < 0 || f_lane(n) != lane) begin
      fail($sformatf("lane %0d: weight write for tone %0d, which is not this lane's", lane, tone));
      return;
    end
    if (!hrec_at.exists(tone) || now - hrec_at[tone] != LANE_LAT)
      fail($sformatf(
           "lane %0d tone %0d: weight write not %0d cycles after its record", lane, tone, LANE_LAT
           ));
    if (f_pass(n) == PASS_ID_REFRESH) begin
      n_refresh_writes++;
      if (wwr[lane].first || wwr[lane].last)
        fail($sformatf("lane %0d tone %0d: refresh write framed as a pass", lane, tone));
    end
    n_checks++;
    if ($isunknown(
            {wwr[lane].pass, wwr[lane].ppdu}
        ) || int'(wwr[lane].pass) != f_pass(
            n
        ) || int'(wwr[lane].ppdu) != f_ppdu(
            n
        ) || wwr[lane].bank !== 1'(f_ppdu(
            n
        ) % 2))
      fail($sformatf(
           "lane %0d tone %0d: write of pass %0d PPDU %0d bank %0d",
           lane,
           tone,
           wwr[lane].pass,
           wwr[lane].ppdu,
           wwr[lane].bank
           ));
    n_checks++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        if (hrec[lane].valid && hrec[lane].last) hrec_last_at[lane] = now;
        if (hrec[lane].valid) hrec_at[int'(hrec[lane].tone)] = now;
        if (p[lane].side.valid) begin
          p_seen[lane][int'(p[lane].side.tone)] = p[lane];
          n_p_seen[lane]++;
          check_gram(lane);
        end
        if (pinv[lane].side.valid) begin
          n_pinv_seen[lane]++;
          check_inverse(lane);
        end
        if (wwr[lane].valid) begin
          n_wwr_seen[lane]++;
          check_write(lane);
          if (wwr[lane].last) wwr_last_at[lane] = now;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (wflag.hdr_done[b] && !wflag_before.hdr_done[b]) hdr_rise_at[b] = now;
        if (wflag.mimo_done[b] && !wflag_before.mimo_done[b]) mimo_rise_at[b] = now;
        if (wflag.mid_done[b] == wflag_before.mid_done[b] + 1'b1) mid_step_at[b] = now;
      end
    end
    wflag_before = wflag;
    now++;
  end

  // Reads: a request driven at one edge is checked four edges later
  int rd_pipe[4] = '{-1, -1, -1, -1};
  int read_index[int];
  real sig_energy[MAX_PASSES];
  real err_hw[MAX_PASSES];
  real err_gold[MAX_PASSES];
  real worst_w[N_KINDS];
  real worst_sinr[N_KINDS];
  real worst_zero_sinr = 0.0;
  int pass_of_read = 0;
  int latest_weights[2] = '{-1, -1};
  string kind_name[N_KINDS] = '{
      "header pass                 ",
      "MIMO pass, i.i.d.           ",
      "MIMO pass, dead or equal    ",
      "midamble pass, i.i.d.       ",
      "midamble pass, dead or equal",
      "refresh, i.i.d.             ",
      "refresh, dead or equal      "
  };

  task automatic check_read(input int n);
    int  streams;
    int  kind;
    real w_bound;
    real sinr_bound;
    streams = f_streams(n);
    // Header, MIMO, midamble and refresh, each i.i.d. or degenerate
    kind = (f_pass(n) == PASS_ID_HDR) ? 0 : 1 + special[n] + 2 * (f_pass(n) - PASS_ID_MIMO);
    w_bound = special[n] ? W_BOUND_DEGENERATE : W_BOUND;
    sinr_bound = special[n] ? SINR_BOUND_DEGENERATE : SINR_BOUND;
    for (int s = 0; s < 4; s++) begin
      real scale;
      real row_max;
      real diff;
      real x_re;
      real x_im;
      real sinr_hw;
      real sinr_gold;
      real sinr_err;
      scale = 2.0 ** (real'($signed(wrec.exp[s])) - 15.0);
      if (s >= streams) begin
        if (wrec.g[s] !== '0)
          fail($sformatf("tone %0d: row %0d of an unused stream is not zero", f_tone(n), s));
        n_checks++;
        continue;
      end
      row_max = 0.0;
      diff = 0.0;
      x_re = 0.0;
      x_im = 0.0;
      for (int r = 0; r < 4; r++) begin
        real g_re;
        real g_im;
        real gg_re;
        real gg_im;
        g_re  = real'(wrec.g[s][r].re) * scale;
        g_im  = real'(wrec.g[s][r].im) * scale;
        gg_re = gold[n][G_COL+8*s+2*r];
        gg_im = gold[n][G_COL+8*s+2*r+1];
        if (cabs(gg_re, gg_im) > row_max) row_max = cabs(gg_re, gg_im);
        if (cabs(g_re - gg_re, g_im - gg_im) > diff) diff = cabs(g_re - gg_re, g_im - gg_im);
        x_re += g_re * gold[n][Y_COL+2*r] - g_im * gold[n][Y_COL+2*r+1];
        x_im += g_re * gold[n][Y_COL+2*r+1] + g_im * gold[n][Y_COL+2*r];
      end
      // A zero model row must come out exactly zero
      if (row_max == 0.0) diff = (diff == 0.0) ? 0.0 : 1.0;
      else diff = diff / row_max;
      if (diff > worst_w[kind]) worst_w[kind] = diff;
      if ($isunknown({wrec.g[s], wrec.exp[s]}) || diff > w_bound)
        fail($sformatf(
             "PPDU %0d pass %0d tone %0d stream %0d: weight error %.3g of the row",
             f_ppdu(
                 n
             ),
             f_pass(
                 n
             ),
             f_tone(
                 n
             ),
             s,
             diff
             ));
      sinr_hw   = mf_value(wrec.sinr[s]);
      sinr_gold = gold[n][SINR_COL+s];
      // A model SINR of 0 is met exactly on a singular P and within an
      // absolute bound otherwise
      if (sinr_gold == 0.0) begin
        if (gold[n][SINGULAR_COL] != 0.0) sinr_err = (sinr_hw == 0.0) ? 0.0 : 1.0;
        else sinr_err = sinr_hw / SINR_ZERO_BOUND * sinr_bound;
      end else begin
        sinr_err = (sinr_hw - sinr_gold) / sinr_gold;
      end
      if (sinr_err < 0.0) sinr_err = -sinr_err;
      if (sinr_gold != 0.0 && sinr_err > worst_sinr[kind]) worst_sinr[kind] = sinr_err;
      if (sinr_gold == 0.0 && sinr_hw > worst_zero_sinr) worst_zero_sinr = sinr_hw;
      if ($isunknown(wrec.sinr[s]) || sinr_err > sinr_bound)
        fail($sformatf(
             "PPDU %0d pass %0d tone %0d stream %0d: SINR %.5g, model %.5g",
             f_ppdu(
                 n
             ),
             f_pass(
                 n
             ),
             f_tone(
                 n
             ),
             s,
             sinr_hw,
             sinr_gold
             ));
      n_checks += 2;
      if (special[n] != 0 || gold[n][EDGE_COL] != 0.0) continue;
      err_hw[pass_of_read] += (x_re - gold[n][SYM_COL+2*s]) ** 2
          + (x_im - gold[n][SYM_COL+2*s+1]) ** 2;
      err_gold[pass_of_read] += (gold[n][X_COL+2*s] - gold[n][SYM_COL+2*s]) ** 2
          + (gold[n][X_COL+2*s+1] - gold[n][SYM_COL+2*s+1]) ** 2;
      sig_energy[pass_of_read] += gold[n][SYM_COL+2*s] ** 2 + gold[n][SYM_COL+2*s+1] ** 2;
    end
  endtask

  always @(posedge clk) begin
    rd_pipe[3] = rd_pipe[2];
    rd_pipe[2] = rd_pipe[1];
    rd_pipe[1] = rd_pipe[0];
    rd_pipe[0] = wrd.valid ? read_index[int'(wrd.tone)] : -1;
    if (rd_pipe[3] >= 0) check_read(rd_pipe[3]);
  end

  // Report pulses
  int rpt_seen = 0;

  always @(posedge clk) begin
    if (rst_n && rpt.valid) begin
      if (rpt_seen >= n_rpts || rpt.ppdu !== PPDU_W'(rpt_ppdu[rpt_seen])) begin
        fail($sformatf("unexpected SINR report for PPDU %0d", rpt.ppdu));
      end else begin
        for (int s = 0; s < 4; s++) begin
          real hw;
          real model;
          hw = mf_value(rpt.mean_sinr[s]);
          model = rpt_gold[rpt_seen][s];
          if ($isunknown(
                  rpt.mean_sinr[s]
              ) || (model == 0.0 ?
                    hw != 0.0 : (hw - model > RPT_BOUND * model || model - hw > RPT_BOUND * model)))
            fail($sformatf("PPDU %0d stream %0d: mean SINR %.5g, model %.5g", rpt.ppdu, s, hw, model
                 ));
          n_checks++;
        end
      end
      rpt_seen++;
    end
  end

  // Stimulus
  function automatic hrec_t make_hrec(input int n);
    hrec_t h;
    h = '0;
    h.valid = 1'b1;
    h.pass = pass_e'(f_pass(n));
    h.ppdu = PPDU_W'(f_ppdu(n));
    h.n_ss_m1 = 2'(rec[n][3]);
    h.first = rec[n][5] != 0;
    h.last = rec[n][6] != 0;
    h.tone = TONE_W'(f_tone(n));
    h.sigma2 = '{exp: EXP_W'(rec[n][8]), man: MAN_W'(rec[n][9])};
    for (int r = 0; r < 4; r++) begin
      for (int s = 0; s < 4; s++) begin
        h.h[r][s].re = SIG_W'(rec[n][10+8*r+2*s]);
        h.h[r][s].im = SIG_W'(rec[n][11+8*r+2*s]);
      end
    end
    return h;
  endfunction

  // Midamble passes of each bank's present PPDU, which its count must reach
  int mid_target[2] = '{0, 0};

  function automatic logic pass_done(input int pass_id, input int bank);
    case (pass_id)
      PASS_ID_HDR: return wflag.hdr_done[bank] === 1'b1;
      PASS_ID_MIMO: return wflag.mimo_done[bank] === 1'b1;
      default:
      return !$isunknown(wflag.mid_done[bank]) && int'(wflag.mid_done[bank]) == mid_target[bank];
    endcase
  endfunction

  function automatic string pass_name(input int pass_id);
    return pass_id == PASS_ID_HDR ? "HDR" : pass_id == PASS_ID_MIMO ? "MIMO" :
        pass_id == PASS_ID_MID ? "MID" : "refresh";
  endfunction

  // Flags of the bank during a pass: a header pass finds them cleared by the
  // new PPDU, and a midamble pass must leave the MIMO and header flags set
  // and the count one short
  task automatic check_flags_in_pass(input int pass_id, input int bank, input int ppdu);
    string seen;
    logic  ok;
    seen = $sformatf(
        "header %0d, MIMO %0d, midamble count %0d",
        wflag.hdr_done[bank],
        wflag.mimo_done[bank],
        wflag.mid_done[bank]
    );
    case (pass_id)
      PASS_ID_HDR:
      ok = !wflag.hdr_done[bank] && !wflag.mimo_done[bank] && wflag.mid_done[bank] == '0;
      PASS_ID_MIMO:
      ok = wflag.hdr_done[bank] && !wflag.mimo_done[bank] && wflag.mid_done[bank] == '0;
      // Refresh writes leave every flag as the passes before left it
      PASS_ID_REFRESH:
      ok = wflag.hdr_done[bank] && wflag.mimo_done[bank] && !$isunknown(wflag.mid_done[bank]) &&
          int'(wflag.mid_done[bank]) == mid_target[bank];
      default:
      ok = wflag.hdr_done[bank] && wflag.mimo_done[bank] && !$isunknown(wflag.mid_done[bank]) &&
          int'(wflag.mid_done[bank]) == mid_target[bank] - 1;
    endcase
    if (ok !== 1'b1)
      fail($sformatf("PPDU %0d %s pass: flags %s during the pass", ppdu, pass_name(pass_id), seen));
    n_checks++;
  endtask

  // Pair c holds records first + 2c and first + 2c + 1, one on each lane
  task automatic run_pass(input int pass);
    int first;
    int n_pairs;
    int ppdu;
    int pass_id;
    first = pass_first[pass];
    n_pairs = pass_tones[pass] / 2;
    ppdu = f_ppdu(first);
    pass_id = f_pass(first);

    rec_of_tone.delete();
    for (int n = first; n < first + pass_tones[pass]; n++) rec_of_tone[f_tone(n)] = n;
    for (int lane = 0; lane < N_LANES; lane++) begin
      p_seen[lane].delete();
      hrec_last_at[lane] = -1;
      wwr_last_at[lane]  = -1;
    end
    hdr_rise_at  = '{-1, -1};
    mimo_rise_at = '{-1, -1};
    mid_step_at  = '{-1, -1};
    if (pass_id == PASS_ID_HDR) begin
      ctx[ppdu%2].valid <= 1'b1;
      ctx[ppdu%2].ppdu <= PPDU_W'(ppdu);
      ctx[ppdu%2].aborted <= 1'b0;
      ctx[ppdu%2].hdr.n_ss_m1 <= 2'(rec[first+pass_tones[pass]][3]);
      ctx[ppdu%2].hdr.modulation <= mod_e'(rec[first][4]);
      mid_target[ppdu%2] = 0;
    end else if (pass_id == PASS_ID_MID) begin
      mid_target[ppdu%2]++;
    end

    if (pass_id == PASS_ID_REFRESH) begin
      // One tone a cycle in ascending order, each in the lane of its parity
      for (int n = first; n < first + pass_tones[pass]; n++) begin
        hrec_lanes_t h;
        h = '0;
        h[f_lane(n)] = make_hrec(n);
        hrec <= h;
        @(posedge clk);
        if (n == first + 100) check_flags_in_pass(pass_id, ppdu % 2, ppdu);
      end
      hrec <= '0;
      return;
    end

    for (int c = 0; c < n_pairs; c++) begin
      hrec_lanes_t h;
      for (int lane = 0; lane < N_LANES; lane++) begin
        int n;
        n = first + 2 * c;
        if (f_lane(n) != lane) n++;
        h[lane] = make_hrec(n);
      end
      hrec <= h;
      @(posedge clk);
      if (c == 100) check_flags_in_pass(pass_id, ppdu % 2, ppdu);
    end
    hrec <= '0;
  endtask

  // The flag must rise (the count step) in the cycle after the later lane's
  // last write, and that is the page's latency after the later lane's last
  // record
  task automatic wait_flag(input int pass);
    int first;
    int ppdu;
    int pass_id;
    int waited;
    logic done;
    longint rise;
    longint last_record;
    longint last_write;
    first = pass_first[pass];
    ppdu = f_ppdu(first);
    pass_id = f_pass(first);
    waited = 0;
    // A refresh raises no flag: wait for its last write, then the flags must
    // be as before
    if (pass_id == PASS_ID_REFRESH) begin
      repeat (LAST_TO_FLAG + 2) @(posedge clk);
      check_flags_in_pass(pass_id, ppdu % 2, ppdu);
      return;
    end
    do begin
      @(posedge clk);
      waited++;
      done = pass_done(pass_id, ppdu % 2);
    end while (!done && waited < 1000);
    n_checks++;
    if (!done) begin
      fail($sformatf("PPDU %0d %s pass: flag never set", ppdu, pass_name(pass_id)));
      return;
    end
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((wwr_last_at[0] < 0 || wwr_last_at[1] < 0) && waited < 200);
    rise = pass_id == PASS_ID_HDR ? hdr_rise_at[ppdu%2] :
        pass_id == PASS_ID_MIMO ? mimo_rise_at[ppdu%2] : mid_step_at[ppdu%2];
    last_record = hrec_last_at[0] > hrec_last_at[1] ? hrec_last_at[0] : hrec_last_at[1];
    last_write = wwr_last_at[0] > wwr_last_at[1] ? wwr_last_at[0] : wwr_last_at[1];
    if (wwr_last_at[0] < 0 || wwr_last_at[1] < 0) begin
      fail($sformatf(
           "PPDU %0d %s pass: last write seen on lane 0 at %0d, lane 1 at %0d",
           ppdu,
           pass_name(
               pass_id
           ),
           wwr_last_at[0],
           wwr_last_at[1]
           ));
    end else if (rise != last_write + 1) begin
      fail($sformatf(
           "PPDU %0d %s pass: flag rose %0d cycles after the later lane's last write, expected 1",
           ppdu,
           pass_name(
               pass_id
           ),
           rise - last_write
           ));
    end
    if (rise - last_record != LAST_TO_FLAG)
      fail($sformatf(
           "PPDU %0d %s pass: flag rose %0d cycles after the last record, expected %0d",
           ppdu,
           pass_name(
               pass_id
           ),
           rise - last_record,
           LAST_TO_FLAG
           ));
    n_checks += 2;

    // The count steps once per pass, and the flags of the passes before stay
    if (pass_id == PASS_ID_MID) begin
      if (wflag.hdr_done[ppdu%2] !== 1'b1 || wflag.mimo_done[ppdu%2] !== 1'b1 || $isunknown(
              wflag.mid_done[ppdu%2]
          ) || int'(wflag.mid_done[ppdu%2]) != mid_target[ppdu%2])
        fail($sformatf(
             "PPDU %0d after midamble pass %0d: header %0d, MIMO %0d, count %0d",
             ppdu,
             mid_target[ppdu%2],
             wflag.hdr_done[ppdu%2],
             wflag.mimo_done[ppdu%2],
             wflag.mid_done[ppdu%2]
             ));
      n_checks++;
    end
  endtask

  task automatic read_pass(input int pass, input int stride);
    int first;
    int n_tones;
    first = pass_first[pass];
    n_tones = pass_tones[pass];
    pass_of_read = pass;
    for (int i = 0; i < n_tones; i++) begin
      wrd_t r;
      int   n;
      n = first + (i * stride) % n_tones;
      r.valid = 1'b1;
      r.bank = f_ppdu(n) % 2 == 1;
      r.tone = TONE_W'(f_tone(n));
      read_index[f_tone(n)] = n;
      wrd <= r;
      @(posedge clk);
    end
    wrd <= '0;
    repeat (6) @(posedge clk);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("VEC_DIR=%s", dir)) dir = ".";
    load(dir);
    $display("loaded %0d records in %0d passes, %0d reports", n_recs, n_passes, n_rpts);
    for (int k = 0; k < MAX_PASSES; k++) begin
      err_hw[k] = 0.0;
      err_gold[k] = 0.0;
      sig_energy[k] = 0.0;
    end
    worst_w = '{default: 0.0};
    worst_sinr = '{default: 0.0};
    worst_res = '{0.0, 0.0};
    worst_p = 0.0;
    res_fails = 0;
    n_p_seen = '{0, 0};
    n_pinv_seen = '{0, 0};
    n_wwr_seen = '{0, 0};
    n_refresh_writes = 0;
    wflag_before = '0;
    hrec <= '0;
    ctx  <= '0;
    wrd  <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int pass = 0; pass < n_passes; pass++) begin
      int first;
      int bank;
      first = pass_first[pass];
      bank  = f_ppdu(first) % 2;
      if (f_pass(first) == PASS_ID_HDR) latest_weights[bank] = -1;
      run_pass(pass);
      wait_flag(pass);
      read_pass(pass, f_pass(first) != PASS_ID_HDR ? READ_STRIDE : 1);

      // The other bank must still hold the latest weights of its PPDU
      if (f_pass(first) != PASS_ID_HDR) begin
        latest_weights[bank] = pass;
        if (latest_weights[1-bank] >= 0) read_pass(latest_weights[1-bank], READ_STRIDE);
      end
      repeat (20) @(posedge clk);
    end
    repeat (50) @(posedge clk);

    $display("tones                          worst weight error   worst SINR error");
    for (int k = 0; k < N_KINDS; k++) begin
      $display("%s   %18.3e   %16.3e", kind_name[k], worst_w[k], worst_sinr[k]);
    end
    $display("worst Gram error %.3e of the largest diagonal", worst_p);
    $display("largest SINR where the model has 0: %.3e", worst_zero_sinr);
    $display("worst residual |P P^-1 - I|: %.3e (2^%.1f), dead or equal %.3e (2^%.1f), %0d over",
             worst_res[0], $ln(worst_res[0] + 1e-30) / $ln(2.0), worst_res[1], $ln
             (worst_res[1] + 1e-30) / $ln(2.0), res_fails);
    for (int lane = 0; lane < N_LANES; lane++) begin
      $display("lane %0d: %0d Gram, %0d inverse, %0d weight records", lane, n_p_seen[lane],
               n_pinv_seen[lane], n_wwr_seen[lane]);
      if (n_p_seen[lane] != n_recs / 2 || n_pinv_seen[lane] != n_recs / 2
          || n_wwr_seen[lane] != n_recs / 2)
        fail($sformatf("lane %0d: expected %0d records at each stage", lane, n_recs / 2));
      n_checks++;
    end
    for (int k = 0; k < n_passes; k++) begin
      real loss;
      int  first;
      first = pass_first[k];
      loss  = 10.0 * $log10(err_hw[k] / err_gold[k]);
      $display("pass %0d (PPDU %0d %s): EVM model %.2f dB, design %.2f dB, loss %.3f dB", k,
               f_ppdu(first), pass_name(f_pass(first)), 10.0 * $log10(err_gold[k] / sig_energy[k]),
               10.0 * $log10(err_hw[k] / sig_energy[k]), loss);
      if (!(loss <= EVM_LOSS_DB))
        fail($sformatf("pass %0d: EVM loss %.3f dB over the model", k, loss));
      n_checks++;
    end
    if (rpt_seen != n_rpts) fail($sformatf("%0d SINR reports, expected %0d", rpt_seen, n_rpts));
    n_checks++;
    $display("%0d refresh writes", n_refresh_writes);
    if (n_refresh_writes == 0) fail("no refresh writes");
    n_checks++;
    if (n_checks == 0) begin
      $error("no checks ran");
    end else if (n_errors != 0) begin
      $error("FAIL tb_ane_mmse: %0d errors in %0d checks", n_errors, n_checks);
    end else begin
      $display("PASS tb_ane_mmse: %0d checks", n_checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog: no finish after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
