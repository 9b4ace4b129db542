// FFT testbench against NumPy bins at every size
module tb_ane_fft;
  import ane_pkg::*;

  localparam int unsigned MAX_FRAMES = 8;
  localparam int unsigned N_MAX = FFT_N_MAX;
  localparam int unsigned EXP_FRAC = 16;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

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
  int gap_pct;
  int frame_count;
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
  real signal_power = 0.0;
  real error_power = 0.0;
  longint frame_first_cycle;
  longint prev_last_cycle;
  real worst_sqnr[3];
  longint in_last_cycle[$];
  int latency[3];
  logic seen[N_MAX];

  always @(posedge i_clk) cycle <= cycle + 1;

  task automatic read_case();
    int code;
    code = $fscanf(fd, "%d %d %d", log2n, gap_pct, frame_count);
    size = 1 << log2n;
    for (int f = 0; f < frame_count; f++) code = $fscanf(fd, "%d", min_sqnr[f]);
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

  task automatic drive_frame(input int f, input bit dummy);
    int n;
    n = 0;
    while (n < size) begin
      @(negedge i_clk);
      if (gap_pct != 0 && $urandom_range(99) < gap_pct) begin
        fft_in.valid = 1'b0;
      end else begin
        fft_in.valid = 1'b1;
        fft_in.first = (n == 0);
        fft_in.last = (n == size - 1);
        fft_in.dummy = dummy;
        fft_in.tag = '0;
        fft_in.tag.ppdu = PPDU_W'(case_index);
        fft_in.tag.dsym = DSYM_W'(f);
        for (int a = 0; a < N_ANT; a++) begin
          fft_in.s[a].re = dummy ? '0 : SIG_W'(in_re[f][n][a]);
          fft_in.s[a].im = dummy ? '0 : SIG_W'(in_im[f][n][a]);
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

  // Output checks
  always @(posedge i_clk) begin
    if (i_rst_n && fft_out.valid) begin
      int bin;
      bin = int'(fft_out.bin);
      if (fft_out.tag.ppdu != PPDU_W'(case_index) || int'(fft_out.tag.dsym) != out_frame) begin
        $error("case %0d: output of frame %0d while frame %0d expected", case_index,
               fft_out.tag.dsym, out_frame);
        errors++;
      end
      if (bin != bit_reverse(out_index, log2n)) begin
        $error("case %0d frame %0d: bin %0d at output %0d", case_index, out_frame, bin, out_index);
        errors++;
      end
      if (fft_out.last != (out_index == size - 1)) begin
        $error("case %0d frame %0d: last flag wrong at output %0d", case_index, out_frame,
               out_index);
        errors++;
      end
      if (seen[bin]) begin
        $error("case %0d frame %0d: bin %0d repeated", case_index, out_frame, bin);
        errors++;
      end
      seen[bin] = 1'b1;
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
        end
        if (gap_pct == 0 && out_frame > 0 && cycle != prev_last_cycle + 1) begin
          $error("case %0d frame %0d: %0d idle cycles between symbols", case_index, out_frame,
                 cycle - prev_last_cycle - 1);
          errors++;
        end
      end
      for (int a = 0; a < N_ANT; a++) begin
        real er, ei, dr, di;
        er = real'(exp_re[out_frame][bin][a]) / EXP_FRAC;
        ei = real'(exp_im[out_frame][bin][a]) / EXP_FRAC;
        dr = real'(fft_out.y[a].re) - er;
        di = real'(fft_out.y[a].im) - ei;
        signal_power += er * er + ei * ei;
        error_power += dr * dr + di * di;
      end
      if (out_index == size - 1) begin
        real sqnr;
        sqnr = 10.0 * $log10(signal_power / (error_power + 1.0e-12));
        $display("case %0d size %0d gaps %0d%% frame %0d: SQNR %0.1f dB", case_index, size,
                 gap_pct, out_frame, sqnr);
        if (sqnr < real'(min_sqnr[out_frame])) begin
          $error("case %0d frame %0d: SQNR %0.1f dB below %0d dB", case_index, out_frame, sqnr,
                 min_sqnr[out_frame]);
          errors++;
        end
        if (min_sqnr[out_frame] >= 55 && sqnr < worst_sqnr[log2n-9]) worst_sqnr[log2n-9] = sqnr;
        checks++;
        if (gap_pct == 0 && cycle - frame_first_cycle != size - 1) begin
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

  // Input side: the cycle each symbol's last sample enters
  always @(posedge i_clk) begin
    if (i_rst_n && fft_in.valid && fft_in.last && !fft_in.dummy) in_last_cycle.push_back(cycle);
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
    foreach (worst_sqnr[i]) worst_sqnr[i] = 1000.0;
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
      for (int f = 0; f < frame_count; f++) drive_frame(f, 1'b0);
      drive_frame(0, 1'b1);
      @(negedge i_clk);
      fft_in.valid = 1'b0;
      repeat (200) @(negedge i_clk);
      in_last_cycle.delete();
      if (out_frame != frame_count) begin
        $error("case %0d: %0d of %0d symbols came out", case_index, out_frame, frame_count);
        errors++;
      end
    end

    $display("worst SQNR at -12 dBFS and full scale: 512 %0.1f dB, 1024 %0.1f dB, 2048 %0.1f dB",
             worst_sqnr[0], worst_sqnr[1], worst_sqnr[2]);
    $display("last sample in to first bin out: 512 %0d, 1024 %0d, 2048 %0d cycles", latency[0],
             latency[1], latency[2]);
    if (checks == 0) $error("no checks ran");
    if (errors == 0 && checks > 0) $display("PASS tb_ane_fft: %0d checks", checks);
    else $error("FAIL tb_ane_fft: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
