// Feeder testbench with a behavioral ingress buffer and symbol buffer banks
module tb_ane_feeder;
  import ane_pkg::*;

  localparam int unsigned MAX_DESC = 40;
  localparam int unsigned MAX_FED = 40;
  localparam int unsigned N_MAX = FFT_N_MAX;
  localparam int unsigned EXP_FRAC = 16;
  localparam int unsigned DECISION_LAG = 64;
  localparam int unsigned RELEASE_LAG = 32;
  localparam int unsigned FEED_LAG = 40;
  localparam int unsigned START_LAG = 48;
  localparam int unsigned PREFILL = 8;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam real SAMPLE_TOL = 3.0;
  localparam real WINDOW_RMS_TOL = 1.0;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  carrier_t carrier;
  logic desc_valid;
  desc_t desc;
  logic desc_ready;
  logic [SCNT_W-1:0] wr_cnt;
  logic rd_valid;
  logic [SCNT_W-1:0] rd_cnt;
  logic rd_ready;
  logic rd_data_valid;
  ant12_t rd_data;
  logic keep_valid;
  logic [SCNT_W-1:0] keep_cnt;
  logic [1:0] bank_busy;
  ctx_table_t ctx;
  fft_in_t fft_in;
  logic idle;

  always #1 i_clk = !i_clk;

  ane_feeder u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_carrier      (carrier),
      .i_desc_valid   (desc_valid),
      .i_desc         (desc),
      .o_desc_ready   (desc_ready),
      .i_wr_cnt       (wr_cnt),
      .o_rd_valid     (rd_valid),
      .o_rd_cnt       (rd_cnt),
      .i_rd_ready     (rd_ready),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .o_keep_valid   (keep_valid),
      .o_keep_cnt     (keep_cnt),
      .i_bank_busy    (bank_busy),
      .i_ctx          (ctx),
      .o_fft          (fft_in),
      .o_idle         (idle)
  );

  // Case data
  int fd;
  int case_count;
  int case_index;
  int log2n;
  int size;
  int rate;
  int backlog;
  int drops;
  int bank_hold;
  int desc_count;
  int total;
  int fed_count;
  int d_start[MAX_DESC];
  int d_cfo[MAX_DESC];
  int d_ppdu[MAX_DESC];
  int d_kind[MAX_DESC];
  int d_dsym[MAX_DESC];
  int d_last[MAX_DESC];
  int d_offset[MAX_DESC];
  int d_abort[MAX_DESC];
  int d_withhold[MAX_DESC];
  int d_fed[MAX_DESC];
  int fed_desc[MAX_FED];
  int exp_re[MAX_FED][N_MAX][N_ANT];
  int exp_im[MAX_FED][N_MAX][N_ANT];

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  bit running = 1'b0;

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic int hash_sample(input int unsigned cnt, input int ant, input bit imag);
    int unsigned h;
    int unsigned field;
    h = cnt * 32'd2654435761 + ant * 40503 + 12345;
    h ^= h >> 13;
    h = h * 32'h5BD1E995;
    h ^= h >> 15;
    field = imag ? (h >> 16) & 32'hFFF : (h >> 4) & 32'hFFF;
    return (field >= 2048) ? int'(field) - 4096 : int'(field);
  endfunction

  task automatic read_case();
    int code;
    code = $fscanf(fd, "%d %d %d %d %d %d %d", log2n, rate, backlog, drops, bank_hold, desc_count,
                   total);
    size = 1 << log2n;
    fed_count = 0;
    for (int i = 0; i < desc_count; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          d_start[i],
          d_cfo[i],
          d_ppdu[i],
          d_kind[i],
          d_dsym[i],
          d_last[i],
          d_offset[i],
          d_abort[i],
          d_withhold[i],
          d_fed[i]
      );
      if (d_fed[i] != 0) fed_desc[fed_count++] = i;
    end
    for (int w = 0; w < fed_count; w++) begin
      for (int n = 0; n < size; n++) begin
        for (int a = 0; a < N_ANT; a++)
        code = $fscanf(fd, "%d %d", exp_re[w][n][a], exp_im[w][n][a]);
      end
    end
  endtask

  // Ingress buffer model, which publishes its write count in pairs of samples
  longint wr_acc;
  logic [SCNT_W-1:0] accepted_cnt;
  logic [INGRESS_RD_LAT-1:0] ret_valid;
  logic [SCNT_W-1:0] ret_cnt[INGRESS_RD_LAT];
  int accepted_reads;

  always @(posedge i_clk) begin
    if (!running) begin
      ret_valid <= '0;
    end else begin
      ret_valid  <= {ret_valid[INGRESS_RD_LAT-2:0], rd_valid && rd_ready};
      ret_cnt[0] <= rd_cnt;
      for (int i = 1; i < INGRESS_RD_LAT; i++) ret_cnt[i] <= ret_cnt[i-1];
      if (rd_valid && rd_ready) begin
        accepted_reads++;
        if ($signed(rd_cnt - wr_cnt) >= 0) begin
          $error("read of sample %0d before it was written (%0d written)", rd_cnt, wr_cnt);
          errors++;
        end
        if (!keep_valid || $signed(rd_cnt - keep_cnt) < 0) begin
          $error("read of sample %0d below the keep count %0d", rd_cnt, keep_cnt);
          errors++;
        end
        checks++;
      end
    end
  end

  always_comb begin
    rd_data_valid = ret_valid[INGRESS_RD_LAT-1];
    for (int a = 0; a < N_ANT; a++) begin
      rd_data[a].re = SAMPLE_W'(hash_sample(ret_cnt[INGRESS_RD_LAT-1], a, 1'b0));
      rd_data[a].im = SAMPLE_W'(hash_sample(ret_cnt[INGRESS_RD_LAT-1], a, 1'b1));
    end
  end

  int drop_left;

  always @(negedge i_clk) begin
    if (running) begin
      if (backlog == 0) begin
        wr_acc += rate;
        if (wr_acc >= 9) begin
          wr_acc -= 9;
          accepted_cnt = accepted_cnt + 1;
          wr_cnt <= accepted_cnt & ~SCNT_W'(1);
        end
      end
      if (drop_left > 0) begin
        drop_left--;
        rd_ready <= 1'b0;
      end else if (drops != 0 && $urandom_range(99) < 2) begin
        drop_left = $urandom_range(3);
        rd_ready <= 1'b0;
      end else begin
        rd_ready <= 1'b1;
      end
    end
  end

  // Descriptor source with the MLTF4 hold and the context table
  int     next_desc;
  logic   desc_ready_q;
  longint take_cycle   [MAX_DESC];

  always @(posedge i_clk) desc_ready_q <= desc_ready;

  always @(negedge i_clk) begin
    if (running) begin
      if (desc_valid && desc_ready_q) begin
        take_cycle[next_desc] = cycle;
        next_desc++;
      end
      desc_valid <= 1'b0;
      if (next_desc < desc_count) begin
        int i;
        i = next_desc;
        if (d_withhold[i] == 0 || $signed(wr_cnt - (d_start[i] + size + 200)) >= 0) begin
          desc_valid <= 1'b1;
          desc.start_cnt <= d_start[i];
          desc.cfo <= d_cfo[i];
          desc.tag.ppdu <= PPDU_W'(d_ppdu[i]);
          desc.tag.kind <= kind_e'(d_kind[i]);
          desc.tag.dsym <= DSYM_W'(d_dsym[i]);
          desc.tag.last <= d_last[i] != 0;
          desc.tag.offset <= OFFSET_W'(d_offset[i]);
          if (!ctx[d_ppdu[i]%2].valid || ctx[d_ppdu[i]%2].ppdu != PPDU_W'(d_ppdu[i])) begin
            ctx[d_ppdu[i]%2] <= '0;
            ctx[d_ppdu[i]%2].valid <= 1'b1;
            ctx[d_ppdu[i]%2].ppdu <= PPDU_W'(d_ppdu[i]);
          end
        end
      end
    end
  end

  // Symbol buffer banks
  int bank_timer[2];
  longint bank_release_cycle[2];
  bit filling;
  int filling_bank;

  always @(negedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (bank_timer[b] > 0) begin
        bank_timer[b]--;
        if (bank_timer[b] == 0) begin
          bank_busy[b] <= 1'b0;
          bank_release_cycle[b] = cycle;
        end
      end
    end
  end

  // Output checks
  int out_window;
  int out_sample;
  bit in_window;
  bit window_dummy;
  bit held_real;
  int held_desc;
  int held_bank;
  int real_windows;
  int dummy_windows;
  int gaps;
  int bank_waits;
  int streamed;
  int stalls;
  longint window_end_cycle;
  longint min_window_gap = 1000000;
  int max_gap_run;
  longint decision_cycle;
  longint wr_at_decision;
  longint sample_cycle;
  longint wr_history[longint];
  real window_err;
  int next_fed_desc;

  always @(posedge i_clk) if (running) wr_history[cycle] = wr_cnt;

  function automatic int next_offered_after(input int desc_index);
    for (int i = desc_index + 1; i < desc_count; i++) if (d_fed[i] != 0) return i;
    return -1;
  endfunction

  // Absolute sample number written at least lag cycles ago
  function automatic bit written_before(input longint lag, input longint sample);
    if (!wr_history.exists(cycle - lag)) return 1'b0;
    return $signed(32'(wr_history[cycle-lag]) - 32'(sample)) > 0;
  endfunction

  // The FFT may take the next fed window at once: nothing real is held in it,
  // or at 2048 points the held symbol is followed by one of its own PPDU
  function automatic bit fft_free();
    if (!held_real) return 1'b1;
    return log2n == 11 && d_last[held_desc] == 0 && !ctx_dead(d_ppdu[held_desc]);
  endfunction

  always @(posedge i_clk) begin
    // Inside a window, the feed waits only for writes, and the last sample also for its bank
    if (running && in_window && !fft_in.valid && !window_dummy) begin
      int i;
      int wait_for;
      i = fed_desc[out_window];
      wait_for = (out_sample < PREFILL - 1) ? PREFILL - 1 : out_sample;
      if (out_sample != size - 1) gaps++;
      else if (bank_busy[held_bank]) bank_waits++;
      if (drops == 0 && out_sample != size - 1 && written_before(
              FEED_LAG, d_start[i] + wait_for
          )) begin
        if (stalls < 5) begin
          $error("window %0d stalls at sample %0d although it was written", out_window, out_sample);
        end
        stalls++;
        errors++;
      end
    end

    // A streaming window starts once its first samples are written and the FFT is free
    if (running && !in_window && drops == 0 && out_window < fed_count && fft_free()) begin
      int i;
      i = fed_desc[out_window];
      if (next_desc > i && cycle - take_cycle[i] > START_LAG && cycle - window_end_cycle > START_LAG
          && written_before(
              START_LAG, d_start[i] + PREFILL - 1
          )) begin
        if (stalls < 5)
          $error("window %0d waits although its first samples are written", out_window);
        stalls++;
        errors++;
      end
    end
    if (running && fft_in.valid) begin
      if (fft_in.first) begin
        if (window_end_cycle > 0 && cycle - window_end_cycle - 1 < min_window_gap) begin
          min_window_gap = cycle - window_end_cycle - 1;
        end
        if (in_window) begin
          $error("first sample inside a window");
          errors++;
        end
        in_window = 1'b1;
        window_dummy = fft_in.dummy;
        out_sample = 0;
        window_err = 0.0;

        if (fft_in.dummy) begin
          dummy_windows++;
          if (!held_real) begin
            $error("dummy window with no real symbol in the FFT");
            errors++;
          end else if (log2n == 11 && d_last[held_desc] == 0 && !ctx_dead(d_ppdu[held_desc])) begin
            $error("2048-point flush after a symbol that has a successor");
            errors++;
          end else if (log2n != 11) begin
            int n;
            longint seen;
            n = next_offered_after(held_desc);
            seen = decision_cycle - DECISION_LAG;
            if (n >= 0 && d_withhold[n] == 0 && wr_history.exists(
                    seen
                ) && $signed(
                    32'(wr_history[seen]) - (d_start[n] + size)
                ) >= 0) begin
              $error("flush although window %0d was complete", n);
              errors++;
            end
          end
          checks++;
          held_real = 1'b0;
        end else begin
          int i;
          real_windows++;
          if (out_window >= fed_count) begin
            $error("unexpected window %0d", out_window);
            errors++;
          end else begin
            i = fed_desc[out_window];
            if (fft_in.tag.ppdu != PPDU_W'(d_ppdu[i]) || fft_in.tag.kind != kind_e'(d_kind[i])
                || fft_in.tag.dsym != DSYM_W'(d_dsym[i]) || fft_in.tag.offset != OFFSET_W'(d_offset[i])
                || fft_in.tag.last != (d_last[i] != 0)) begin
              $error("window %0d carries the wrong tag", out_window);
              errors++;
            end
            if (held_real && log2n != 11 && $signed(
                    32'(wr_at_decision) + 2 - (d_start[i] + size)
                ) < 0) begin
              $error("window %0d pushed a symbol out without a flush while incomplete", out_window);
              errors++;
            end
            if (held_real && log2n == 11 && d_last[held_desc] != 0) begin
              $error("2048-point last symbol not flushed");
              errors++;
            end
            if ($signed(wr_cnt - (d_start[i] + size)) < 0) streamed++;
            checks++;
            if (d_abort[i] != 0) ctx[d_ppdu[i]%2].aborted <= 1'b1;
            held_real = 1'b1;
            held_desc = i;
            held_bank = (real_windows - 1) % 2;
          end
        end
      end

      if (!window_dummy && out_window < fed_count) begin
        for (int a = 0; a < N_ANT; a++) begin
          real er, ei, dr, di;
          er = real'(exp_re[out_window][out_sample][a]) / EXP_FRAC;
          ei = real'(exp_im[out_window][out_sample][a]) / EXP_FRAC;
          dr = real'(fft_in.s[a].re) - er;
          di = real'(fft_in.s[a].im) - ei;
          window_err += dr * dr + di * di;
          if (dr > SAMPLE_TOL || dr < -SAMPLE_TOL || di > SAMPLE_TOL || di < -SAMPLE_TOL) begin
            $error("window %0d sample %0d antenna %0d: %0d %0d, expected %0.2f %0.2f", out_window,
                   out_sample, a, fft_in.s[a].re, fft_in.s[a].im, er, ei);
            errors++;
          end
        end
        checks++;
      end else if (window_dummy && fft_in.s != '0) begin
        $error("dummy sample is not zero");
        errors++;
      end

      // The symbol buffer reads a symbol only once the next window has pushed
      // out its last bin
      if (filling && out_sample == size - 2) begin
        filling = 1'b0;
        bank_timer[filling_bank] = (bank_hold == 0) ? 1 : $urandom_range(bank_hold, 1);
      end

      if (fft_in.last != (out_sample == size - 1)) begin
        $error("last flag at sample %0d", out_sample);
        errors++;
      end
      if (fft_in.last) begin
        in_window = 1'b0;
        window_end_cycle = cycle;
        decision_cycle = cycle;
        wr_at_decision = wr_cnt;
        if (!window_dummy) begin
          real rms;

          // Bank rule: bin 0 leaves the FFT right after the last sample, so
          // that sample must find the symbol's bank released, and it must not
          // wait longer than the path from the read to the FFT input
          if (bank_busy[held_bank]) begin
            $error("window %0d: last sample sent towards busy bank %0d", out_window, held_bank);
            errors++;
          end
          if (drops == 0 && cycle - sample_cycle > 1
              && cycle - bank_release_cycle[held_bank] > RELEASE_LAG
              && written_before(
                  FEED_LAG, d_start[fed_desc[out_window]] + size - 1
              )) begin
            $error("window %0d: last sample held %0d cycles with bank %0d free", out_window,
                   cycle - sample_cycle - 1, held_bank);
            errors++;
          end
          bank_busy[held_bank] <= 1'b1;
          filling = 1'b1;
          filling_bank = held_bank;
          checks++;

          rms = $sqrt(window_err / (2.0 * N_ANT * size));
          if (rms > WINDOW_RMS_TOL) begin
            $error("window %0d: rms error %0.2f", out_window, rms);
            errors++;
          end
          checks++;
          out_window++;
        end
      end
      out_sample++;
      sample_cycle = cycle;
    end
  end

  function automatic bit ctx_dead(input int ppdu);
    return !ctx[ppdu%2].valid || ctx[ppdu%2].ppdu != PPDU_W'(ppdu) || ctx[ppdu%2].aborted;
  endfunction

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  initial begin
    string vec_dir;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = "build/feeder";
    fd = $fopen({vec_dir, "/feeder_cases.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/feeder_cases.txt", vec_dir);
      $finish;
    end
    void'($fscanf(fd, "%d", case_count));
    carrier = '0;
    carrier.ant_mask = '1;
    desc_valid = 1'b0;
    desc = '0;
    ctx = '0;
    bank_busy = '0;
    rd_ready = 1'b1;
    wr_cnt = '0;

    for (case_index = 0; case_index < case_count; case_index++) begin
      longint start_cycle;
      read_case();
      running = 1'b0;
      i_rst_n = 1'b0;
      case (log2n)
        9: carrier.bw = BW_80;
        10: carrier.bw = BW_160;
        default: carrier.bw = BW_320;
      endcase
      wr_cnt = backlog != 0 ? SCNT_W'(total) : '0;
      wr_acc = 0;
      accepted_cnt = wr_cnt;
      drop_left = 0;
      ctx = '0;
      bank_busy = '0;
      bank_timer[0] = 0;
      bank_timer[1] = 0;
      bank_release_cycle[0] = 0;
      bank_release_cycle[1] = 0;
      filling = 1'b0;
      next_desc = 0;
      out_window = 0;
      in_window = 1'b0;
      held_real = 1'b0;
      real_windows = 0;
      dummy_windows = 0;
      gaps = 0;
      streamed = 0;
      stalls = 0;
      window_end_cycle = 0;
      bank_waits = 0;
      accepted_reads = 0;
      wr_history.delete();
      repeat (4) @(negedge i_clk);
      i_rst_n = 1'b1;
      running = 1'b1;
      start_cycle = cycle;

      wait (next_desc >= desc_count && out_window >= fed_count && idle);
      repeat (500) @(negedge i_clk);

      if (out_window != fed_count) begin
        $error("case %0d: %0d of %0d windows fed", case_index, out_window, fed_count);
        errors++;
      end
      if (held_real || !idle) begin
        $error("case %0d: a real symbol was left in the FFT", case_index);
        errors++;
      end
      if (backlog == 0 && streamed == 0) begin
        $error("case %0d: no window started before it was complete", case_index);
        errors++;
      end
      if (backlog != 0 && (streamed != 0 || (drops == 0 && gaps != 0))) begin
        $error("case %0d: %0d windows streamed, %0d gap cycles with everything written",
               case_index, streamed, gaps);
        errors++;
      end
      if (accepted_reads == 0) begin
        $error("case %0d: no read reached the ingress buffer", case_index);
        errors++;
      end
      checks++;
      $display(
          "case %0d size %0d: %0d windows (%0d streamed), %0d dummies, %0d gap cycles, %0d bank waits, %0d cycles",
          case_index, size, real_windows, streamed, dummy_windows, gaps, bank_waits,
          cycle - start_cycle);
    end

    $display("shortest gap between two windows: %0d cycles", min_window_gap);
    if (checks == 0) $error("no checks ran");
    if (errors == 0 && checks > 0) $display("PASS tb_ane_feeder: %0d checks", checks);
    else $error("FAIL tb_ane_feeder: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
