// Channel estimator testbench: NumPy training pairs, model and true channel
module tb_ane_chest;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ICFO_WAIT = 200;
  localparam int unsigned N_H = N_ANT * N_SS_MAX;
  localparam real SIGMA2_REL_TOL = 0.01;
  localparam real PI = 3.14159265358979;
  localparam int N_KINDS = 1 << $bits(kind_e);
  // Edges from the one that samples the input pair to the one after which
  // the output shows it
  localparam int HDR_LATENCY = 31;
  localparam int MIMO_LATENCY = 34;
  localparam int MIMO_LAST_LATENCY = 34;
  localparam int MID_LATENCY = 34;
  localparam int MID_LAST_LATENCY = 34;
  localparam int ICFO_LATENCY = 34;
  localparam int PRIOR_LATENCY = 41;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  train_t train;
  ctx_table_t ctx;
  logic [15:0] smooth_thresh;
  logic smooth_off;
  icfo_t icfo;
  hrec_lanes_t hrec;
  prior_t prior;

  always #1 clk = ~clk;

  ane_chest u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_carrier      (carrier),
      .i_train        (train),
      .i_ctx          (ctx),
      .i_smooth_thresh(smooth_thresh),
      .i_smooth_off   (smooth_off),
      .o_icfo         (icfo),
      .o_hrec         (hrec),
      .o_prior        (prior)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int icfo_seen = 0;
  int hrec_seen = 0;
  int prior_seen = 0;
  int icfo_fd;
  int hrec_fd;
  int prior_fd;
  bit stimulus_done = 1'b0;
  // Errors against the true channel with the model's ramp and one step
  // either side, since the estimator's CORDIC may round the ramp the other way
  real err_sum[3] = '{0.0, 0.0, 0.0};
  real ref_sum = 0.0;
  real hdr_err[3];
  real hdr_ref;
  real hdr_bound;
  int hdr_ppdu;
  int hdr_model_ramp;
  bit hdr_pending = 1'b0;
  int ramp_step = 0;
  // The prior can come before or after the header pass's last record
  int prior_removed;
  bit prior_removed_valid = 1'b0;
  int last_in_cycle[N_KINDS];
  int first_in_cycle[N_KINDS];
  // The first pair leaves when the second arrives, so its latency holds only
  // when the second pair follows it directly
  bit second_next[N_KINDS];
  int latency_checks = 0;
  // Each PPDU's prior as the estimator gave it, which the midamble's truth
  // needs, and whether it equals the model's
  int prior_omega_of[int];
  int prior_eps_of[int];
  bit prior_exact_of[int];
  int tight_records = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  // Stimulus
  initial begin
    string dir;
    string word;
    int fd;
    int gap, kind, offset, first, last, tone, mid, dsym;
    int bw, mask, n_ss_m1, thresh, off, ppdu, idle;
    int value[2*N_LANES*N_ANT];
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    icfo_fd = $fopen({dir, "/expect_icfo.txt"}, "r");
    hrec_fd = $fopen({dir, "/expect_hrec.txt"}, "r");
    prior_fd = $fopen({dir, "/expect_prior.txt"}, "r");
    if (fd == 0 || icfo_fd == 0 || hrec_fd == 0 || prior_fd == 0) begin
      $fatal(1, "vectors missing in %s", dir);
    end
    train = '0;
    ctx = '0;
    carrier = '0;
    smooth_thresh = '0;
    smooth_off = 1'b0;
    ppdu = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "C") begin
        void'($fscanf(fd, "%d %d %d %d %d %d", bw, mask, n_ss_m1, thresh, off, ppdu));
        carrier.bw <= bw_e'(bw);
        carrier.ant_mask <= 4'(mask);
        smooth_thresh <= 16'(thresh);
        smooth_off <= off[0];
        ctx[ppdu%2] <= '0;
        ctx[ppdu%2].valid <= 1'b1;
        ctx[ppdu%2].ppdu <= PPDU_W'(ppdu);
        ctx[ppdu%2].hdr.n_ss_m1 <= 2'(n_ss_m1);
        @(posedge clk);
      end else if (word == "W") begin
        // The symbol buffer reads LTF2 only after the integer CFO verdict
        int waited;
        waited = 0;
        train.valid <= 1'b0;
        while (icfo_seen <= ppdu && waited < ICFO_WAIT) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= ICFO_WAIT) fail($sformatf("ppdu %0d: no integer CFO verdict", ppdu));
      end else if (word == "S") begin
        // A stale PPDU number fails the context check and must leave no trace
        int stale_kind, first_tone, count;
        void'($fscanf(fd, "%d %d %d", stale_kind, first_tone, count));
        for (int i = 0; i < count; i++) begin
          train_t next;
          next = '0;
          next.valid = 1'b1;
          next.first = i == 0;
          next.last = i == count - 1;
          next.tone = TONE_W'(first_tone + 2 * i);
          next.tag.ppdu = PPDU_W'(ppdu + 2);
          next.tag.kind = kind_e'(stale_kind);
          next.y[0][0].re = 16'sd1000;
          next.y[1][0].im = 16'sd1000;
          train <= next;
          @(posedge clk);
        end
        train.valid <= 1'b0;
      end else if (word == "A") begin
        // Abort: the rest of the PPDU must be dropped
        ctx[ppdu%2].aborted <= 1'b1;
      end else if (word == "E") begin
        void'($fscanf(fd, "%d", idle));
        train.valid <= 1'b0;
        repeat (idle) @(posedge clk);
      end else begin
        train_t next;
        void'($fscanf(
            fd, "%d %d %d %d %d %d %d %d", gap, kind, offset, first, last, tone, mid, dsym
        ));
        for (int i = 0; i < 2 * N_LANES * N_ANT; i++) void'($fscanf(fd, "%d", value[i]));
        if (gap > 0) begin
          train.valid <= 1'b0;
          repeat (gap) @(posedge clk);
        end
        next = '0;
        next.valid = 1'b1;
        next.first = first[0];
        next.last = last[0];
        next.tone = TONE_W'(tone);
        next.tag.ppdu = PPDU_W'(ppdu);
        next.tag.kind = kind_e'(kind);
        next.tag.offset = OFFSET_W'(offset);
        next.tag.mid = MID_IDX_W'(mid);
        next.tag.dsym = DSYM_W'(dsym);
        for (int l = 0; l < N_LANES; l++) begin
          for (int a = 0; a < N_ANT; a++) begin
            next.y[l][a].re = BIN_W'(value[2*(l*N_ANT+a)]);
            next.y[l][a].im = BIN_W'(value[2*(l*N_ANT+a)+1]);
          end
        end
        train <= next;
        @(posedge clk);
        if (first != 0) first_in_cycle[kind] = edge_count();
        else if (edge_count() - first_in_cycle[kind] == 1 + gap) second_next[kind] = gap == 0;
        if (last != 0) last_in_cycle[kind] = edge_count();
      end
    end
    train.valid <= 1'b0;
    repeat (200) @(posedge clk);
    stimulus_done = 1'b1;
  end

  // Integer CFO verdict
  always @(posedge clk) begin
    if (rst_n && icfo.valid) begin
      int ppdu, shift;
      if ($fscanf(icfo_fd, "%d %d", ppdu, shift) != 2) begin
        fail("unexpected integer CFO verdict");
      end else begin
        checks++;
        if ($isunknown(
                {icfo.ppdu, icfo.shift}
            ) || int'(icfo.ppdu) != ppdu || int'(icfo.shift) != shift) begin
          fail($sformatf(
               "icfo ppdu %0d shift %0d, expected ppdu %0d shift %0d",
               icfo.ppdu,
               icfo.shift,
               ppdu,
               shift
               ));
        end
      end
      check_latency("integer CFO verdict", edge_count() - 1 - last_in_cycle[KIND_LTF1],
                    ICFO_LATENCY);
      icfo_seen++;
    end
  end

  // Rising edges since time zero. A monitor at an edge sees the outputs of
  // the cycle that began one edge earlier.
  function automatic int edge_count();
    return int'($time / 2);
  endfunction

  task automatic check_latency(input string what, input int got, input int want);
    checks++;
    latency_checks++;
    if (got != want)
      fail($sformatf("%s %0d cycles after its input, expected %0d", what, got, want));
  endtask

  // Prior
  always @(posedge clk) begin
    if (rst_n && prior.valid) begin
      int ppdu, phase0, omega, ramp, eps, tol_phase0, tol_omega, tol_ramp, tol_eps;
      if ($fscanf(
              prior_fd,
              "%d %d %d %d %d %d %d %d %d",
              ppdu,
              phase0,
              omega,
              ramp,
              eps,
              tol_phase0,
              tol_omega,
              tol_ramp,
              tol_eps
          ) != 9) begin
        fail("unexpected prior");
      end else begin
        checks++;
        if ($isunknown(
                {prior.ppdu, prior.phase0, prior.omega, prior.ramp, prior.eps}
            ) || int'(prior.ppdu) != ppdu || !near(
                int'(prior.phase0), phase0, tol_phase0, 65536
            ) || !near(
                int'(prior.omega), omega, tol_omega, 0
            ) || !near(
                int'(prior.ramp), ramp, tol_ramp, 65536
            ) || !near(
                int'(prior.eps), eps, tol_eps, 0
            )) begin
          fail($sformatf(
               "prior ppdu %0d: phase0 %0d omega %0d ramp %0d eps %0d, expected %0d %0d %0d %0d",
               prior.ppdu,
               prior.phase0,
               prior.omega,
               prior.ramp,
               prior.eps,
               phase0,
               omega,
               ramp,
               eps
               ));
        end
      end
      check_latency("prior", edge_count() - 1 - last_in_cycle[KIND_LTF2], PRIOR_LATENCY);
      // The removed ramp is the prior's ramp plus eps N / 2 in its units
      prior_removed = int'(prior.ramp) + (int'(prior.eps) >>> (16 - int'(carrier.bw)));
      prior_removed_valid = 1'b1;
      prior_omega_of[int'(prior.ppdu)] = int'(prior.omega);
      prior_eps_of[int'(prior.ppdu)] = int'(prior.eps);
      prior_exact_of[int'(prior.ppdu)] = int'(prior.omega) == omega && int'(prior.eps) == eps;
      $display("ppdu %0d: prior omega %0d and eps %0d, model %0d and %0d", prior.ppdu,
               int'(prior.omega), int'(prior.eps), omega, eps);
      if (hdr_pending) judge_header();
      prior_seen++;
    end
  end

  function automatic real mfloat_real(input int man, input int exponent);
    return real'(man) * (2.0 ** (real'(exponent) - 11.0));
  endfunction

  function automatic bit close(input real got, input real want, input real tol);
    return got <= want * (1.0 + tol) && got >= want * (1.0 - tol);
  endfunction

  function automatic bit near(input int got, input int want, input int tol, input int modulus);
    int diff;
    diff = got - want;
    if (modulus != 0) begin
      diff = ((diff % modulus) + modulus + modulus / 2) % modulus - modulus / 2;
    end
    return diff <= tol && diff >= -tol;
  endfunction

  // Channel records, lane 0 then lane 1 of each pair: each entry near the
  // model, and the pass near the true channel
  always @(posedge clk) begin
    if (rst_n && (hrec[0].valid || hrec[1].valid)) begin
      checks++;
      if (hrec[0].valid !== 1'b1 || hrec[1].valid !== 1'b1) fail("lanes out of step");
      for (int l = 0; l < N_LANES; l++) check_record(hrec[l], l);
    end
  end

  task automatic check_record(input hrec_t rec, input int lane);
    begin
      int pass_id, ppdu, first, last, tone, n_ss_m1, sig_exp, sig_man, tol, model_ramp;
      int dt, tol_tight;
      real bound, noise_var, omega_true, eps_true, error_turns;
      int  model[2*N_H];
      real truth[2*N_H];
      hrec_seen++;
      if ($fscanf(
              hrec_fd,
              "%d %d %d %d %d %d %d %d %d %f %f %d %d %f %f %d",
              pass_id,
              ppdu,
              first,
              last,
              tone,
              n_ss_m1,
              sig_exp,
              sig_man,
              tol,
              bound,
              noise_var,
              model_ramp,
              dt,
              omega_true,
              eps_true,
              tol_tight
          ) != 16) begin
        fail($sformatf("unexpected channel record %0d", hrec_seen));
      end else begin
        for (int i = 0; i < 2 * N_H; i++) void'($fscanf(hrec_fd, "%d", model[i]));
        for (int i = 0; i < 2 * N_H; i++) void'($fscanf(hrec_fd, "%f", truth[i]));
        // A midamble keeps the phase error of the prior at its own time, so its
        // truth is turned by what the estimator's prior misses there. The
        // tolerance is the plain one when the prior equals the model's.
        error_turns = 0.0;
        if (pass_id == 2) begin
          if (!prior_omega_of.exists(ppdu)) begin
            fail($sformatf("ppdu %0d: midamble pass before its prior", ppdu));
          end else begin
            error_turns = (omega_true - real'(prior_omega_of[ppdu]) / (2.0 ** 32)) * real'(dt) +
                (eps_true - real'(prior_eps_of[ppdu]) / (2.0 ** 40)) * real'(dt) * real'(tone);
            if (prior_exact_of[ppdu] && ramp_step == 0) begin
              tol = tol_tight;
              tight_records++;
            end
          end
        end
        for (int i = 0; i < N_H; i++) begin
          real turn, re, im;
          turn = 2.0 * PI * error_turns;
          re = truth[2*i] * $cos(turn) - truth[2*i+1] * $sin(turn);
          im = truth[2*i] * $sin(turn) + truth[2*i+1] * $cos(turn);
          truth[2*i] = re;
          truth[2*i+1] = im;
        end
        checks++;
        if ($isunknown(
                {rec.pass, rec.ppdu, rec.first, rec.last, rec.tone, rec.n_ss_m1}
            ) || int'(rec.pass) != pass_id || int'(rec.ppdu) != ppdu || int'(rec.first) != first ||
                int'(rec.last) != last || int'(rec.tone) != tone ||
                int'(rec.n_ss_m1) != n_ss_m1) begin
          fail($sformatf(
               "record %0d lane %0d: pass %0d ppdu %0d first %0d last %0d tone %0d n_ss-1 %0d, expected %0d %0d %0d %0d %0d %0d",
               hrec_seen,
               lane,
               rec.pass,
               rec.ppdu,
               rec.first,
               rec.last,
               rec.tone,
               rec.n_ss_m1,
               pass_id,
               ppdu,
               first,
               last,
               tone,
               n_ss_m1
               ));
        end
        // The noise pass goes through the rotators and may differ in the last bits
        checks++;
        if ($isunknown(
                rec.sigma2
            ) || !close(
                mfloat_real(
                    rec.sigma2.man, rec.sigma2.exp
                ),
                mfloat_real(
                    sig_man, sig_exp
                ),
                SIGMA2_REL_TOL
            )) begin
          fail($sformatf(
               "record %0d tone %0d: sigma2 %0d*2^%0d, expected %0d*2^%0d",
               hrec_seen,
               tone,
               rec.sigma2.man,
               rec.sigma2.exp,
               sig_man,
               sig_exp
               ));
        end
        // A header pass cut short by an abort has no last record, so the
        // sums restart at every first one
        if (first != 0 && lane == 0) begin
          err_sum = '{0.0, 0.0, 0.0};
          ref_sum = 0.0;
        end
        for (int i = 0; i < N_H; i++) begin
          int got_re, got_im;
          real diff_re, diff_im;
          got_re = int'(rec.h[i/N_SS_MAX][i%N_SS_MAX].re);
          got_im = int'(rec.h[i/N_SS_MAX][i%N_SS_MAX].im);
          checks++;
          if ($isunknown(
                  rec.h[i/N_SS_MAX][i%N_SS_MAX]
              ) || !near(
                  got_re, model[2*i], tol, 0
              ) || !near(
                  got_im, model[2*i+1], tol, 0
              )) begin
            fail($sformatf(
                 "record %0d tone %0d rx %0d stream %0d: h (%0d, %0d), model (%0d, %0d), tol %0d",
                 hrec_seen,
                 tone,
                 i / N_SS_MAX,
                 i % N_SS_MAX,
                 got_re,
                 got_im,
                 model[2*i],
                 model[2*i+1],
                 tol
                 ));
          end
          for (int step = -1; step <= 1; step++) begin
            real turn, true_re, true_im;
            turn = -2.0 * PI * real'(step * tone) / 65536.0;
            true_re = truth[2*i] * $cos(turn) - truth[2*i+1] * $sin(turn);
            true_im = truth[2*i] * $sin(turn) + truth[2*i+1] * $cos(turn);
            diff_re = real'(got_re) - true_re;
            diff_im = real'(got_im) - true_im;
            err_sum[step+1] += diff_re * diff_re + diff_im * diff_im;
          end
          ref_sum += truth[2*i] * truth[2*i] + truth[2*i+1] * truth[2*i+1];
        end
        if (first != 0 && pass_id == 0 && lane == 0 && second_next[KIND_LTF2]) begin
          check_latency("header pass", edge_count() - 1 - first_in_cycle[KIND_LTF2], HDR_LATENCY);
        end
        if (first != 0 && pass_id == 1 && lane == 0 && second_next[KIND_MLTF4]) begin
          check_latency("MIMO pass", edge_count() - 1 - first_in_cycle[KIND_MLTF4], MIMO_LATENCY);
        end
        if (last != 0 && pass_id == 1 && lane == 0) begin
          check_latency("MIMO pass, last pair", edge_count() - 1 - last_in_cycle[KIND_MLTF4],
                        MIMO_LAST_LATENCY);
        end
        // The last MID symbol of the midamble was the latest MID on the input
        if (first != 0 && pass_id == 2 && lane == 0 && second_next[KIND_MID]) begin
          check_latency("midamble pass", edge_count() - 1 - first_in_cycle[KIND_MID], MID_LATENCY);
        end
        if (last != 0 && pass_id == 2 && lane == 0) begin
          check_latency("midamble pass, last pair", edge_count() - 1 - last_in_cycle[KIND_MID],
                        MID_LAST_LATENCY);
        end
        if (last != 0 && pass_id == 0 && lane == 0) begin
          $display("ppdu %0d: header pass's last pair %0d cycles after the last LTF2 pair", ppdu,
                   edge_count() - 1 - last_in_cycle[KIND_LTF2]);
        end
        if (last != 0 && lane == N_LANES - 1) begin
          real sigma2;
          sigma2 = mfloat_real(rec.sigma2.man, rec.sigma2.exp);
          $display("ppdu %0d pass %0d: sigma2/true %0.3f", ppdu, pass_id, sigma2 / noise_var);
          if (pass_id == 0) begin
            // Judged once the prior tells which ramp was removed
            hdr_err = err_sum;
            hdr_ref = ref_sum;
            hdr_bound = bound;
            hdr_ppdu = ppdu;
            hdr_model_ramp = model_ramp;
            hdr_pending = 1'b1;
            if (prior_removed_valid) judge_header();
          end else begin
            check_nmse(ppdu, pass_id, err_sum[ramp_step+1], ref_sum, bound);
          end
          err_sum = '{0.0, 0.0, 0.0};
          ref_sum = 0.0;
        end
      end
    end
  endtask

  // Header pass against the truth, once both its records and the prior are in
  task automatic judge_header();
    ramp_step = near(prior_removed, hdr_model_ramp, 1, 65536) ?
        ((prior_removed - hdr_model_ramp + 65536 + 32768) % 65536 - 32768) : 0;
    checks++;
    if (!near(prior_removed, hdr_model_ramp, 1, 65536)) begin
      fail($sformatf(
           "ppdu %0d: removed ramp %0d, model %0d", hdr_ppdu, prior_removed, hdr_model_ramp));
    end
    check_nmse(hdr_ppdu, 0, hdr_err[ramp_step+1], hdr_ref, hdr_bound);
    hdr_pending = 1'b0;
    prior_removed_valid = 1'b0;
  endtask

  task automatic check_nmse(input int ppdu, input int pass_id, input real err, input real ref_power,
                            input real bound);
    real nmse_db;
    nmse_db = 10.0 * $log10(err / ref_power);
    $display("ppdu %0d pass %0d: NMSE against the true channel %0.1f dB (bound %0.1f)", ppdu,
             pass_id, nmse_db, bound);
    checks++;
    if (nmse_db > bound) begin
      fail($sformatf(
           "ppdu %0d pass %0d: NMSE %0.1f dB above %0.1f dB", ppdu, pass_id, nmse_db, bound));
    end
  endtask

  // Watchdog and verdict
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    if (stimulus_done) begin
      int extra;
      if ($fscanf(hrec_fd, "%d", extra) == 1) fail("channel records missing");
      if ($fscanf(icfo_fd, "%d", extra) == 1) fail("integer CFO verdicts missing");
      if ($fscanf(prior_fd, "%d", extra) == 1) fail("priors missing");
      if (checks == 0) fail("no checks ran");
      if (errors == 0) begin
        $display(
            "PASS tb_ane_chest: %0d checks, %0d records (%0d midamble records at the plain tolerance), %0d verdicts, %0d priors",
            checks, hrec_seen, tight_records, icfo_seen, prior_seen);
      end else begin
        $display("FAIL tb_ane_chest: %0d errors in %0d checks", errors, checks);
      end
      $finish;
    end
  end

endmodule
