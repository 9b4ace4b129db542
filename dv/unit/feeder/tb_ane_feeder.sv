// Feeder testbench with a behavioral ingress buffer and symbol buffer bank credits
module tb_ane_feeder;
  import ane_pkg::*;

  localparam int unsigned MAX_DESC = 64;
  localparam int unsigned MAX_FED = 64;
  localparam int unsigned N_MAX = FFT_N_MAX;
  localparam int unsigned EXP_FRAC = 16;
  localparam int unsigned DECISION_LAG = 64;
  localparam int unsigned CREDIT_LAG = 30;
  localparam int unsigned FEED_LAG = 40;
  localparam int unsigned START_LAG = 48;
  localparam int unsigned PUSH_SLACK = 24;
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
  ant12_pair_t rd_data;
  logic keep_valid;
  logic [SCNT_W-1:0] keep_cnt;
  logic [1:0] bank_release;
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
      .i_bank_release (bank_release),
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
  int d_mid[MAX_DESC];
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
          "%d %d %d %d %d %d %d %d %d %d %d",
          d_start[i],
          d_cfo[i],
          d_ppdu[i],
          d_kind[i],
          d_dsym[i],
          d_mid[i],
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

  // Ingress buffer model, which returns the pair at the read count and N/2
  // samples on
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
        if ($isunknown(rd_cnt) || $signed(rd_cnt + size / 2 - wr_cnt) >= 0) begin
          $error("read of pair %0d before sample %0d was written (%0d written)", rd_cnt,
                 rd_cnt + size / 2, wr_cnt);
          errors++;
        end
        if (keep_valid !== 1'b1 || $isunknown(keep_cnt) || $signed(rd_cnt - keep_cnt) < 0) begin
          $error("read of sample %0d below the keep count %0d", rd_cnt, keep_cnt);
          errors++;
        end
        checks++;
      end
    end
  end

  always_comb begin
    rd_data_valid = ret_valid[INGRESS_RD_LAT-1];
    for (int p = 0; p < 2; p++) begin
      for (int a = 0; a < N_ANT; a++) begin
        rd_data[p][a].re =
            SAMPLE_W'(hash_sample(ret_cnt[INGRESS_RD_LAT-1] + p * size / 2, a, 1'b0));
        rd_data[p][a].im =
            SAMPLE_W'(hash_sample(ret_cnt[INGRESS_RD_LAT-1] + p * size / 2, a, 1'b1));
      end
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
          wr_cnt <= accepted_cnt;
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

  // Descriptor source with the MLTF4 hold and the context table. With
  // +DESC_BREAK=valid or +DESC_BREAK=payload it withdraws or changes one
  // waiting descriptor before the feeder takes it, which the feeder's
  // assertions must report.
  int     next_desc;
  logic   desc_ready_q;
  longint take_cycle         [MAX_DESC];
  string  desc_break = "";
  bit     desc_broken = 1'b0;
  longint break_cycle;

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
          desc.tag.mid <= MID_IDX_W'(d_mid[i]);
          desc.tag.last <= d_last[i] != 0;
          desc.tag.offset <= OFFSET_W'(d_offset[i]);
          if (!ctx[d_ppdu[i]%2].valid || ctx[d_ppdu[i]%2].ppdu != PPDU_W'(d_ppdu[i])) begin
            ctx[d_ppdu[i]%2] <= '0;
            ctx[d_ppdu[i]%2].valid <= 1'b1;
            ctx[d_ppdu[i]%2].ppdu <= PPDU_W'(d_ppdu[i]);
          end
          if (desc_break != "" && !desc_broken && next_desc > 0 && desc_valid && !desc_ready_q) begin
            desc_broken = 1'b1;
            break_cycle = cycle;
            if (desc_break == "valid") desc_valid <= 1'b0;
            else desc.start_cnt <= d_start[i] + 1;
            $display("descriptor %0d %s on purpose before it was taken, cycle %0d", i,
                     desc_break == "valid" ? "withdrawn" : "changed", cycle);
          end
        end
      end
    end
  end

  // Symbol buffer banks: real window k is written into bank k mod 2 while the
  // next N/2 pairs push it out, then read, and the bank is released a random
  // time later with a one-cycle pulse
  bit bank_full[2];
  int bank_timer[2];
  longint bank_release_cycle[2];
  int held_bank;
  int push_bank;
  int releases;

  always @(negedge i_clk) begin
    bank_release <= '0;
    for (int b = 0; b < 2; b++) begin
      if (bank_timer[b] > 0) begin
        bank_timer[b]--;
        if (bank_timer[b] == 0) begin
          bank_release[b] <= 1'b1;
          bank_full[b] = 1'b0;
          bank_release_cycle[b] = cycle;
          releases++;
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
  int real_windows;
  int dummy_windows;
  int gaps;
  int credit_waits;
  int streamed;
  int pushed;
  int stalls;
  bit pushing;
  int push_pairs;
  int max_push_cycles;
  longint window_end_cycle;
  longint any_end_cycle;
  longint min_window_gap = 1000000;
  longint min_credit_lag = 1000000;
  longint decision_cycle;
  longint wr_at_decision;
  longint wr_history[longint];
  real window_err;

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

  // Bank of the next real window free for at least lag cycles
  function automatic bit credit_before(input longint lag);
    int b;
    b = real_windows % 2;
    return !bank_full[b] && cycle - bank_release_cycle[b] >= lag;
  endfunction

  always @(posedge i_clk) begin
    // Inside a window, the feed waits only for the second sample of each pair
    if (running && in_window && !fft_in.valid && !window_dummy) begin
      int i;
      int wait_for;
      i = fed_desc[out_window];
      wait_for = (out_sample < PREFILL - 1) ? PREFILL - 1 : out_sample;
      gaps++;
      if (drops == 0 && written_before(FEED_LAG, d_start[i] + size / 2 + wait_for)) begin
        if (stalls < 5) begin
          $error("window %0d stalls at pair %0d although it was written", out_window, out_sample);
        end
        stalls++;
        errors++;
      end
    end

    // A window with nothing to push out starts once its sample N/2 is written
    // and its bank is free
    if (running && !in_window && !held_real && out_window < fed_count) begin
      int i;
      i = fed_desc[out_window];
      if (next_desc > i && cycle - take_cycle[i] > START_LAG && cycle - any_end_cycle > START_LAG
          && written_before(
              START_LAG, d_start[i] + size / 2 + PREFILL - 1
          )) begin
        if (!credit_before(START_LAG)) begin
          credit_waits++;
        end else if (drops == 0) begin
          if (stalls < 5) $error("window %0d waits although it may start", out_window);
          stalls++;
          errors++;
        end
      end
    end

    if (running && fft_in.valid) begin
      if ($isunknown({fft_in.first, fft_in.last, fft_in.dummy})) begin
        $error("unknown first, last or dummy flag at pair %0d", out_sample);
        errors++;
      end

      // Push-out of a real symbol, by a flush or a complete window at full rate
      if (pushing) begin
        push_pairs++;
        if (push_pairs == size / 2) begin
          pushing = 1'b0;
          if (drops == 0 && cycle - window_end_cycle > size / 2 + PUSH_SLACK) begin
            $error("window %0d pushed out %0d cycles after its last pair", out_window - 1,
                   cycle - window_end_cycle);
            errors++;
          end
          if (cycle - window_end_cycle > max_push_cycles)
            max_push_cycles = cycle - window_end_cycle;

          // The symbol buffer reads it now and releases the bank later
          bank_timer[push_bank] = (bank_hold == 0) ? 1 : $urandom_range(bank_hold, 1);
          checks++;
        end
      end

      if (fft_in.first) begin
        if (any_end_cycle > 0 && cycle - any_end_cycle - 1 < min_window_gap) begin
          min_window_gap = cycle - any_end_cycle - 1;
        end
        if (in_window) begin
          $error("first pair inside a window");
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
          end else begin
            int n;
            longint seen;
            n = next_offered_after(held_desc);
            seen = decision_cycle - DECISION_LAG;
            if (n >= 0 && d_withhold[n] == 0 && next_desc > n && take_cycle[n] < seen && !ctx_dead(
                    d_ppdu[n]
                ) && !bank_full[real_windows%2] && cycle - bank_release_cycle[real_windows%2] >
                    2 * DECISION_LAG && wr_history.exists(
                    seen
                ) && $signed(
                    32'(wr_history[seen]) - (d_start[n] + size)
                ) >= 0) begin
              $error("flush although window %0d was complete with its bank free", n);
              errors++;
            end
          end
          checks++;
          held_real = 1'b0;
        end else begin
          int i;
          int bank;
          if (out_window >= fed_count) begin
            $error("unexpected window %0d", out_window);
            errors++;
          end else begin
            i = fed_desc[out_window];
            bank = real_windows % 2;
            if (fft_in.tag.ppdu !== PPDU_W'(d_ppdu[i]) || fft_in.tag.kind !== kind_e'(d_kind[i])
                || fft_in.tag.dsym !== DSYM_W'(d_dsym[i]) || fft_in.tag.mid !== MID_IDX_W'(d_mid[i])
                || fft_in.tag.offset !== OFFSET_W'(d_offset[i])
                || fft_in.tag.last !== (d_last[i] != 0)) begin
              $error("window %0d carries the wrong tag", out_window);
              errors++;
            end

            // Bank credit: the window's bank was released before the feeder
            // could have decided to start it
            if (bank_full[bank] || cycle - bank_release_cycle[bank] < CREDIT_LAG) begin
              $error("window %0d started into bank %0d without its credit", out_window, bank);
              errors++;
            end
            if (bank_release_cycle[bank] > 0 && cycle - bank_release_cycle[bank] < min_credit_lag)
              min_credit_lag = cycle - bank_release_cycle[bank];
            bank_full[bank] = 1'b1;
            held_bank = bank;

            if (held_real) begin
              pushed++;
              if ($signed(32'(wr_at_decision) + 2 - (d_start[i] + size)) < 0) begin
                $error("window %0d pushed a symbol out while incomplete", out_window);
                errors++;
              end
            end
            if ($signed(wr_cnt - (d_start[i] + size)) < 0) streamed++;
            checks += 2;
            if (d_abort[i] != 0) ctx[d_ppdu[i]%2].aborted <= 1'b1;
            held_desc = i;
          end
          real_windows++;
          held_real = 1'b1;
        end
      end

      if (!window_dummy && out_window < fed_count) begin
        for (int p = 0; p < 2; p++) begin
          for (int a = 0; a < N_ANT; a++) begin
            real er, ei, dr, di;
            int n;
            n  = out_sample + p * size / 2;
            er = real'(exp_re[out_window][n][a]) / EXP_FRAC;
            ei = real'(exp_im[out_window][n][a]) / EXP_FRAC;
            dr = real'(fft_in.s[p][a].re) - er;
            di = real'(fft_in.s[p][a].im) - ei;
            window_err += dr * dr + di * di;
            if ($isunknown(
                    fft_in.s[p][a]
                ) || dr > SAMPLE_TOL || dr < -SAMPLE_TOL || di > SAMPLE_TOL ||
                    di < -SAMPLE_TOL) begin
              $error("window %0d sample %0d antenna %0d: %0d %0d, expected %0.2f %0.2f",
                     out_window, n, a, fft_in.s[p][a].re, fft_in.s[p][a].im, er, ei);
              errors++;
            end
          end
        end
        checks++;
      end else if (window_dummy && fft_in.s !== '0) begin
        $error("dummy pair is not zero");
        errors++;
      end

      if (fft_in.last !== (out_sample == size / 2 - 1)) begin
        $error("last flag at pair %0d", out_sample);
        errors++;
      end
      if (fft_in.last) begin
        in_window = 1'b0;
        any_end_cycle = cycle;
        if (!window_dummy) begin
          real rms;
          window_end_cycle = cycle;
          decision_cycle = cycle;
          pushing = 1'b1;
          push_pairs = 0;
          push_bank = held_bank;
          wr_at_decision = wr_cnt;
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
    end
  end

  function automatic bit ctx_dead(input int ppdu);
    return !ctx[ppdu%2].valid || ctx[ppdu%2].ppdu != PPDU_W'(ppdu) || ctx[ppdu%2].aborted;
  endfunction

  // Watchdog, and the end of a run with a broken handshake
  always @(posedge i_clk) begin
    if (desc_broken && cycle > break_cycle + 20) begin
      $display("end of the run with a broken descriptor handshake");
      $finish;
    end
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
    if ($value$plusargs(
            "DESC_BREAK=%s", desc_break
        ) && desc_break != "valid" && desc_break != "payload")
      $fatal(1, "DESC_BREAK must be valid or payload, not %s", desc_break);
    carrier = '0;
    carrier.ant_mask = '1;
    desc_valid = 1'b0;
    desc = '0;
    ctx = '0;
    bank_release = '0;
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
      for (int b = 0; b < 2; b++) begin
        bank_full[b] = 1'b0;
        bank_timer[b] = 0;
        bank_release_cycle[b] = 0;
      end
      releases = 0;
      next_desc = 0;
      out_window = 0;
      in_window = 1'b0;
      held_real = 1'b0;
      pushing = 1'b0;
      push_pairs = 0;
      real_windows = 0;
      dummy_windows = 0;
      gaps = 0;
      streamed = 0;
      pushed = 0;
      stalls = 0;
      window_end_cycle = 0;
      any_end_cycle = 0;
      max_push_cycles = 0;
      credit_waits = 0;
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
      if (held_real || idle !== 1'b1) begin
        $error("case %0d: a real symbol was left in the FFT", case_index);
        errors++;
      end
      if (backlog == 0 && streamed == 0) begin
        $error("case %0d: no window started before it was complete", case_index);
        errors++;
      end
      if (backlog != 0 && (streamed != 0 || (drops == 0 && gaps != 0) || pushed == 0)) begin
        $error("case %0d: %0d windows streamed, %0d pushed, %0d gap cycles with everything written",
               case_index, streamed, pushed, gaps);
        errors++;
      end
      if (accepted_reads == 0) begin
        $error("case %0d: no read reached the ingress buffer", case_index);
        errors++;
      end
      checks++;
      $display(
          "case %0d size %0d: %0d windows (%0d streamed, %0d pushed out by the next), %0d dummies, %0d gap cycles, %0d credit wait cycles, push-out within %0d cycles, %0d cycles",
          case_index, size, real_windows, streamed, pushed, dummy_windows, gaps, credit_waits,
          max_push_cycles, cycle - start_cycle);
    end

    $display("shortest gap between two windows: %0d cycles, shortest release to window: %0d cycles",
             min_window_gap, min_credit_lag);
    if (checks == 0) $error("no checks ran");
    if (errors == 0 && checks > 0) $display("PASS tb_ane_feeder: %0d checks", checks);
    else $error("FAIL tb_ane_feeder: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
