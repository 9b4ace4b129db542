// Packet detector and fine timing against the golden model and the true preamble
module tb_ane_sync;
  import ane_pkg::*;

  localparam int unsigned MAX_SAMPLES = 16384;
  localparam int unsigned WATCHDOG_CYCLES = 1200000;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam longint unsigned CFO_TRUTH_HZ = 5000;
  localparam int unsigned DET_SLACK = 4;
  localparam int unsigned T0_SLACK = 2;
  // Cycles from a sample on i_live to the cycle in which the detector judges it
  localparam int unsigned JUDGE_CYCLES = 28;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  live_t live;
  logic arm;
  logic restart;
  logic [15:0] thresh;
  logic [7:0] plateau;
  logic [11:0] window;
  det_t det;
  logic [DET_POWER_W-1:0] det_power;
  logic run_end;
  logic [SCNT_W-1:0] run_end_cnt;
  sync_t sync;
  logic rssi_latch;
  logic busy;

  always #1 clk = ~clk;

  ane_pkt_det u_det (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_carrier    (carrier),
      .i_live       (live),
      .i_arm        (arm),
      .i_restart    (restart),
      .i_thresh     (thresh),
      .i_plateau    (plateau),
      .o_det        (det),
      .o_det_power  (det_power),
      .o_run_end    (run_end),
      .o_run_end_cnt(run_end_cnt)
  );

  ane_fine_timing u_fine (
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

  // Events of the current case
  int det_count;
  int sync_count;
  int latch_count;
  int run_end_count;
  logic [SCNT_W-1:0] run_end_seen;
  det_t det_seen;
  logic [DET_POWER_W-1:0] det_power_seen;
  sync_t sync_seen;
  logic case_armed;
  logic clear_events;

  // The case's arm follows the stream, delayed so that it reaches the detector with the
  // sample that was presented together with it
  logic [JUDGE_CYCLES-1:0] arm_line_r = '0;

  always @(posedge clk) begin
    arm_line_r <= {arm_line_r[JUDGE_CYCLES-2:0], case_armed};
  end

  assign arm = arm_line_r[JUDGE_CYCLES-1] && !busy && det_count == 0;

  always @(posedge clk) begin
    if (clear_events) begin
      det_count <= 0;
      sync_count <= 0;
      latch_count <= 0;
      run_end_count <= 0;
    end
    // An unknown pulse counts, so that the count checks fail on it
    if (det.valid !== 1'b0) begin
      det_count <= det_count + 1;
      det_seen <= det;
      det_power_seen <= det_power;
    end
    if (sync.valid !== 1'b0) begin
      sync_count <= sync_count + 1;
      sync_seen  <= sync;
    end
    if (rssi_latch !== 1'b0) begin
      latch_count <= latch_count + 1;
    end
    if (run_end !== 1'b0) begin
      run_end_count <= run_end_count + 1;
      run_end_seen  <= run_end_cnt;
    end
  end

  // Watchdog
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Checks
  int checks;
  int failures;
  bit check_t0_truth;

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

  // Error modulo 16 tones, in NCO units
  function automatic longint cfo_error(input logic [31:0] got, input logic [31:0] want,
                                       input int log2_n);
    logic [31:0] diff;
    int width;
    longint value;
    diff  = got - want;
    width = 32 - log2_n + 4;
    value = longint'(diff & ((32'd1 << width) - 1));
    if (value >= (longint'(1) << (width - 1))) begin
      value -= longint'(1) << width;
    end
    return value;
  endfunction

  logic [95:0] samples[MAX_SAMPLES];
  string vec_dir;

  task automatic run_case(input int fd);
    int index, bw, mask, th, pl, win, count, expect_det, gold_det, gold_found;
    longint first_cnt, gold_det_index, gold_coarse, gold_t0, gold_cfo, true_t0, true_cfo;
    int stf_lo, stf_hi, flat, armed, truth, log2_n, n_fft, rate;
    int restart_at, det_exact, arm_at, t0_truth;
    longint t0_lo, t0_hi;
    longint gold_run_end, run_end_index;
    bit armed_now;
    bit burst;
    bit restart_now;
    int fields;
    longint coarse_near[2*DET_SLACK+1];
    longint power_near[2*DET_SLACK+1];
    longint det_index, t0_index, tone_nco, err;
    string name;

    fields = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        index,
        bw,
        mask,
        th,
        pl,
        win,
        count,
        first_cnt,
        expect_det,
        gold_det,
        gold_det_index,
        gold_coarse,
        gold_found,
        gold_t0,
        gold_cfo,
        true_t0,
        true_cfo,
        stf_lo,
        stf_hi,
        flat,
        armed,
        truth,
        restart_at,
        det_exact,
        gold_run_end,
        arm_at,
        t0_truth,
        t0_lo,
        t0_hi
    );
    for (int k = 0; k < 2 * DET_SLACK + 1; k++) begin
      fields += $fscanf(fd, "%d", coarse_near[k]);
    end
    for (int k = 0; k < 2 * DET_SLACK + 1; k++) begin
      fields += $fscanf(fd, "%d", power_near[k]);
    end
    if (fields != 29 + 2 * (2 * DET_SLACK + 1)) begin
      $error("case file: %0d fields read", fields);
      $finish;
    end
    name = $sformatf("case %0d", index);
    $readmemh($sformatf("%s/samples_%0d.hex", vec_dir, index), samples, 0, count - 1);
    n_fft = 512 << bw;
    log2_n = 9 + bw;
    rate = 2 << bw;
    tone_nco = longint'(1) << (32 - log2_n);

    // New carrier settings, then a restart of the averages
    @(posedge clk);
    carrier.bw <= bw_e'(bw);
    carrier.ant_mask <= 4'(mask);
    thresh <= 16'(th);
    plateau <= 8'(pl);
    window <= 12'(win);
    restart <= 1'b1;
    clear_events <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    clear_events <= 1'b0;
    armed_now = restart_at == 0 && arm_at == 0 && armed != 0;
    case_armed <= armed_now;

    // Stream at the carrier's mean rate with random gaps, count from the case's
    // first value. Restart and clear get one write per cycle, since Verilator
    // 5.052 can keep the first of two writes in a loop like this one.
    for (int n = 0; n < count;) begin
      @(posedge clk);
      restart_now = 1'b0;

      // A restart within the stream comes with sample restart_at, behind two samples in flight
      burst = restart_at != 0 && n >= restart_at - 2 && n <= restart_at;
      if (burst || $urandom_range(8, 0) < rate) begin
        live.valid <= 1'b1;
        live.cnt <= 32'(first_cnt + n);
        live.s <= ant12_t'(samples[n]);
        if (restart_at != 0 && n == restart_at) begin
          restart_now = 1'b1;
          armed_now   = armed != 0;
        end
        if (arm_at != 0 && n == arm_at) begin
          armed_now = armed != 0;
        end
        n++;
      end else begin
        live.valid <= 1'b0;
      end
      // The arm goes with its sample, in the same cycle
      case_armed <= armed_now;
      restart <= restart_now;
      clear_events <= restart_now;
    end
    @(posedge clk);
    live.valid <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    case_armed <= 1'b0;

    check(!busy, $sformatf("%s: fine timing still busy at the end", name));
    if (!expect_det) begin
      check(det_count == 0, $sformatf("%s: %0d detections on noise", name, det_count));
      check(sync_count == 0, $sformatf("%s: verdict on noise", name));
      check(run_end_count == 0, $sformatf("%s: run end without a detection", name));
      return;
    end

    // Detection
    check(det_count == 1, $sformatf("%s: %0d detections", name, det_count));
    check(gold_det == 1, $sformatf("%s: golden model missed the preamble", name));
    if (det_count != 1) begin
      return;
    end
    det_index = signed_diff(det_seen.cnt, 32'(first_cnt));
    check(!$isunknown(det_seen.cnt) && det_index >= stf_lo && det_index <= stf_hi, $sformatf(
          "%s: detection at %0d outside the STF [%0d, %0d]", name, det_index, stf_lo, stf_hi));
    check(det_index >= gold_det_index - DET_SLACK && det_index <= gold_det_index + DET_SLACK,
          $sformatf("%s: detection at %0d, golden %0d", name, det_index, gold_det_index));
    if (det_exact) begin
      check(det_index == gold_det_index, $sformatf(
            "%s: detection at %0d after the restart at %0d, golden %0d",
            name,
            det_index,
            restart_at,
            gold_det_index
            ));
    end
    if (det_index >= gold_det_index - DET_SLACK && det_index <= gold_det_index + DET_SLACK) begin
      gold_coarse = coarse_near[det_index-gold_det_index+DET_SLACK];
      err = signed_diff(det_seen.coarse_cfo, 32'(gold_coarse));
      check(!$isunknown(det_seen.coarse_cfo
            ) && err >= -(longint'(4) << (20 - log2_n)) && err <= (longint'(4) << (20 - log2_n)),
            $sformatf("%s: coarse CFO %0d, golden %0d", name, det_seen.coarse_cfo, gold_coarse));
      check(!$isunknown(det_power_seen
            ) && longint'(det_power_seen) == power_near[det_index-gold_det_index+DET_SLACK],
            $sformatf(
            "%s: detector power %0d, golden %0d",
            name,
            det_power_seen,
            power_near[det_index-gold_det_index+DET_SLACK]
            ));
    end

    // End of the detecting run
    if (gold_run_end >= 0) begin
      run_end_index = signed_diff(run_end_seen, 32'(first_cnt));
      check(run_end_count == 1, $sformatf("%s: %0d run ends", name, run_end_count));
      check(!$isunknown(run_end_seen
            ) && run_end_index >= gold_run_end - DET_SLACK &&
                run_end_index <= gold_run_end + DET_SLACK,
            $sformatf("%s: run end at %0d, golden %0d", name, run_end_index, gold_run_end));
    end

    // Verdict
    check(sync_count == 1, $sformatf("%s: %0d verdicts", name, sync_count));
    check(sync_seen.found == 1'(gold_found), $sformatf(
          "%s: found %0b, golden %0d", name, sync_seen.found, gold_found));
    check(latch_count == int'(sync_seen.found), $sformatf("%s: %0d RSSI latches", name, latch_count
          ));
    if (!(sync_seen.found && gold_found && truth)) begin
      return;
    end
    t0_index = signed_diff(sync_seen.ltf_cnt, 32'(first_cnt));
    check(!$isunknown(sync_seen.ltf_cnt
          ) && t0_index >= gold_t0 - T0_SLACK && t0_index <= gold_t0 + T0_SLACK, $sformatf(
          "%s: T0 %0d, golden %0d", name, t0_index, gold_t0));
    // T0 against the true first path, within the case's range: the window budget on a long
    // channel, N/64 either way on a compact one
    if ((check_t0_truth && t0_truth) || flat) begin
      check(t0_index >= t0_lo && t0_index <= t0_hi, $sformatf(
            "%s: T0 %0d, earliest path at %0d, budget %0d to %0d",
            name,
            t0_index,
            true_t0,
            t0_lo - true_t0,
            t0_hi - true_t0
            ));
    end
    err = cfo_error(sync_seen.cfo, 32'(gold_cfo), log2_n);
    check(!$isunknown(sync_seen.cfo
          ) && err >= -(longint'(4) << (16 - log2_n)) && err <= (longint'(4) << (16 - log2_n)),
          $sformatf("%s: CFO %0d, golden %0d", name, sync_seen.cfo, gold_cfo));
    err = cfo_error(sync_seen.cfo, 32'(true_cfo), log2_n);
    check(
        err * 156250 / tone_nco >= -longint'(CFO_TRUTH_HZ) && err * 156250 / tone_nco <= longint'(CFO_TRUTH_HZ),
        $sformatf("%s: CFO error %0d Hz", name, err * 156250 / tone_nco));
    $display("%s: det %0d T0 %0d (true %0d) CFO error %0d Hz", name, det_index, t0_index, true_t0,
             err * 156250 / tone_nco);
  endtask

  initial begin
    int fd;
    int cases;
    int unused;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      vec_dir = ".";
    end
    check_t0_truth = $test$plusargs("T0_TRUTH");
    live = '0;
    carrier = '0;
    restart = 1'b0;
    case_armed = 1'b0;
    thresh = '0;
    plateau = '0;
    window = '0;
    clear_events = 1'b0;
    fd = $fopen($sformatf("%s/cases.txt", vec_dir), "r");
    if (fd == 0) begin
      $error("no cases.txt in %s", vec_dir);
      $finish;
    end
    unused = $fscanf(fd, "%d\n", cases);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < cases; i++) begin
      run_case(fd);
    end
    $fclose(fd);
    if (checks == 0) begin
      $error("no checks ran");
    end else if (failures == 0) begin
      $display("PASS tb_ane_sync: %0d checks in %0d cases", checks, cases);
    end else begin
      $error("FAIL tb_ane_sync: %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
