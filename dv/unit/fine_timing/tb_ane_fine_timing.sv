// Fine-timing search and confirmation against the model's rule on played metrics
module tb_ane_fine_timing;
  import ane_pkg::*;

  localparam int unsigned TAPS = FFT_N_MAX / 8;
  // Live sample to metric in the stand-in, tap and metric stages together
  localparam int unsigned METRIC_LATENCY = 21;
  // Detection and run end leave the packet detector 29 cycles after their sample
  localparam int unsigned DET_DELAY = 29;
  // Latency to the verdict from the metric of the label that carries the
  // last second metric of the rule (p + N + N/16 + W - 1 + M/2 - 1 + N/8),
  // 9 cycles to the solve pipe and 31 through it
  localparam int unsigned VERDICT_LATENCY = 9 + 31;
  // From the metric of the first label past the window to the verdict, when
  // the energy rule has finished by then
  localparam int unsigned CLOSE_LATENCY = 1 + 31;
  // From the metric of the later of p + N and the first label past the window
  // to the RSSI latch
  localparam int unsigned LATCH_LATENCY = 1;
  localparam int unsigned SECOND_DET_AT = 300;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  live_t live;
  det_t det;
  logic [DET_POWER_W-1:0] det_power;
  logic run_end;
  logic [SCNT_W-1:0] run_end_cnt;
  logic [11:0] window;
  sync_t sync;
  logic rssi_latch;
  logic busy;

  always #1 clk = ~clk;

  ane_fine_timing u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_carrier    (carrier),
      .i_live       (live),
      .i_det        (det),
      .i_det_power  (det_power),
      .i_run_end    (run_end),
      .i_run_end_cnt(run_end_cnt),
      .i_window     (window),
      .o_sync       (sync),
      .o_rssi_latch (rssi_latch),
      .o_busy       (busy)
  );

  // Cycle count and watchdog
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Labels as the stand-in presents them
  logic [METRIC_LATENCY-1:0] label_valid_pipe = '0;
  logic [METRIC_LATENCY-1:0][SCNT_W-1:0] label_pipe;
  logic label_valid;
  logic [SCNT_W-1:0] label;

  always @(posedge clk) begin
    label_valid_pipe <= {label_valid_pipe[METRIC_LATENCY-2:0], live.valid && rst_n};
    label_pipe <= {label_pipe[METRIC_LATENCY-2:0], live.cnt - SCNT_W'(TAPS - 1)};
  end

  assign label_valid = label_valid_pipe[METRIC_LATENCY-1];
  assign label = label_pipe[METRIC_LATENCY-1];

  // Events of the current case
  logic clear_events = 1'b0;
  logic searching = 1'b0;
  logic [2:0] searching_pipe = '0;
  logic [SCNT_W-1:0] bound_label;
  logic [SCNT_W-1:0] last_label;
  logic [SCNT_W-1:0] second_label;
  logic [SCNT_W-1:0] close_label;
  int sync_count;
  int latch_count;
  int idle_count;
  sync_t sync_seen;
  longint sync_cycle;
  longint bound_cycle;
  longint last_cycle;
  longint second_cycle;
  longint close_cycle;
  longint latch_cycle;

  // Busy is judged from two cycles after the detection
  always @(posedge clk) searching_pipe <= {searching_pipe[1:0], searching};

  always @(posedge clk) begin
    if (clear_events) begin
      sync_count   <= 0;
      latch_count  <= 0;
      idle_count   <= 0;
      bound_cycle  <= -1;
      last_cycle   <= -1;
      second_cycle <= -1;
      close_cycle  <= -1;
      latch_cycle  <= -1;
    end else begin
      // An unknown pulse counts, so that the count checks fail on it
      if (sync.valid !== 1'b0) begin
        sync_count <= sync_count + 1;
        sync_seen  <= sync;
        sync_cycle <= cycle;
      end
      if (rssi_latch !== 1'b0) begin
        latch_count <= latch_count + 1;
        latch_cycle <= cycle;
      end
      if (searching_pipe[2] && busy !== 1'b1 && sync_count == 0 && !sync.valid)
        idle_count <= idle_count + 1;
      if (label_valid && label == bound_label) bound_cycle <= cycle;
      if (label_valid && label == last_label) last_cycle <= cycle;
      if (label_valid && label == second_label) second_cycle <= cycle;
      if (label_valid && label == close_label) close_cycle <= cycle;
    end
  end

  // Checks
  int checks = 0;
  int failures = 0;
  int hangs = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endtask

  function automatic longint signed_diff(input logic [31:0] a, input logic [31:0] b);
    return longint'($signed(a - b));
  endfunction

  string vec_dir;

  task automatic run_case(input int fd);
    string name;
    int bw, mask, win, rate, second_det, length, bound, found, peak, hyp, fields;
    longint base, det_rel, run_end_at, coarse, t0, cfo, power;
    int log2_n, n_fft, width;
    longint cfo_slack, err, t0_got, t0_want, decide_cycle, verdict_cycle;
    logic [SCNT_W-1:0] cnt;
    bit det_now, run_end_now, second_now;

    fields = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        name,
        bw,
        mask,
        win,
        base,
        det_rel,
        run_end_at,
        coarse,
        rate,
        second_det,
        length,
        bound,
        found,
        t0,
        cfo,
        peak,
        hyp,
        power
    );
    if (fields != 18) begin
      $error("cases.txt: %0d fields read", fields);
      $finish;
    end
    n_fft = 512 << bw;
    log2_n = 9 + bw;
    width = (bw == 0) ? 114 : (bw == 1) ? 227 : 454;
    cfo_slack = longint'(4) << (16 - log2_n);

    // A search left busy by the previous case would ignore this detection
    if (busy) begin
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end

    @(posedge clk);
    carrier.bw <= bw_e'(bw);
    carrier.ant_mask <= 4'(mask);
    window <= 12'(win);
    bound_label <= SCNT_W'(base + bound);
    last_label <= SCNT_W'(base + peak + n_fft + n_fft / 16 + width - 1 + n_fft / 128 - 1 +
                          n_fft / 8);
    second_label <= SCNT_W'(base + peak + n_fft);
    close_label <= SCNT_W'(base + det_rel + win * n_fft / 64);
    clear_events <= 1'b1;
    @(posedge clk);
    clear_events <= 1'b0;

    // Live counts from label 0's, at the case's rate, until the verdict has
    // drained or the latency bound has passed
    cnt = SCNT_W'(base);
    forever begin
      @(posedge clk);
      det_now = 1'b0;
      run_end_now = 1'b0;
      second_now = 1'b0;
      if ($urandom_range(8, 0) < rate) begin
        live.valid <= 1'b1;
        live.cnt   <= cnt;
        det_now = cnt == SCNT_W'(base + det_rel + DET_DELAY);
        run_end_now = run_end_at >= 0 && cnt == SCNT_W'(run_end_at + DET_DELAY);
        second_now = second_det != 0 && cnt == SCNT_W'(base + det_rel + SECOND_DET_AT);
        cnt++;
      end else begin
        live.valid <= 1'b0;
      end
      det.valid <= det_now || second_now;
      det.cnt <= SCNT_W'(base + det_rel + (second_now ? SECOND_DET_AT - DET_DELAY : 0));
      det.coarse_cfo <= second_now ? '0 : NCO_W'(coarse);
      // P is defined only with a detection. The ignored one carries the largest P, which the
      // peak of its case does not pass, and every other cycle random bits.
      if (det_now) det_power <= DET_POWER_W'(power);
      else if (second_now) det_power <= '1;
      else det_power <= DET_POWER_W'({$urandom, $urandom});
      run_end <= run_end_now;
      run_end_cnt <= SCNT_W'(run_end_at);
      searching <= searching || det_now;
      if (sync_count > 0 && cycle > sync_cycle + DRAIN_CYCLES) break;
      if (bound_cycle >= 0 && cycle > bound_cycle + VERDICT_LATENCY + DRAIN_CYCLES) begin
        break;
      end
    end
    @(posedge clk);
    live.valid <= 1'b0;
    det.valid <= 1'b0;
    run_end <= 1'b0;
    searching <= 1'b0;
    @(posedge clk);

    // One verdict within the bound, busy until then
    if (sync_count == 0) begin
      hangs++;
      check(1'b0, $sformatf(
            "%s: no verdict %0d cycles after label %0d (the last that any verdict waits for)",
            name,
            VERDICT_LATENCY + DRAIN_CYCLES,
            bound
            ));
      return;
    end
    check(sync_count == 1, $sformatf("%s: %0d verdicts", name, sync_count));
    check(bound_cycle < 0 || sync_cycle <= bound_cycle + VERDICT_LATENCY, $sformatf(
          "%s: verdict %0d cycles after label %0d", name, sync_cycle - bound_cycle, bound));
    check(idle_count == 0, $sformatf("%s: not busy for %0d cycles of the search", name, idle_count
          ));
    check(!busy, $sformatf("%s: busy after the verdict", name));

    // Verdict against the model
    check(sync_seen.found == 1'(found), $sformatf(
          "%s: found %0b, expected %0d (peak %0d of hypothesis %0d)",
          name,
          sync_seen.found,
          found,
          peak,
          hyp
          ));
    check(latch_count == int'(sync_seen.found), $sformatf("%s: %0d RSSI latches", name, latch_count
          ));
    if (!sync_seen.found || !found) begin
      check(sync_seen.found || (sync_seen.ltf_cnt == '0 && sync_seen.cfo == '0), $sformatf(
            "%s: false alarm with T0 %0d and CFO %0d", name, sync_seen.ltf_cnt, sync_seen.cfo));
      $display("%s: found %0b, expected %0d", name, sync_seen.found, found);
      return;
    end
    t0_got  = signed_diff(sync_seen.ltf_cnt, SCNT_W'(base));
    t0_want = signed_diff(SCNT_W'(t0), SCNT_W'(base));
    check(!$isunknown(sync_seen.ltf_cnt) && t0_got == t0_want, $sformatf(
          "%s: T0 %0d, expected %0d", name, t0_got, t0_want));
    err = signed_diff(sync_seen.cfo, NCO_W'(cfo));
    check(!$isunknown(sync_seen.cfo) && err >= -cfo_slack && err <= cfo_slack, $sformatf(
          "%s: CFO %0d, expected %0d", name, sync_seen.cfo, cfo));
    // The verdict waits for the energy rule and for the end of the window, the
    // RSSI latch for the second label and for the end of the window
    check(last_cycle >= 0 && second_cycle >= 0 && close_cycle >= 0, $sformatf(
          "%s: label p + N, the rule's last or the window end not seen", name));
    decide_cycle  = (second_cycle > close_cycle) ? second_cycle : close_cycle;
    verdict_cycle = last_cycle + VERDICT_LATENCY;
    if (close_cycle + CLOSE_LATENCY > verdict_cycle) verdict_cycle = close_cycle + CLOSE_LATENCY;
    check(latch_cycle == decide_cycle + LATCH_LATENCY, $sformatf(
          "%s: RSSI latch %0d cycles after the decision", name, latch_cycle - decide_cycle));
    check(sync_cycle == verdict_cycle, $sformatf(
          "%s: verdict %0d cycles after the rule's last label and %0d after the window, expected %0d",
          name,
          sync_cycle - last_cycle,
          sync_cycle - close_cycle,
          verdict_cycle - last_cycle
          ));
    $display("%s: found, T0 %0d, CFO error %0d, verdict %0d cycles after the rule's last label",
             name, t0_got, err, sync_cycle - last_cycle);
  endtask

  initial begin
    int fd;
    int cases;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = ".";
    live = '0;
    det = '0;
    det_power = '0;
    run_end = 1'b0;
    run_end_cnt = '0;
    carrier = '0;
    window = '0;
    bound_label = '0;
    last_label = '0;
    second_label = '0;
    close_label = '0;
    fd = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      $error("no cases.txt in %s", vec_dir);
      $finish;
    end
    if ($fscanf(fd, "%d", cases) != 1) begin
      $error("cases.txt: no case count");
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < cases; i++) run_case(fd);
    $fclose(fd);
    if (checks == 0) begin
      $error("no checks ran");
    end else if (failures == 0) begin
      $display("PASS tb_ane_fine_timing: %0d checks in %0d cases", checks, cases);
    end else begin
      $error("FAIL tb_ane_fine_timing: %0d of %0d checks failed, %0d cases without a verdict",
             failures, checks, hangs);
    end
    $finish;
  end

  // Verdict and latch pulses
  a_verdict_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync.valid |=> !sync.valid)
  else $error("verdict longer than one cycle");
  a_latch_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rssi_latch |-> busy)
  else $error("RSSI latch outside a search");

endmodule
