// Demapper testbench: NumPy max-log vectors, random gaps and dropped tones
module tb_ane_demapper;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned N_LLR = N_SS_MAX * MAX_BITS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  eq_t eq;
  ctx_table_t ctx;
  logic [3:0] llr_shift;
  llr_rec_t llr;
  logic sat_valid;
  logic [PPDU_W-1:0] sat_ppdu;
  logic [5:0] sat_count;

  always #1 clk = ~clk;

  ane_demapper u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_eq       (eq),
      .i_ctx      (ctx),
      .i_llr_shift(llr_shift),
      .o_llr      (llr),
      .o_sat_valid(sat_valid),
      .o_sat_ppdu (sat_ppdu),
      .o_sat_count(sat_count)
  );

  int checks = 0;
  int errors = 0;
  int exact = 0;
  int near = 0;
  int received = 0;
  int expected_count = 0;
  int expected_fd;
  bit stimulus_done = 1'b0;

  // Stimulus
  initial begin
    string dir;
    int fd;
    int gap, kind, ppdu, dsym, pilot, aborted, stale, modulation, n_ss_m1, shift;
    int re, im, man, exponent;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    expected_fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0 || expected_fd == 0) $fatal(1, "vectors missing in %s", dir);
    eq = '0;
    ctx = '0;
    llr_shift = 4'd4;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        gap,
        kind,
        ppdu,
        dsym,
        pilot,
        aborted,
        stale,
        modulation,
        n_ss_m1,
        shift
    ) == 10) begin
      eq_t next;
      next = '0;
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(fd, "%d %d %d %d", re, im, man, exponent));
        next.x[s].re = SIG_W'(re);
        next.x[s].im = SIG_W'(im);
        next.sinr[s].man = MAN_W'(man);
        next.sinr[s].exp = EXP_W'(exponent);
      end
      repeat (gap) begin
        eq.valid <= 1'b0;
        @(posedge clk);
      end
      next.valid = 1'b1;
      next.pilot = pilot[0];
      next.tag.kind = kind_e'(kind);
      next.tag.ppdu = PPDU_W'(ppdu);
      next.tag.dsym = DSYM_W'(dsym);
      eq <= next;
      llr_shift <= 4'(shift);
      ctx[ppdu%2].valid <= 1'b1;
      ctx[ppdu%2].ppdu <= PPDU_W'(stale ? ppdu + 2 : ppdu);
      ctx[ppdu%2].aborted <= aborted[0];
      ctx[ppdu%2].hdr.modulation <= mod_e'(modulation);
      ctx[ppdu%2].hdr.n_ss_m1 <= 2'(n_ss_m1);
      @(posedge clk);
    end
    eq.valid <= 1'b0;
    stimulus_done = 1'b1;
  end

  // Checker
  always @(posedge clk) begin
    if (rst_n && llr.valid) begin
      int n_bits, ppdu, dsym, sat_lo, sat_hi;
      int gold[N_LLR];
      int tie [N_LLR];
      received++;
      if ($fscanf(expected_fd, "%d %d %d %d %d", n_bits, ppdu, dsym, sat_lo, sat_hi) != 5) begin
        $error("unexpected output tone %0d", received);
        errors++;
      end else begin
        for (int i = 0; i < N_LLR; i++) void'($fscanf(expected_fd, "%d", gold[i]));
        for (int i = 0; i < N_LLR; i++) void'($fscanf(expected_fd, "%d", tie[i]));
        checks++;
        if ($isunknown(
                {llr.n_bits, llr.tag.ppdu, llr.tag.dsym}
            ) || int'(llr.n_bits) != n_bits || int'(llr.tag.ppdu) != ppdu ||
                int'(llr.tag.dsym) != dsym) begin
          $error("tone %0d: n_bits %0d ppdu %0d dsym %0d, expected %0d %0d %0d", received,
                 llr.n_bits, llr.tag.ppdu, llr.tag.dsym, n_bits, ppdu, dsym);
          errors++;
        end
        for (int i = 0; i < N_LLR; i++) begin
          int got;
          int diff;
          got  = int'(llr.llr[i/MAX_BITS][i%MAX_BITS]);
          diff = got - gold[i];
          checks++;
          if ($isunknown(llr.llr[i/MAX_BITS][i%MAX_BITS])) begin
            $error("tone %0d stream %0d bit %0d: llr %0d, expected %0d", received, i / MAX_BITS,
                   i % MAX_BITS, llr.llr[i/MAX_BITS][i%MAX_BITS], gold[i]);
            errors++;
          end else if (diff == 0) begin
            exact++;
          end else if ((diff == 1 || diff == -1) && tie[i] != 0) begin
            near++;
          end else begin
            $error("tone %0d stream %0d bit %0d: llr %0d, expected %0d", received, i / MAX_BITS,
                   i % MAX_BITS, got, gold[i]);
            errors++;
          end
        end
        checks++;
        if (sat_valid !== 1'b1 || $isunknown(
                sat_count
            ) || int'(sat_count) < sat_lo || int'(sat_count) > sat_hi ||
                sat_ppdu !== llr.tag.ppdu) begin
          $error("tone %0d: saturation count %0d, expected %0d to %0d", received, sat_count,
                 sat_lo, sat_hi);
          errors++;
        end
      end
    end
  end

  // End and watchdog. Verilator 5.052 leaves the loop at $finish and runs the
  // statements after it, so the flag is set first to skip the watchdog.
  initial begin
    static bit ended = 1'b0;
    int n_bits;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      @(posedge clk);
      if (stimulus_done && cycle > 0) begin
        repeat (20) @(posedge clk);
        if ($fscanf(expected_fd, "%d", n_bits) == 1) begin
          $error("fewer output tones than expected (%0d received)", received);
          errors++;
        end
        if (checks == 0) $error("no checks ran");
        if (errors == 0 && checks > 0) begin
          $display(
              "PASS tb_ane_demapper: %0d tones, %0d checks, %0d soft bits exact, %0d within 1 at a tie",
              received, checks, exact, near);
        end else begin
          $error("FAIL tb_ane_demapper: %0d errors in %0d checks", errors, checks);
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
