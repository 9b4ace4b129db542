// Detector testbench: random bins and weight rows, a weight-store model with
// the fixed read latency, results checked against exact NumPy products
module tb_ane_detector;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned MAX_TONES = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ytone_t ytone;
  ctx_table_t ctx;
  wrd_t wrd;
  wrec_t wrec;
  eq_t eq;

  always #1 clk = ~clk;

  ane_detector u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_ytone(ytone),
      .i_ctx  (ctx),
      .o_wrd  (wrd),
      .i_wrec (wrec),
      .o_eq   (eq)
  );

  int checks = 0;
  int errors = 0;
  int received = 0;
  bit stimulus_done = 1'b0;
  int expected_fd;

  // Weight rows in the order the kept tones were sent
  wrec_t row_queue[$];
  ytone_t tone_queue[$];
  ytone_t read_queue[$];
  sinr_vec_t sinr_queue[$];
  wrec_t store_pipe[WSTORE_RD_LAT];

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Stimulus
  initial begin
    string dir;
    int fd;
    int gap, kind, ppdu, dsym, tone, pilot, pidx, first, last, aborted, stale, n_ss_m1;
    int value;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    expected_fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0 || expected_fd == 0) $fatal(1, "vectors missing in %s", dir);
    ytone = '0;
    ctx   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        gap,
        kind,
        ppdu,
        dsym,
        tone,
        pilot,
        pidx,
        first,
        last,
        aborted,
        stale,
        n_ss_m1
    ) == 12) begin
      ytone_t next;
      wrec_t  row;
      next = '0;
      row  = '0;
      for (int r = 0; r < N_ANT; r++) begin
        void'($fscanf(fd, "%d", value));
        next.y[r].re = SIG_W'(value);
        void'($fscanf(fd, "%d", value));
        next.y[r].im = SIG_W'(value);
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        for (int r = 0; r < N_ANT; r++) begin
          void'($fscanf(fd, "%d", value));
          row.g[s][r].re = SIG_W'(value);
          void'($fscanf(fd, "%d", value));
          row.g[s][r].im = SIG_W'(value);
        end
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(fd, "%d", value));
        row.exp[s] = EXP_W'(value);
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(fd, "%d", value));
        row.sinr[s].man = MAN_W'(value);
        void'($fscanf(fd, "%d", value));
        row.sinr[s].exp = EXP_W'(value);
      end
      repeat (gap) begin
        ytone.valid <= 1'b0;
        @(posedge clk);
      end
      next.valid = 1'b1;
      next.first = first[0];
      next.last = last[0];
      next.pilot = pilot[0];
      next.pidx = PILOT_IDX_W'(pidx);
      next.tone = TONE_W'(tone);
      next.tag.ppdu = PPDU_W'(ppdu);
      next.tag.kind = kind_e'(kind);
      next.tag.dsym = DSYM_W'(dsym);
      next.tag.offset = OFFSET_W'(tone * 977);
      ytone <= next;
      ctx[ppdu%2].valid <= 1'b1;
      ctx[ppdu%2].ppdu <= PPDU_W'(stale ? ppdu + 2 : ppdu);
      ctx[ppdu%2].aborted <= aborted[0];
      ctx[ppdu%2].hdr.n_ss_m1 <= 2'(n_ss_m1);
      if (!aborted && !stale && (kind == KIND_HDR || kind == KIND_DATA)) begin
        row_queue.push_back(row);
        tone_queue.push_back(next);
        read_queue.push_back(next);
        sinr_queue.push_back(row.sinr);
      end
      @(posedge clk);
    end
    ytone.valid <= 1'b0;
    stimulus_done = 1'b1;
  end

  // Weight store model: answers WSTORE_RD_LAT cycles after the read
  assign wrec = store_pipe[WSTORE_RD_LAT-1];

  always @(posedge clk) begin
    wrec_t row;
    row = '0;
    if (rst_n && wrd.valid) begin
      ytone_t sent;
      checks++;
      if (row_queue.size() == 0) begin
        fail("weight read for no tone");
      end else begin
        row  = row_queue.pop_front();
        sent = read_queue.pop_front();
        if (wrd.bank !== sent.tag.ppdu[0] || wrd.tone !== sent.tone)
          fail($sformatf(
               "weight read bank %0d tone %0d, expected %0d %0d",
               wrd.bank,
               wrd.tone,
               sent.tag.ppdu[0],
               sent.tone
               ));
      end
    end else begin
      for (int s = 0; s < N_SS_MAX; s++) row.g[s] = {4{32'hdead_beef}};
    end
    store_pipe[0] <= row;
    for (int i = 1; i < WSTORE_RD_LAT; i++) store_pipe[i] <= store_pipe[i-1];
  end

  // Checker
  always @(posedge clk) begin
    if (rst_n && eq.valid) begin
      int bank, tone;
      int x[2*N_SS_MAX];
      ytone_t sent;
      sinr_vec_t sinr;
      received++;
      sent = tone_queue.pop_front();
      sinr = sinr_queue.pop_front();
      if ($fscanf(expected_fd, "%d %d", bank, tone) != 2) begin
        fail("more output tones than expected");
      end else begin
        for (int i = 0; i < 2 * N_SS_MAX; i++) void'($fscanf(expected_fd, "%d", x[i]));
        for (int s = 0; s < N_SS_MAX; s++) begin
          checks++;
          if ($isunknown(eq.x[s]) || int'(eq.x[s].re) != x[2*s] || int'(eq.x[s].im) != x[2*s+1])
            fail($sformatf(
                 "tone %0d stream %0d: x (%0d, %0d), expected (%0d, %0d)",
                 received,
                 s,
                 eq.x[s].re,
                 eq.x[s].im,
                 x[2*s],
                 x[2*s+1]
                 ));
        end
        checks++;
        if ($isunknown(
                eq.tone
            ) || int'(eq.tone) != tone || eq.tag !== sent.tag || eq.first !== sent.first ||
                eq.last !== sent.last || eq.pilot !== sent.pilot || eq.pidx !== sent.pidx ||
                eq.sinr !== sinr)
          fail($sformatf("tone %0d: side fields not passed on", received));
      end
    end
  end

  // End and watchdog. Verilator 5.052 leaves the loop at $finish and runs the
  // statements after it, so the flag is set first to skip the watchdog.
  initial begin
    static bit ended = 1'b0;
    int dummy;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      @(posedge clk);
      if (stimulus_done) begin
        repeat (30) @(posedge clk);
        if ($fscanf(expected_fd, "%d", dummy) == 1)
          fail($sformatf("fewer output tones than expected (%0d received)", received));
        if (checks == 0) fail("no checks ran");
        if (errors == 0) begin
          $display("PASS tb_ane_detector: %0d tones, %0d checks", received, checks);
        end else begin
          $error("FAIL tb_ane_detector: %0d errors in %0d checks", errors, checks);
        end
        ended = 1'b1;
        $finish;
        break;
      end
    end
    if (!ended) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

endmodule
