// Gram, inverter, weight former and weight store against a double-precision model
module tb_ane_mmse;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  localparam int MAX_RECS = 8192;
  localparam int MAX_BLOCKS = 16;
  // A bank of 2048 points is read in this stride, which shares no factor with 1920
  localparam int READ_STRIDE = 7;
  localparam int N_GOLD = 60;
  localparam int WATCHDOG = 200000;
  localparam real G_BOUND = 2.0 ** -8;
  localparam real SINR_BOUND = 2.0 ** -7;
  localparam real G_BOUND_DEGENERATE = 2.0 ** -5;
  localparam real SINR_BOUND_DEGENERATE = 2.0 ** -4;
  localparam real RPT_BOUND = 2.0 ** -6;
  localparam real EVM_LOSS_DB = 0.5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  hrec_t hrec;
  ctx_table_t ctx;
  herm_t p;
  herm_t pinv;
  wwr_t wwr;
  sinr_rpt_t rpt;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;

  always #1 clk = ~clk;

  ane_gram u_gram (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_hrec (hrec),
      .o_p    (p)
  );

  ane_herm_inv u_inv (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_p    (p),
      .o_pinv (pinv)
  );

  ane_wform u_wform (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_hrec    (hrec),
      .i_pinv    (pinv),
      .i_ctx     (ctx),
      .o_wwr     (wwr),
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
  int rec[MAX_RECS][41];
  real gold[MAX_RECS][N_GOLD];
  int special[MAX_RECS];
  int n_rpts;
  int rpt_ppdu[8];
  real rpt_gold[8][4];
  int n_blocks;
  int block_first[MAX_BLOCKS];
  int block_tones[MAX_BLOCKS];

  task automatic load(input string dir);
    int fd;
    int code;
    fd = $fopen({dir, "/mmse_recs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open records in %s", dir);
    n_recs = 0;
    while (n_recs < MAX_RECS) begin
      code = $fscanf(fd, "%d", rec[n_recs][0]);
      if (code != 1) break;
      for (int k = 1; k < 41; k++) code = $fscanf(fd, "%d", rec[n_recs][k]);
      n_recs++;
    end
    $fclose(fd);
    // One block per pass, from its first to its last record
    n_blocks = 0;
    for (int n = 0; n < n_recs; n++) begin
      if (rec[n][4] != 0) begin
        if (n_blocks == MAX_BLOCKS) $fatal(1, "more than %0d passes", MAX_BLOCKS);
        block_first[n_blocks] = n;
        n_blocks++;
      end
      if (rec[n][5] != 0) block_tones[n_blocks-1] = n - block_first[n_blocks-1] + 1;
    end
    fd = $fopen({dir, "/mmse_gold.txt"}, "r");
    for (int n = 0; n < n_recs; n++) begin
      int head[4];
      code = $fscanf(fd, "%d %d %d %d %d", head[0], head[1], head[2], head[3], special[n]);
      for (int k = 0; k < N_GOLD; k++) code = $fscanf(fd, "%f", gold[n][k]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/mmse_rpt.txt"}, "r");
    n_rpts = 0;
    while (n_rpts < 8) begin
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

  int cycle = 0;
  int n_checks = 0;
  int n_errors = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic real mf_value(input mfloat_t value);
    return real'(value.man) * 2.0 ** (real'(value.exp) - 11.0);
  endfunction

  // Read checks: a request driven at one edge is checked four edges later
  int rd_pipe[4] = '{-1, -1, -1, -1};
  int read_index[int];
  real sig_energy[MAX_BLOCKS];
  real worst_g[3];
  real worst_sinr[3];
  real err_hw[MAX_BLOCKS];
  real err_gold[MAX_BLOCKS];
  int block_of_read = 0;

  task automatic check_read(input int n);
    int  streams;
    int  kind;
    real g_bound;
    real sinr_bound;
    real row_max;
    real diff;
    real x_re;
    real x_im;
    int  pass_id;
    pass_id = rec[n][0];
    streams = rec[n][2] + 1;
    kind = pass_id + special[n];
    g_bound = special[n] ? G_BOUND_DEGENERATE : G_BOUND;
    sinr_bound = special[n] ? SINR_BOUND_DEGENERATE : SINR_BOUND;
    for (int s = 0; s < 4; s++) begin
      real scale;
      scale = 2.0 ** (real'($signed(wrec.exp[s])) - 15.0);
      if (s >= streams) begin
        if (wrec.g[s] != '0) begin
          n_errors++;
          $error("record %0d: row %0d of an unused stream is not zero", n, s);
        end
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
        real y_re;
        real y_im;
        g_re  = real'(wrec.g[s][r].re) * scale;
        g_im  = real'(wrec.g[s][r].im) * scale;
        gg_re = gold[n][8*s+2*r];
        gg_im = gold[n][8*s+2*r+1];
        if ($sqrt(gg_re * gg_re + gg_im * gg_im) > row_max)
          row_max = $sqrt(gg_re * gg_re + gg_im * gg_im);
        if ($sqrt((g_re - gg_re) ** 2 + (g_im - gg_im) ** 2) > diff)
          diff = $sqrt((g_re - gg_re) ** 2 + (g_im - gg_im) ** 2);
        y_re = gold[n][36+2*r];
        y_im = gold[n][37+2*r];
        x_re += g_re * y_re - g_im * y_im;
        x_im += g_re * y_im + g_im * y_re;
      end
      if (diff / row_max > worst_g[kind]) worst_g[kind] = diff / row_max;
      if (diff / row_max > g_bound) begin
        n_errors++;
        $error("record %0d stream %0d: weight error %.3g of the row", n, s, diff / row_max);
      end
      begin
        real sinr_hw;
        real sinr_gold;
        sinr_hw   = mf_value(wrec.sinr[s]);
        sinr_gold = gold[n][32+s];
        if ((sinr_hw - sinr_gold) / sinr_gold > worst_sinr[kind])
          worst_sinr[kind] = (sinr_hw - sinr_gold) / sinr_gold;
        if ((sinr_gold - sinr_hw) / sinr_gold > worst_sinr[kind])
          worst_sinr[kind] = (sinr_gold - sinr_hw) / sinr_gold;
        if ((sinr_hw - sinr_gold) / sinr_gold > sinr_bound
            || (sinr_gold - sinr_hw) / sinr_gold > sinr_bound) begin
          n_errors++;
          $error("record %0d stream %0d: SINR %.5g, model %.5g", n, s, sinr_hw, sinr_gold);
        end
      end
      if (special[n] != 0) begin
        n_checks += 2;
        continue;
      end
      err_hw[block_of_read] += (x_re - gold[n][52+2*s]) ** 2 + (x_im - gold[n][53+2*s]) ** 2;
      err_gold[block_of_read] += (gold[n][44+2*s] - gold[n][52+2*s]) ** 2
          + (gold[n][45+2*s] - gold[n][53+2*s]) ** 2;
      sig_energy[block_of_read] += gold[n][52+2*s] ** 2 + gold[n][53+2*s] ** 2;
      n_checks += 2;
    end
  endtask

  always @(posedge clk) begin
    rd_pipe[3] = rd_pipe[2];
    rd_pipe[2] = rd_pipe[1];
    rd_pipe[1] = rd_pipe[0];
    rd_pipe[0] = wrd.valid ? read_index[int'(wrd.tone)] : -1;
    if (rd_pipe[3] >= 0) begin
      check_read(rd_pipe[3]);
    end
  end

  // Report pulses
  int rpt_seen = 0;

  always @(posedge clk) begin
    if (rst_n && rpt.valid) begin
      if (rpt_seen >= n_rpts || rpt.ppdu != PPDU_W'(rpt_ppdu[rpt_seen])) begin
        n_errors++;
        $error("unexpected SINR report for PPDU %0d", rpt.ppdu);
      end else begin
        for (int s = 0; s < 4; s++) begin
          real hw;
          real model;
          hw = mf_value(rpt.mean_sinr[s]);
          model = rpt_gold[rpt_seen][s];
          if (model == 0.0 ? hw != 0.0 : (hw - model > RPT_BOUND * model || model - hw > RPT_BOUND * model)) begin
            n_errors++;
            $error("PPDU %0d stream %0d: mean SINR %.5g, model %.5g", rpt.ppdu, s, hw, model);
          end
          n_checks++;
        end
      end
      rpt_seen++;
    end
  end

  // Stimulus
  task automatic run_pass(input int first_rec, input int n_tones);
    int ppdu;
    ppdu = rec[first_rec][1];
    ctx[ppdu%2].valid = 1'b1;
    ctx[ppdu%2].ppdu = PPDU_W'(ppdu);
    ctx[ppdu%2].aborted = 1'b0;
    ctx[ppdu%2].hdr.n_ss_m1 = 2'(rec[first_rec][2]);
    ctx[ppdu%2].hdr.modulation = mod_e'(rec[first_rec][3]);
    for (int n = first_rec; n < first_rec + n_tones; n++) begin
      hrec_t h;
      h = '0;
      h.valid = 1'b1;
      h.pass = pass_e'(rec[n][0]);
      h.ppdu = PPDU_W'(rec[n][1]);
      h.n_ss_m1 = 2'(rec[n][2]);
      h.first = rec[n][4] != 0;
      h.last = rec[n][5] != 0;
      h.tone = TONE_W'(rec[n][6]);
      h.sigma2 = '{exp: EXP_W'(rec[n][7]), man: MAN_W'(rec[n][8])};
      for (int r = 0; r < 4; r++) begin
        for (int s = 0; s < 4; s++) begin
          h.h[r][s].re = SIG_W'(rec[n][9+8*r+2*s]);
          h.h[r][s].im = SIG_W'(rec[n][10+8*r+2*s]);
        end
      end
      hrec <= h;
      @(posedge clk);
      if (n == first_rec + 100) begin
        logic done;
        done = rec[n][0] ? wflag.mimo_done[ppdu%2] : wflag.hdr_done[ppdu%2];
        if (done) begin
          n_errors++;
          $error("PPDU %0d pass %0d: flag still set during a new pass", ppdu, rec[n][0]);
        end
        n_checks++;
      end
    end
    hrec <= '0;
  endtask

  task automatic wait_flag(input int first_rec);
    int ppdu;
    int start;
    ppdu  = rec[first_rec][1];
    start = cycle;
    while (!(rec[first_rec][0] ? wflag.mimo_done[ppdu%2] : wflag.hdr_done[ppdu%2])) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        n_errors++;
        $error("PPDU %0d pass %0d: flag never set", ppdu, rec[first_rec][0]);
        break;
      end
    end
    n_checks++;
  endtask

  task automatic read_pass(input int first_rec, input int n_tones, input int stride,
                           input int block);
    block_of_read = block;
    for (int i = 0; i < n_tones; i++) begin
      wrd_t r;
      int n;
      n = first_rec + (i * stride) % n_tones;
      r.valid = 1'b1;
      r.bank = rec[n][1] % 2 == 1;
      r.tone = TONE_W'(rec[n][6]);
      read_index[rec[n][6]] = n;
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
    $display("loaded %0d records, %0d reports", n_recs, n_rpts);
    for (int k = 0; k < MAX_BLOCKS; k++) begin
      err_hw[k] = 0.0;
      err_gold[k] = 0.0;
      sig_energy[k] = 0.0;
    end
    worst_g = '{0.0, 0.0, 0.0};
    worst_sinr = '{0.0, 0.0, 0.0};
    hrec = '0;
    ctx = '0;
    wrd = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int block = 0; block < n_blocks; block++) begin
      int first_rec;
      int n_tones;
      first_rec = block_first[block];
      n_tones = block_tones[block];
      run_pass(first_rec, n_tones);
      wait_flag(first_rec);
      read_pass(first_rec, n_tones, n_tones > 960 ? READ_STRIDE : 1, block);
      // PPDU 2 has written bank 0: bank 1 must still hold the MIMO weights of PPDU 1
      if (block == 5) begin
        read_pass(block_first[3], block_tones[3], 1, 3);
      end
      // PPDU 4 has filled bank 0: bank 1 must still hold the MIMO weights of PPDU 3
      if (block == 9) begin
        read_pass(block_first[7], block_tones[7], 1, 7);
      end
      repeat (20) @(posedge clk);
    end
    repeat (50) @(posedge clk);

    $display("tones                      worst weight error   worst SINR error");
    for (int k = 0; k < 3; k++) begin
      $display("%s  %18.3e   %16.3e",
               k == 0 ? "header pass" : k == 1 ? "MIMO pass, i.i.d." : "MIMO pass, dead or equal",
               worst_g[k], worst_sinr[k]);
    end
    for (int b = 0; b < n_blocks; b++) begin
      real loss;
      loss = 10.0 * $log10(err_hw[b] / err_gold[b]);
      $display("block %0d (PPDU %0d, %s): EVM model %.2f dB, design %.2f dB, loss %.3f dB", b,
               rec[block_first[b]][1], rec[block_first[b]][0] ? "MIMO" : "HDR", 10.0 * $log10
               (err_gold[b] / sig_energy[b]), 10.0 * $log10(err_hw[b] / sig_energy[b]), loss);
      if (loss > EVM_LOSS_DB) begin
        n_errors++;
        $error("block %0d: EVM loss %.3f dB over the model", b, loss);
      end
      n_checks++;
    end
    if (rpt_seen != n_rpts) begin
      n_errors++;
      $error("%0d SINR reports, expected %0d", rpt_seen, n_rpts);
    end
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
