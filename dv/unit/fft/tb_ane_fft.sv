// FFT testbench against NumPy bins at every size
module tb_ane_fft;
  import ane_pkg::*;

  localparam int unsigned MAX_FRAMES = 8;
  localparam int unsigned KINDS = 5;
  localparam int unsigned N_MAX = FFT_N_MAX;
  localparam int unsigned PAIRS_MAX = FFT_N_MAX / 2;
  localparam int unsigned EXP_FRAC = 16;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  // A wrong bin is off by its own size, far beyond the rounding noise of a right one
  localparam real MAX_BIN_ERROR = 6.0;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  carrier_t carrier;
  fft_in_t fft_in;
  fft_out_t fft_out;

  always #1 i_clk = !i_clk;

  ane_fft u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_carrier(carrier),
      .i_in     (fft_in),
      .o_out    (fft_out)
  );

  // Case data
  int fd;
  int case_count;
  int case_index;
  int log2n;
  int size;
  int pairs;
  int gap_pct;
  int flush;
  int frame_count;
  int kind[MAX_FRAMES];
  int min_sqnr[MAX_FRAMES];
  int in_re[MAX_FRAMES][N_MAX][N_ANT];
  int in_im[MAX_FRAMES][N_MAX][N_ANT];
  int exp_re[MAX_FRAMES][N_MAX][N_ANT];
  int exp_im[MAX_FRAMES][N_MAX][N_ANT];

  // Checker state
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  int out_frame = 0;
  int out_index = 0;
  int dummy_frames = 0;
  real signal_power = 0.0;
  real error_power = 0.0;
  real worst_bin_error = 0.0;
  longint frame_first_cycle;
  longint prev_last_cycle;
  real worst_sqnr[KINDS][3];
  longint in_last_cycle[$];
  int latency[3];
  logic seen[PAIRS_MAX];

  always @(posedge i_clk) cycle <= cycle + 1;

  task automatic read_case();
    int code;
    code  = $fscanf(fd, "%d %d %d %d", log2n, gap_pct, flush, frame_count);
    size  = 1 << log2n;
    pairs = size / 2;
    for (int f = 0; f < frame_count; f++) code = $fscanf(fd, "%d %d", kind[f], min_sqnr[f]);
    for (int f = 0; f < frame_count; f++) begin
      for (int n = 0; n < size; n++) begin
        for (int a = 0; a < N_ANT; a++) code = $fscanf(fd, "%d %d", in_re[f][n][a], in_im[f][n][a]);
      end
    end
    for (int f = 0; f < frame_count; f++) begin
      for (int n = 0; n < size; n++) begin
        for (int a = 0; a < N_ANT; a++)
        code = $fscanf(fd, "%d %d", exp_re[f][n][a], exp_im[f][n][a]);
      end
    end
  endtask

  // One window as N/2 pairs, x[n] and x[n + N/2], with random idle cycles when asked
  task automatic drive_frame(input int f, input bit dummy, input int idle_pct);
    int n;
    n = 0;
    while (n < pairs) begin
      @(negedge i_clk);
      if (idle_pct != 0 && $urandom_range(99) < idle_pct) begin
        fft_in.valid = 1'b0;
      end else begin
        fft_in.valid = 1'b1;
        fft_in.first = (n == 0);
        fft_in.last = (n == pairs - 1);
        fft_in.dummy = dummy;
        fft_in.tag = '0;
        fft_in.tag.ppdu = PPDU_W'(case_index);
        fft_in.tag.dsym = DSYM_W'(dummy ? 'h1ff : f);
        for (int a = 0; a < N_ANT; a++) begin
          fft_in.s[0][a].re = dummy ? '0 : SIG_W'(in_re[f][n][a]);
          fft_in.s[0][a].im = dummy ? '0 : SIG_W'(in_im[f][n][a]);
          fft_in.s[1][a].re = dummy ? '0 : SIG_W'(in_re[f][n+pairs][a]);
          fft_in.s[1][a].im = dummy ? '0 : SIG_W'(in_im[f][n+pairs][a]);
        end
        n++;
      end
    end
  endtask

  function automatic int bit_reverse(input int value, input int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) result |= ((value >> i) & 1) << (bits - 1 - i);
    return result;
  endfunction

  function automatic string kind_name(input int index);
    case (index)
      0: return "gaussian -12";
      1: return "full scale";
      2: return "tone";
      3: return "gaussian -30";
      default: return "gaussian -36";
    endcase
  endfunction

  // Error of one output bin against NumPy, added to the symbol's SQNR sums
  function automatic real bin_error(input int bin, input cs16_t y, input int a);
    real er, ei, dr, di;
    er = real'(exp_re[out_frame][bin][a]) / EXP_FRAC;
    ei = real'(exp_im[out_frame][bin][a]) / EXP_FRAC;
    dr = real'(y.re) - er;
    di = real'(y.im) - ei;
    signal_power += er * er + ei * ei;
    error_power += dr * dr + di * di;
    return $sqrt(dr * dr + di * di);
  endfunction

  // Output checks
  always @(posedge i_clk) begin
    if (i_rst_n && fft_out.valid) begin
      int k;
      k = int'(fft_out.pair);
      if (fft_out.tag.ppdu !== PPDU_W'(case_index) || $isunknown(
              fft_out.tag.dsym
          ) || int'(fft_out.tag.dsym) != out_frame) begin
        $error("case %0d: output of frame %0d while frame %0d expected", case_index,
               fft_out.tag.dsym, out_frame);
        errors++;
      end
      if ($isunknown(fft_out.pair) || k != bit_reverse(out_index, log2n - 1)) begin
        $error("case %0d frame %0d: pair %0d at output %0d", case_index, out_frame, k, out_index);
        errors++;
      end
      if (fft_out.last !== (out_index == pairs - 1)) begin
        $error("case %0d frame %0d: last flag wrong at output %0d", case_index, out_frame,
               out_index);
        errors++;
      end
      if (k >= pairs || seen[k]) begin
        $error("case %0d frame %0d: pair %0d repeated or out of range", case_index, out_frame, k);
        errors++;
        k = k % pairs;
      end
      seen[k] = 1'b1;
      checks++;
      if (out_index == 0) begin
        frame_first_cycle = cycle;
        if (in_last_cycle.size() != 0) begin
          int measured;
          measured = int'(cycle - in_last_cycle.pop_front());
          if (latency[log2n-9] == 0) latency[log2n-9] = measured;
          if (measured != latency[log2n-9]) begin
            $error("case %0d frame %0d: latency %0d cycles, earlier %0d", case_index, out_frame,
                   measured, latency[log2n-9]);
            errors++;
          end
        end else begin
          $error("case %0d frame %0d: output before its last pair went in", case_index, out_frame);
          errors++;
        end
        if (gap_pct == 0 && out_frame > 0 && cycle != prev_last_cycle + 1) begin
          $error("case %0d frame %0d: %0d idle cycles between symbols", case_index, out_frame,
                 cycle - prev_last_cycle - 1);
          errors++;
        end
      end

      // y[0] is bin 2k and y[1] bin 2k + 1
      for (int a = 0; a < N_ANT; a++) begin
        for (int half = 0; half < 2; half++) begin
          real err;
          err = bin_error(2 * k + half, fft_out.y[half][a], a);
          if (err > worst_bin_error) worst_bin_error = err;
          if ($isunknown(fft_out.y[half][a]) || err > MAX_BIN_ERROR) begin
            $error("case %0d frame %0d antenna %0d: bin %0d is (%0d, %0d), NumPy (%0.2f, %0.2f)",
                   case_index, out_frame, a, 2 * k + half, fft_out.y[half][a].re,
                   fft_out.y[half][a].im, real'(exp_re[out_frame][2*k+half][a]) / EXP_FRAC,
                   real'(exp_im[out_frame][2*k+half][a]) / EXP_FRAC);
            errors++;
          end
        end
      end
      checks++;

      if (out_index == pairs - 1) begin
        real sqnr;
        sqnr = 10.0 * $log10(signal_power / (error_power + 1.0e-12));
        $display("case %0d size %0d gaps %0d%% flush %0d frame %0d: SQNR %0.1f dB", case_index,
                 size, gap_pct, flush, out_frame, sqnr);
        if (sqnr < real'(min_sqnr[out_frame])) begin
          $error("case %0d frame %0d: SQNR %0.1f dB below %0d dB", case_index, out_frame, sqnr,
                 min_sqnr[out_frame]);
          errors++;
        end
        if (sqnr < worst_sqnr[kind[out_frame]][log2n-9])
          worst_sqnr[kind[out_frame]][log2n-9] = sqnr;
        checks++;
        // The pairs that push a symbol out come one per cycle here, so it leaves in N/2 cycles
        if ((gap_pct == 0 || flush != 0) && cycle - frame_first_cycle != pairs - 1) begin
          $error("case %0d frame %0d: symbol took %0d cycles to leave", case_index, out_frame,
                 cycle - frame_first_cycle + 1);
          errors++;
        end
        prev_last_cycle = cycle;
        signal_power = 0.0;
        error_power = 0.0;
        out_frame++;
        out_index = 0;
        foreach (seen[i]) seen[i] = 1'b0;
      end else begin
        out_index++;
      end
    end
  end

  // Input side: the cycle each symbol's last pair enters
  always @(posedge i_clk) begin
    if (i_rst_n && fft_in.valid && fft_in.last && !fft_in.dummy) in_last_cycle.push_back(cycle);
    if (i_rst_n && fft_in.valid && fft_in.last && fft_in.dummy) dummy_frames++;
  end

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  initial begin
    string vec_dir;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = "build/fft";
    fd = $fopen({vec_dir, "/fft_cases.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/fft_cases.txt", vec_dir);
      $finish;
    end
    void'($fscanf(fd, "%d", case_count));
    foreach (worst_sqnr[i, j]) worst_sqnr[i][j] = 1000.0;
    foreach (seen[i]) seen[i] = 1'b0;
    fft_in = '0;
    carrier = '0;
    carrier.ant_mask = '1;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    for (case_index = 0; case_index < case_count; case_index++) begin
      read_case();
      case (log2n)
        9: carrier.bw = BW_80;
        10: carrier.bw = BW_160;
        default: carrier.bw = BW_320;
      endcase
      repeat (8) @(negedge i_clk);
      out_frame = 0;
      out_index = 0;
      // A flushed window is pushed out by N/2 dummy pairs at full rate, as the feeder does
      for (int f = 0; f < frame_count; f++) begin
        drive_frame(f, 1'b0, gap_pct);
        if (flush != 0) drive_frame(0, 1'b1, 0);
      end
      if (flush == 0) drive_frame(0, 1'b1, gap_pct);
      @(negedge i_clk);
      fft_in.valid = 1'b0;
      repeat (200) @(negedge i_clk);
      if (in_last_cycle.size() != 0) begin
        $error("case %0d: %0d symbols never came out", case_index, in_last_cycle.size());
        errors++;
      end
      in_last_cycle.delete();
      if (out_frame != frame_count) begin
        $error("case %0d: %0d of %0d symbols came out", case_index, out_frame, frame_count);
        errors++;
      end
    end

    $display("worst SQNR in dB at 512, 1024 and 2048 points:");
    foreach (worst_sqnr[i]) begin
      $display("  %-16s %5.1f %5.1f %5.1f", kind_name(i), worst_sqnr[i][0], worst_sqnr[i][1],
               worst_sqnr[i][2]);
    end
    $display("last pair in to first pair out: 512 %0d, 1024 %0d, 2048 %0d cycles", latency[0],
             latency[1], latency[2]);
    $display("worst bin error %0.2f LSB, %0d dummy windows dropped", worst_bin_error, dummy_frames);
    if (dummy_frames == 0) $error("no dummy window went in");
    if (checks == 0) $error("no checks ran");
    if (errors == 0 && checks > 0) $display("PASS tb_ane_fft: %0d checks", checks);
    else $error("FAIL tb_ane_fft: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
