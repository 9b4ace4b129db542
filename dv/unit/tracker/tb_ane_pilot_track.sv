// Pilot tracker testbench: synthetic equalized symbols with a prior, a
// residual phase and slope and per-stream SINR, corrected tones and the
// updater's data pass checked against the NumPy model
module tb_ane_pilot_track;
  import ane_pkg::*;
  import ane_track_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam real TOL_ABS = 8.0;
  localparam real TOL_REL = 0.008;
  // Applied angle against the model, in units of 2^-16 turn (0.012 rad)
  localparam real TOL_ANGLE = 125.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  eq_t eq_in;
  prior_t prior;
  ctx_table_t ctx;
  eq_t eq_out;
  upd_tone_t upd_out;

  always #1 clk = ~clk;

  ane_pilot_track u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_carrier(carrier),
      .i_eq     (eq_in),
      .i_prior  (prior),
      .i_ctx    (ctx),
      .o_eq     (eq_out),
      .o_upd    (upd_out)
  );

  int  checks = 0;
  int  errors = 0;
  int  received = 0;
  real worst = 0.0;
  bit  stimulus_done = 1'b0;
  int  expected_fd;
  int  expected_upd_fd;
  int  upd_received = 0;
  real worst_angle = 0.0;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Stimulus
  initial begin
    string dir;
    int fd, prior_fd;
    int gap, bw, kind, ppdu, dsym, tone, pilot, pidx, first, last, offset, n_ss_m1;
    int re, im, man, exponent;
    int prior_ppdu, phase0, omega, ramp, eps;
    int current_ppdu;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    prior_fd = $fopen({dir, "/priors.txt"}, "r");
    expected_fd = $fopen({dir, "/expected.txt"}, "r");
    expected_upd_fd = $fopen({dir, "/expected_upd.txt"}, "r");
    current_ppdu = -1;
    if (fd == 0 || prior_fd == 0 || expected_fd == 0 || expected_upd_fd == 0)
      $fatal(1, "vectors missing in %s", dir);
    eq_in = '0;
    prior = '0;
    ctx = '0;
    carrier = '0;
    carrier.ant_mask = 4'hf;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        gap,
        bw,
        kind,
        ppdu,
        dsym,
        tone,
        pilot,
        pidx,
        first,
        last,
        offset,
        n_ss_m1
    ) == 12) begin
      eq_t next;
      next = '0;
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(fd, "%d %d", re, im));
        next.x[s].re = SIG_W'(re);
        next.x[s].im = SIG_W'(im);
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(fd, "%d %d", man, exponent));
        next.sinr[s].man = MAN_W'(man);
        next.sinr[s].exp = EXP_W'(exponent);
      end
      if (ppdu != current_ppdu) begin
        eq_in.valid <= 1'b0;
        if (bw_e'(bw) != carrier.bw) begin
          repeat (DRAIN_CYCLES) @(posedge clk);
          carrier.bw <= bw_e'(bw);
        end
        void'($fscanf(prior_fd, "%d %d %d %d %d", prior_ppdu, phase0, omega, ramp, eps));
        if (prior_ppdu != ppdu) $fatal(1, "prior file out of step");
        ctx[ppdu%2].valid <= 1'b1;
        ctx[ppdu%2].ppdu <= PPDU_W'(ppdu);
        ctx[ppdu%2].aborted <= 1'b0;
        ctx[ppdu%2].hdr.n_ss_m1 <= 2'(n_ss_m1);
        @(posedge clk);
        prior.valid <= 1'b1;
        prior.ppdu <= PPDU_W'(ppdu);
        prior.phase0 <= ANGLE_W'(phase0);
        prior.omega <= 32'(omega);
        prior.ramp <= ANGLE_W'(ramp);
        prior.eps <= 24'(eps);
        @(posedge clk);
        prior.valid <= 1'b0;
        current_ppdu = ppdu;
      end
      repeat (gap) begin
        eq_in.valid <= 1'b0;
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
      next.tag.offset = OFFSET_W'(offset);
      eq_in <= next;
      @(posedge clk);
    end
    eq_in.valid <= 1'b0;
    stimulus_done = 1'b1;
  end

  // Checker
  always @(posedge clk) begin
    if (rst_n && eq_out.valid) begin
      int ppdu, kind, dsym, tone, first, last;
      int man[N_SS_MAX];
      int exponent[N_SS_MAX];
      real x[2*N_SS_MAX];
      received++;
      if ($fscanf(expected_fd, "%d %d %d %d %d %d", ppdu, kind, dsym, tone, first, last) != 6) begin
        fail("more output tones than expected");
      end else begin
        for (int s = 0; s < N_SS_MAX; s++) begin
          void'($fscanf(expected_fd, "%d %d", man[s], exponent[s]));
        end
        for (int i = 0; i < 2 * N_SS_MAX; i++) void'($fscanf(expected_fd, "%f", x[i]));
        checks++;
        if ($isunknown(
                {eq_out.tag.ppdu, eq_out.tag.kind, eq_out.tag.dsym, eq_out.tone,
                        eq_out.first, eq_out.last}
            ) || int'(eq_out.tag.ppdu) != ppdu || int'(eq_out.tag.kind) != kind ||
                int'(eq_out.tag.dsym) != dsym || int'(eq_out.tone) != tone ||
                int'(eq_out.first) != first || int'(eq_out.last) != last || eq_out.pilot !== 1'b0)
          fail($sformatf(
               "output %0d: ppdu %0d kind %0d dsym %0d tone %0d, expected %0d %0d %0d %0d",
               received,
               eq_out.tag.ppdu,
               eq_out.tag.kind,
               eq_out.tag.dsym,
               eq_out.tone,
               ppdu,
               kind,
               dsym,
               tone
               ));
        for (int s = 0; s < N_SS_MAX; s++) begin
          real got_re, got_im, err, magnitude;
          got_re = real'(eq_out.x[s].re);
          got_im = real'(eq_out.x[s].im);
          err = (got_re - x[2*s]) ** 2 + (got_im - x[2*s+1]) ** 2;
          err = $sqrt(err);
          magnitude = $sqrt(x[2*s] ** 2 + x[2*s+1] ** 2);
          checks++;
          if (err > worst) worst = err;
          if ($isunknown(eq_out.x[s]) || err > TOL_ABS + TOL_REL * magnitude)
            fail($sformatf(
                 "ppdu %0d dsym %0d tone %0d stream %0d: (%0d, %0d), model (%0.1f, %0.1f)",
                 ppdu,
                 dsym,
                 tone,
                 s,
                 eq_out.x[s].re,
                 eq_out.x[s].im,
                 x[2*s],
                 x[2*s+1]
                 ));
          if (eq_out.sinr[s].man !== MAN_W'(man[s]) || eq_out.sinr[s].exp !== EXP_W'(exponent[s]))
            fail("SINR not passed on");
        end
      end
    end
  end

  // Updater output: every tone of a DATA symbol's data pass, data-pass pilots
  // included, with the same latency as the corrected tones
  always @(posedge clk) begin
    if (rst_n && eq_out.valid && eq_out.tag.kind == KIND_DATA
        && (upd_out.valid !== 1'b1 || upd_out.tone !== eq_out.tone))
      fail($sformatf("tone %0d on o_eq without the same tone on o_upd", eq_out.tone));
    if (rst_n && upd_out.valid === 1'b1) begin
      int pilot, pidx, ppdu, kind, dsym, tone, first, last;
      int man[N_SS_MAX];
      int exponent[N_SS_MAX];
      real x[2*N_SS_MAX];
      real angle, diff;
      upd_received++;
      if ($fscanf(
              expected_upd_fd,
              "%d %d %d %d %d %d %d %d",
              pilot,
              pidx,
              ppdu,
              kind,
              dsym,
              tone,
              first,
              last
          ) != 8) begin
        fail("more tones on o_upd than expected");
      end else begin
        for (int s = 0; s < N_SS_MAX; s++) begin
          void'($fscanf(expected_upd_fd, "%d %d", man[s], exponent[s]));
        end
        for (int i = 0; i < 2 * N_SS_MAX; i++) void'($fscanf(expected_upd_fd, "%f", x[i]));
        void'($fscanf(expected_upd_fd, "%f", angle));
        checks++;
        if ($isunknown(
                {upd_out.tag.ppdu, upd_out.tag.kind, upd_out.tag.dsym, upd_out.tone,
                        upd_out.first, upd_out.last, upd_out.pilot, upd_out.pidx, upd_out.phase}
            ) || int'(upd_out.tag.ppdu) != ppdu || int'(upd_out.tag.kind) != kind ||
                int'(upd_out.tag.dsym) != dsym || int'(upd_out.tone) != tone ||
                int'(upd_out.first) != first || int'(upd_out.last) != last ||
                int'(upd_out.pilot) != pilot || int'(upd_out.pidx) != pidx)
          fail($sformatf(
               "o_upd %0d: ppdu %0d dsym %0d tone %0d pilot %0d pidx %0d, expected %0d %0d %0d %0d %0d",
               upd_received,
               upd_out.tag.ppdu,
               upd_out.tag.dsym,
               upd_out.tone,
               upd_out.pilot,
               upd_out.pidx,
               ppdu,
               dsym,
               tone,
               pilot,
               pidx
               ));
        diff = real'(upd_out.phase) - angle;
        if (diff > 32768.0) diff -= 65536.0;
        if (diff < -32768.0) diff += 65536.0;
        if (diff < 0.0) diff = -diff;
        if (diff > worst_angle) worst_angle = diff;
        checks++;
        if (diff > TOL_ANGLE)
          fail($sformatf(
               "o_upd ppdu %0d dsym %0d tone %0d: angle %0d, model %0.1f",
               ppdu,
               dsym,
               tone,
               upd_out.phase,
               angle
               ));
        for (int s = 0; s < N_SS_MAX; s++) begin
          real err, magnitude;
          err = $sqrt((real'(upd_out.x[s].re) - x[2*s]) ** 2 +
                      (real'(upd_out.x[s].im) - x[2*s+1]) ** 2);
          magnitude = $sqrt(x[2*s] ** 2 + x[2*s+1] ** 2);
          checks++;
          if ($isunknown(upd_out.x[s]) || err > TOL_ABS + TOL_REL * magnitude)
            fail($sformatf(
                 "o_upd ppdu %0d dsym %0d tone %0d stream %0d: (%0d, %0d), model (%0.1f, %0.1f)",
                 ppdu,
                 dsym,
                 tone,
                 s,
                 upd_out.x[s].re,
                 upd_out.x[s].im,
                 x[2*s],
                 x[2*s+1]
                 ));
          if (upd_out.sinr[s].man !== MAN_W'(man[s]) || upd_out.sinr[s].exp !== EXP_W'(exponent[s]))
            fail("SINR not passed on to o_upd");
        end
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
        repeat (DRAIN_CYCLES) @(posedge clk);
        if ($fscanf(expected_fd, "%d", dummy) == 1)
          fail($sformatf("fewer output tones than expected (%0d received)", received));
        if ($fscanf(expected_upd_fd, "%d", dummy) == 1)
          fail($sformatf("fewer tones on o_upd than expected (%0d received)", upd_received));
        if (checks == 0) fail("no checks ran");
        if (errors == 0) begin
          $display("PASS tb_ane_pilot_track: %0d tones, %0d to the updater, %0d checks,", received,
                   upd_received, checks, " largest error %0.2f LSB, largest angle error %0.1f",
                   worst, worst_angle);
        end else begin
          $error("FAIL tb_ane_pilot_track: %0d errors in %0d checks", errors, checks);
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
