// Symbol buffer testbench: two-bin FFT writer under the feeder's credit rule,
// CFO, weight-flag and midamble-count models, random pauses and aborts, a
// context table that frees each entry after its PPDU, reads checked against
// the NumPy list
module tb_ane_symbuf;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned MAX_READS = 800000;
  localparam int unsigned MAX_SYMBOLS = 2048;
  localparam int unsigned MAX_SEQ = 1024;
  localparam int unsigned N_NUMBERS = 2 ** PPDU_W;
  localparam int unsigned FREE_DELAY_MAX = 40;
  // A verdict sampled in cycle t opens the gate at t + 1, and the first tone
  // of that read leaves the output register three cycles later
  localparam int unsigned VERDICT_TO_OUT = 4;
  // A count set in cycle t is seen by the gate in cycle t + 1 and the first
  // tone of the read it lets go leaves the output register in cycle t + 4
  localparam int unsigned COUNT_TO_OUT = 4;
  localparam int unsigned N_TRAPS = 2;
  localparam int unsigned MID_COUNTS = 2 ** MID_CNT_W;
  // Cycles from the first pair of a midamble's last MID symbol to its count.
  // Every other count comes before the next data symbol is written, which
  // no pass could do, and the others well after.
  localparam int unsigned MID_DELAY_SHORT = 100;
  localparam int unsigned MID_DELAY_LONG = 600;
  localparam int unsigned MID_DELAY_MAX = 2000;
  localparam int unsigned MIN_COUNTS_LAST = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  fft_out_t fft;
  logic [1:0] bank_release;
  ctx_table_t ctx;
  icfo_t icfo;
  wflag_t wflag;
  logic pause;
  train_t train;
  ytone_t ytone;

  always #1 clk = ~clk;

  ane_symbuf u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_carrier     (carrier),
      .i_fft         (fft),
      .o_bank_release(bank_release),
      .i_ctx         (ctx),
      .i_icfo        (icfo),
      .i_wflag       (wflag),
      .i_pause       (pause),
      .i_track       ('0),
      .i_wptr        ('0),
      .i_refresh_busy(1'b0),
      .o_train       (train),
      .o_ytone       (ytone),
      .o_hold_cycles ()
  );

  function automatic cs16_t bin_word(int ppdu, int kind, int dsym, int mid, int bin, int ant);
    logic [31:0] h;
    h = 32'(ppdu * 1000003 + kind * 7919 + dsym * 104729 + mid * 3571 + bin * 40503 + ant * 977
        + 12345);
    h = h * 32'd2654435761;
    return {h[15:0], h[31:16]};
  endfunction

  function automatic int bit_reverse(int value, int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) result |= ((value >> i) & 1) << (bits - 1 - i);
    return result;
  endfunction

  // Expected reads. A PPDU is known here by its sequence number, of which the
  // tag carries the low 8 bits.
  int exp_seq[MAX_READS], exp_ppdu[MAX_READS], exp_kind[MAX_READS], exp_dsym[MAX_READS];
  int exp_mid[MAX_READS], exp_tone[MAX_READS], exp_bin0[MAX_READS], exp_bin1[MAX_READS];
  int exp_pilot[MAX_READS], exp_pidx[MAX_READS], exp_first[MAX_READS], exp_last[MAX_READS];
  int exp_aborted[MAX_READS], exp_mid_wait[MAX_READS], exp_mid_held[MAX_READS];
  int n_expected = 0;
  int ptr = 0;
  int shift_of[MAX_SEQ];
  int n_mid_of[MAX_SEQ];
  int ltf1_seq_of[N_NUMBERS];

  int checks = 0;
  int errors = 0;
  int reads_out = 0;
  int skipped = 0;
  int credit_waits = 0;
  int long_stalls = 0;
  bit writer_done = 1'b0;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Feeder credits: set by reset and by a release, taken by a symbol's first pair
  logic [1:0] credit = 2'b11;
  logic [1:0] take = 2'b00;

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n) credit[b] <= 1'b1;
      else if (bank_release[b]) credit[b] <= 1'b1;
      else if (take[b]) credit[b] <= 1'b0;
    end
  end

  // Symbols by write order: bank, PPDU and symbol key of each, and their release
  int n_written = 0;
  int sym_bank[MAX_SYMBOLS], sym_seq[MAX_SYMBOLS], sym_kind[MAX_SYMBOLS], sym_dsym[MAX_SYMBOLS];
  int sym_mid[MAX_SYMBOLS], sym_wait[MAX_SYMBOLS];
  longint sym_full[MAX_SYMBOLS];
  longint sym_release[MAX_SYMBOLS];
  int n_released = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Context entries: the PPDU in each, whether all its symbols are written,
  // and how many of them still hold a bank. The writer frees an entry a
  // random time after its PPDU's last symbol is released, as the framer's
  // done would, and a new PPDU takes only a free entry.
  int entry_seq  [2] = '{-1, -1};
  bit entry_final[2];
  int entry_held [2];
  int free_wait  [2];
  int frees = 0;

  task automatic tick();
    @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      if (ctx[e].valid && entry_final[e] && entry_held[e] == 0) begin
        if (free_wait[e] == 0) begin
          ctx[e].valid <= 1'b0;
          entry_final[e] = 1'b0;
          frees++;
        end else begin
          free_wait[e]--;
        end
      end
    end
  endtask

  // Writer
  initial begin
    string dir;
    int fd;
    int seq, ppdu, kind, dsym, mid, last, bw, shift, abort_here, final_symbol, period, n_mid;
    int mid_wait;
    int pairs, bits, gap;
    logic wr_bank;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "vectors missing in %s", dir);
    while (n_expected < MAX_READS && $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        exp_seq[n_expected],
        exp_ppdu[n_expected],
        exp_kind[n_expected],
        exp_dsym[n_expected],
        exp_mid[n_expected],
        exp_tone[n_expected],
        exp_bin0[n_expected],
        exp_bin1[n_expected],
        exp_pilot[n_expected],
        exp_pidx[n_expected],
        exp_first[n_expected],
        exp_last[n_expected],
        exp_aborted[n_expected],
        exp_mid_wait[n_expected],
        exp_mid_held[n_expected]
    ) == 15)
    n_expected++;
    if (n_expected == 0 || n_expected == MAX_READS)
      $fatal(1, "%0d expected reads, of at most %0d", n_expected, MAX_READS - 1);
    $fclose(fd);
    fd = $fopen({dir, "/symbols.txt"}, "r");
    wr_bank = 1'b0;
    fft = '0;
    ctx = '0;
    carrier = '0;
    carrier.ant_mask = 4'hf;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    tick();
    // Valid is dropped only where the writer waits, so that no cycle holds two
    // writes of it. Verilator 5.052 can keep the first of two writes to one
    // variable in a loop like this one.
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d",
        seq,
        ppdu,
        kind,
        dsym,
        mid,
        last,
        bw,
        shift,
        abort_here,
        final_symbol,
        period,
        n_mid,
        mid_wait
    ) == 13) begin
      if (seq >= MAX_SEQ || n_written >= MAX_SYMBOLS) $fatal(1, "PPDU %0d: tables too small", seq);
      shift_of[seq] = shift;
      n_mid_of[seq] = n_mid;
      if (bw_e'(bw) != carrier.bw) begin
        fft.valid <= 1'b0;
        take <= 2'b00;
        while (credit != 2'b11) tick();
        repeat (10) tick();
        carrier.bw <= bw_e'(bw);
        tick();
      end
      if (kind == KIND_LTF1) begin
        while (ctx[seq%2].valid) begin
          fft.valid <= 1'b0;
          take <= 2'b00;
          tick();
        end
        ctx[seq%2].valid <= 1'b1;
        ctx[seq%2].ppdu <= PPDU_W'(ppdu);
        ctx[seq%2].aborted <= 1'b0;
        entry_seq[seq%2]  = seq;
        ltf1_seq_of[ppdu] = seq;
      end
      while (!credit[wr_bank]) begin
        fft.valid <= 1'b0;
        take <= 2'b00;
        credit_waits++;
        tick();
      end
      sym_bank[n_written] = int'(wr_bank);
      sym_seq[n_written] = seq;
      sym_kind[n_written] = kind;
      sym_dsym[n_written] = dsym;
      sym_mid[n_written] = mid;
      sym_wait[n_written] = mid_wait;
      sym_full[n_written] = -1;
      sym_release[n_written] = -1;
      n_written++;
      entry_held[seq%2]++;
      pairs = int'(fft_size(bw_e'(bw))) / 2;
      bits  = int'(fft_log2(bw_e'(bw))) - 1;
      for (int i = 0; i < pairs; i++) begin
        fft_out_t word;
        int k;
        gap = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 3) : 0;
        repeat (gap) begin
          fft.valid <= 1'b0;
          take <= 2'b00;
          tick();
        end
        k = bit_reverse(i, bits);
        word = '0;
        word.valid = 1'b1;
        word.pair = PAIR_IDX_W'(k);
        word.last = i == pairs - 1;
        word.tag.ppdu = PPDU_W'(ppdu);
        word.tag.kind = kind_e'(kind);
        word.tag.dsym = DSYM_W'(dsym);
        word.tag.mid = MID_IDX_W'(mid);
        word.tag.last = last[0];
        for (int a = 0; a < N_ANT; a++) begin
          word.y[0][a] = bin_word(ppdu, kind, dsym, mid, 2 * k, a);
          word.y[1][a] = bin_word(ppdu, kind, dsym, mid, 2 * k + 1, a);
        end
        fft  <= word;
        take <= (i == 0) ? (wr_bank ? 2'b10 : 2'b01) : 2'b00;
        if (abort_here != 0 && i == pairs / 2) ctx[seq%2].aborted <= 1'b1;
        // The header is in the entry by the time data is fed; before that
        // the entry keeps the previous PPDU's fields
        if (kind == KIND_DATA && dsym == 0 && i == 0) begin
          ctx[seq%2].hdr.mid_period <= mid_period_e'(period);
        end
        tick();
      end
      sym_full[n_written-1] = cycle;
      wr_bank = !wr_bank;
      if (final_symbol != 0) begin
        entry_final[seq%2] = 1'b1;
        free_wait[seq%2]   = $urandom_range(0, FREE_DELAY_MAX);
      end
    end
    fft.valid <= 1'b0;
    take <= 2'b00;
    writer_done = 1'b1;
  end

  // Releases come in write order, one per symbol, from the symbol's own bank
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(bank_release)) fail("unknown bank release");
      if (bank_release == 2'b11) fail("both banks released in one cycle");
      if (bank_release !== 2'b00) begin
        checks++;
        if (n_released >= n_written) begin
          fail("release of a bank that holds no symbol");
        end else if (bank_release[sym_bank[n_released]] !== 1'b1) begin
          fail($sformatf(
               "symbol %0d of bank %0d: release pulse on the other bank",
               n_released,
               sym_bank[n_released]
               ));
        end else begin
          sym_release[n_released] = cycle;
          entry_held[sym_seq[n_released]%2]--;
          n_released++;
        end
      end
    end
  end

  // Midamble gate watch. When the count that a data symbol awaits is set
  // while the symbol is already full and the one before it released, the
  // count was the last thing it waited for, and its first tone must leave
  // exactly COUNT_TO_OUT cycles later, or later only behind a pause.
  bit watch_active = 1'b0;
  int watch_symbol;
  longint watch_from;
  int counts_last = 0;
  int counts_early = 0;

  task automatic watch_count(int seq, int count, longint raised);
    int idx;
    idx = n_released;
    if (idx < n_written && sym_seq[idx] == seq && sym_kind[idx] == KIND_DATA
        && sym_wait[idx] == count) begin
      if (sym_full[idx] >= 0 && raised >= sym_full[idx] + 2
          && (idx == 0 || raised >= sym_release[idx-1] + 2)) begin
        watch_active = 1'b1;
        watch_symbol = idx;
        watch_from   = raised + COUNT_TO_OUT;
      end else begin
        counts_early++;
      end
    end else begin
      counts_early++;
    end
  endtask

  // Estimator and weight-store models: CFO verdict after LTF1, flags after
  // LTF2 and MLTF4, and the midamble count after the last MID symbol of each
  // midamble. Verdicts of the two entries may be due together, and the
  // second then waits a cycle. As in the weight store, a pass clears the MIMO
  // flag when it starts, a midamble pass of a PPDU no longer live is not
  // counted, and an entry given to a new PPDU has its flags and count
  // cleared in the next cycle. mid_raise holds the cycle in which each PPDU's
  // count was set to each value.
  int icfo_timer  [2] = '{-1, -1};
  int icfo_due_seq[2];
  int icfo_seq;
  int hdr_timer = -1, mimo_timer = -1;
  int hdr_ppdu, mimo_ppdu;
  int mid_timer[2] = '{-1, -1};
  bit mid_long = 1'b0;
  bit entry_was_valid[2];
  logic [PPDU_W-1:0] entry_was_ppdu[2];
  longint mid_raise[MAX_SEQ][MID_COUNTS];
  int mid_passes = 0;

  initial begin
    for (int s = 0; s < MAX_SEQ; s++) begin
      for (int c = 0; c < MID_COUNTS; c++) mid_raise[s][c] = -1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      icfo  <= '0;
      wflag <= '0;
      entry_was_valid = '{1'b0, 1'b0};
    end else begin
      bit sent;
      icfo.valid <= 1'b0;
      if (train.valid && train.last && train.tag.kind == KIND_LTF1) begin
        icfo_timer[train.tag.ppdu[0]]   = $urandom_range(0, 300);
        icfo_due_seq[train.tag.ppdu[0]] = ltf1_seq_of[train.tag.ppdu];
      end
      if (train.valid && train.first && train.tag.kind == KIND_LTF2)
        wflag.hdr_done[train.tag.ppdu[0]] <= 1'b0;
      if (train.valid && train.last && train.tag.kind == KIND_LTF2) begin
        hdr_timer = $urandom_range(0, 400);
        hdr_ppdu  = int'(train.tag.ppdu);
      end
      if (train.valid && train.first && train.tag.kind == KIND_MLTF4)
        wflag.mimo_done[train.tag.ppdu[0]] <= 1'b0;
      if (train.valid && train.last && train.tag.kind == KIND_MLTF4) begin
        mimo_timer = $urandom_range(0, 400);
        mimo_ppdu  = int'(train.tag.ppdu);
      end
      sent = 1'b0;
      for (int e = 0; e < 2; e++) begin
        if (icfo_timer[e] == 0 && !sent) begin
          icfo.valid <= 1'b1;
          icfo.ppdu  <= PPDU_W'(icfo_due_seq[e]);
          icfo.shift <= 2'(shift_of[icfo_due_seq[e]]);
          icfo_seq   <= icfo_due_seq[e];
          sent = 1'b1;
          icfo_timer[e] = -1;
        end else if (icfo_timer[e] > 0) begin
          icfo_timer[e]--;
        end
      end
      if (hdr_timer == 0) wflag.hdr_done[hdr_ppdu%2] <= 1'b1;
      if (mimo_timer == 0) wflag.mimo_done[mimo_ppdu%2] <= 1'b1;
      if (hdr_timer >= 0) hdr_timer--;
      if (mimo_timer >= 0) mimo_timer--;
      if (train.valid && train.tag.kind == KIND_MID
          && int'(train.tag.mid) == n_mid_of[entry_seq[train.tag.ppdu[0]]] - 1) begin
        if (train.first) begin
          wflag.mimo_done[train.tag.ppdu[0]] <= 1'b0;
          mid_timer[train.tag.ppdu[0]] = mid_long ? $urandom_range(MID_DELAY_LONG, MID_DELAY_MAX) :
              $urandom_range(0, MID_DELAY_SHORT);
          mid_long = !mid_long;
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (ctx[e].valid && (!entry_was_valid[e] || entry_was_ppdu[e] != ctx[e].ppdu)) begin
          wflag.hdr_done[e]  <= 1'b0;
          wflag.mimo_done[e] <= 1'b0;
          wflag.mid_done[e]  <= '0;
          mid_timer[e] = -1;
        end else if (mid_timer[e] == 0) begin
          if (ctx[e].valid && !ctx[e].aborted && ctx[e].ppdu == PPDU_W'(entry_seq[e])) begin
            wflag.mid_done[e] <= wflag.mid_done[e] + 1'b1;
            mid_raise[entry_seq[e]][int'(wflag.mid_done[e])+1] = cycle;
            mid_passes++;
            watch_count(entry_seq[e], int'(wflag.mid_done[e]) + 1, cycle);
          end
          mid_timer[e] = -1;
        end else if (mid_timer[e] > 0) begin
          mid_timer[e]--;
        end
        entry_was_valid[e] = ctx[e].valid;
        entry_was_ppdu[e]  = ctx[e].ppdu;
      end
    end
  end

  // Verdict rule of the unit page: an entry's verdict is held from the cycle
  // it is sampled until the entry no longer holds its PPDU valid and not
  // aborted. Each verdict is logged against the PPDU's sequence number.
  bit model_known[2];
  int model_seq[2];
  int last_verdict_seq[2] = '{-1, -1};
  longint verdict_from[MAX_SEQ];
  longint verdict_until[MAX_SEQ];
  int prev_verdict_seq[MAX_SEQ];
  int clears_freed = 0;
  int clears_aborted = 0;
  int clears_other = 0;

  initial begin
    for (int s = 0; s < MAX_SEQ; s++) begin
      verdict_from[s] = -1;
      verdict_until[s] = -1;
      prev_verdict_seq[s] = -1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_known = '{1'b0, 1'b0};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (model_known[e] && !(ctx[e].valid && !ctx[e].aborted
            && ctx[e].ppdu == PPDU_W'(model_seq[e]))) begin
          model_known[e] = 1'b0;
          verdict_until[model_seq[e]] = cycle;
          if (!ctx[e].valid) clears_freed++;
          else if (ctx[e].aborted) clears_aborted++;
          else clears_other++;
        end
      end
      if (icfo.valid) begin
        int e;
        e = int'(icfo.ppdu[0]);
        if (icfo.ppdu != PPDU_W'(icfo_seq)) fail("verdict model out of step");
        model_known[e] = 1'b1;
        model_seq[e] = icfo_seq;
        verdict_from[icfo_seq] = cycle;
        verdict_until[icfo_seq] = -1;
        prev_verdict_seq[icfo_seq] = last_verdict_seq[e];
        last_verdict_seq[e] = icfo_seq;
      end
    end
  end

  // Framer back-pressure model: short toggles, and now and then a long stall
  // that lets the writer run into the credit rule
  int stall = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pause <= 1'b0;
    end else if (stall > 0) begin
      stall--;
      pause <= stall != 0;
    end else if ($urandom_range(0, 4999) == 0) begin
      stall = $urandom_range(500, 3000);
      long_stalls++;
      pause <= 1'b1;
    end else if ($urandom_range(0, 99) < 8) begin
      pause <= !pause;
    end
  end

  // A read is issued in the cycle after the pause is sampled low and comes
  // out two cycles later, so a gap inside a symbol must line up with a pause
  // (a dropped symbol may stop anywhere)
  logic [2:0] pause_d = '0;
  bit in_symbol = 1'b0;
  int symbol_ppdu = 0;

  always @(posedge clk) begin
    pause_d <= {pause_d[1:0], pause};
    if (in_symbol && ctx[symbol_ppdu%2].aborted) in_symbol = 1'b0;
    if (rst_n && in_symbol && !train.valid && !ytone.valid) begin
      checks++;
      if (!pause_d[1]) fail("bubble inside a symbol read without a pause");
    end
    if (train.valid || ytone.valid) begin
      in_symbol   = !(train.valid ? train.last : ytone.last);
      symbol_ppdu = int'(train.valid ? train.tag.ppdu : ytone.tag.ppdu);
    end
  end

  // Checker
  int sym_ptr = 0;
  bit trap_seen[MAX_SEQ];
  int traps = 0;
  int gated_reads = 0;

  always @(posedge clk) begin
    if (rst_n && (train.valid || ytone.valid)) begin
      tag_t tag;
      int tone, first, last, pilot, pidx;
      bit matched;
      reads_out++;
      checks++;
      if (train.valid && ytone.valid) fail("both outputs valid in one cycle");

      // The compares below read these fields through int, which turns an
      // unknown bit into zero, so they are checked for unknown bits here
      if ($isunknown(
              {train.valid, ytone.valid}
          ) || (train.valid ? $isunknown(
              {train.tag, train.tone, train.first, train.last}
          ) : $isunknown(
              {ytone.tag, ytone.tone, ytone.first, ytone.last, ytone.pilot, ytone.pidx}
          )))
        fail("unknown valid, tag, tone or flag on a read");
      tag   = train.valid ? train.tag : ytone.tag;
      tone  = train.valid ? int'(train.tone) : int'(ytone.tone);
      first = train.valid ? int'(train.first) : int'(ytone.first);
      last  = train.valid ? int'(train.last) : int'(ytone.last);
      pilot = train.valid ? 0 : int'(ytone.pilot);
      pidx  = train.valid ? 0 : int'(ytone.pidx);
      if (ytone.valid !== (tag.kind == KIND_HDR || tag.kind == KIND_DATA))
        fail($sformatf("kind %0d on the wrong output", tag.kind));
      // An aborted PPDU may stop anywhere: skip the rest of its symbol
      matched = 1'b0;
      while (!matched && ptr < n_expected) begin
        if (int'(tag.ppdu) == exp_ppdu[ptr] && int'(tag.kind) == exp_kind[ptr]
            && int'(tag.dsym) == exp_dsym[ptr] && int'(tag.mid) == exp_mid[ptr]
            && tone == exp_tone[ptr]) begin
          matched = 1'b1;
        end else if (exp_aborted[ptr] != 0) begin
          do begin
            ptr++;
            skipped++;
          end while (ptr < n_expected && exp_first[ptr] == 0);
        end else begin
          break;
        end
      end
      if (!matched) begin
        fail($sformatf(
             "tone %0d of ppdu %0d kind %0d dsym %0d mid %0d out of order (expected tone %0d of ppdu %0d kind %0d dsym %0d mid %0d)",
             tone,
             tag.ppdu,
             tag.kind,
             tag.dsym,
             tag.mid,
             exp_tone[ptr],
             exp_ppdu[ptr],
             exp_kind[ptr],
             exp_dsym[ptr],
             exp_mid[ptr]
             ));
        $finish;
      end
      if (first != exp_first[ptr] || last != exp_last[ptr] || pilot != exp_pilot[ptr]
          || pidx != exp_pidx[ptr])
        fail($sformatf(
             "flags of tone %0d ppdu %0d kind %0d: first %0d last %0d pilot %0d pidx %0d",
             tone,
             tag.ppdu,
             tag.kind,
             first,
             last,
             pilot,
             pidx
             ));
      if (train.valid !== (exp_bin1[ptr] >= 0))
        fail($sformatf(
             "tone %0d of ppdu %0d kind %0d read as the wrong width", tone, tag.ppdu, tag.kind));
      for (int a = 0; a < N_ANT; a++) begin
        cs16_t got;
        got = train.valid ? train.y[0][a] : ytone.y[a];
        checks++;
        if (got !== bin_word(
                int'(tag.ppdu), int'(tag.kind), int'(tag.dsym), int'(tag.mid), exp_bin0[ptr], a
            ))
          fail($sformatf(
               "data of tone %0d antenna %0d ppdu %0d kind %0d: not bin %0d",
               tone,
               a,
               tag.ppdu,
               tag.kind,
               exp_bin0[ptr]
               ));
        if (train.valid) begin
          checks++;
          if (train.y[1][a] !== bin_word(
                  int'(tag.ppdu), int'(tag.kind), int'(tag.dsym), int'(tag.mid), exp_bin1[ptr], a
              ))
            fail($sformatf(
                 "data of tone %0d antenna %0d ppdu %0d kind %0d: not bin %0d",
                 tone + 1,
                 a,
                 tag.ppdu,
                 tag.kind,
                 exp_bin1[ptr]
                 ));
        end
      end
      // The symbol's bank is still held: its release is at most one cycle old
      while (sym_ptr < n_written && !(PPDU_W'(sym_seq[sym_ptr]) == tag.ppdu
             && sym_kind[sym_ptr] == int'(tag.kind) && sym_dsym[sym_ptr] == int'(tag.dsym)
             && sym_mid[sym_ptr] == int'(tag.mid)))
      sym_ptr++;
      checks++;
      if (sym_ptr >= n_written) fail("read of a symbol that was never written");
      else if (sym_release[sym_ptr] >= 0 && cycle > sym_release[sym_ptr] + 1)
        fail($sformatf(
             "tone %0d of ppdu %0d kind %0d read after its bank was released",
             tone,
             tag.ppdu,
             tag.kind
             ));
      // Each tone after LTF1 needs its own PPDU's verdict, held when the read
      // started and still held when the tone was issued. A trap is a PPDU
      // whose entry last held the verdict of an older PPDU of the same number.
      if (sym_ptr < n_written && tag.kind != KIND_LTF1) begin
        int seq;
        seq = sym_seq[sym_ptr];
        checks++;
        if (verdict_from[seq] < 0 || cycle - verdict_from[seq] < VERDICT_TO_OUT)
          fail($sformatf(
               "tone %0d of PPDU %0d (number %0d) kind %0d read before its own CFO verdict",
               tone,
               seq,
               tag.ppdu,
               tag.kind
               ));
        else if (verdict_until[seq] >= 0 && verdict_until[seq] < cycle - 1)
          fail($sformatf(
               "tone %0d of PPDU %0d kind %0d read after its verdict was cleared",
               tone,
               seq,
               tag.kind
               ));
        if (first == 1 && prev_verdict_seq[seq] >= 0 && prev_verdict_seq[seq] != seq
            && prev_verdict_seq[seq] % N_NUMBERS == seq % N_NUMBERS && trap_seen[seq] == 0) begin
          trap_seen[seq] = 1'b1;
          traps++;
        end
      end
      if (tag.kind == KIND_HDR && !wflag.hdr_done[tag.ppdu[0]])
        fail($sformatf("HDR of ppdu %0d read before the header pass", tag.ppdu));
      if (tag.kind == KIND_DATA && tag.dsym == 0 && first == 1 && !wflag.mimo_done[tag.ppdu[0]])
        fail($sformatf("DATA 0 of ppdu %0d read before the MIMO pass", tag.ppdu));
      // Midamble gate: the count awaited was set at least COUNT_TO_OUT
      // cycles before the first tone, and the count of every midamble
      // before the symbol holds through the read
      if (first == 1 && exp_mid_wait[ptr] > 0 && sym_ptr < n_written) begin
        longint raised;
        raised = mid_raise[sym_seq[sym_ptr]][exp_mid_wait[ptr]];
        checks++;
        gated_reads++;
        if (raised < 0 || cycle - raised < COUNT_TO_OUT)
          fail($sformatf(
               "DATA %0d of PPDU %0d read before its midamble count reached %0d",
               tag.dsym,
               sym_seq[sym_ptr],
               exp_mid_wait[ptr]
               ));
      end
      if (exp_mid_held[ptr] > 0) begin
        checks++;
        if (int'(wflag.mid_done[tag.ppdu[0]]) < exp_mid_held[ptr])
          fail($sformatf(
               "tone %0d of DATA %0d of ppdu %0d read with a midamble count of %0d",
               tone,
               tag.dsym,
               tag.ppdu,
               wflag.mid_done[tag.ppdu[0]]
               ));
      end
      if (watch_active && watch_symbol == sym_ptr && first == 1) begin
        watch_active = 1'b0;
        counts_last++;
      end
      ptr++;
    end
    // The watched symbol is waiting only for its first issue after a pause
    if (rst_n && watch_active) begin
      checks++;
      if (ctx[sym_seq[watch_symbol]%2].aborted) begin
        watch_active = 1'b0;
      end else if (cycle >= watch_from && !pause_d[1]) begin
        fail($sformatf(
             "DATA %0d of PPDU %0d still held %0d cycles after its midamble count",
             sym_dsym[watch_symbol],
             sym_seq[watch_symbol],
             cycle - watch_from + COUNT_TO_OUT
             ));
        watch_active = 1'b0;
      end
    end
  end

  // End and watchdog. Verilator 5.052 leaves the loop at $finish and runs the
  // statements after it, so the flag is set first to skip the watchdog.
  initial begin
    static bit ended = 1'b0;
    for (int c = 0; c < WATCHDOG_CYCLES; c++) begin
      @(posedge clk);
      if (writer_done && credit == 2'b11) begin
        repeat (20) @(posedge clk);
        while (ptr < n_expected && exp_aborted[ptr] != 0) begin
          ptr++;
          skipped++;
        end
        if (ptr != n_expected) fail($sformatf("%0d expected reads never came", n_expected - ptr));
        if (n_released != n_written)
          fail($sformatf("%0d symbols written, %0d released", n_written, n_released));
        if (checks == 0) fail("no checks ran");
        if (credit_waits == 0 || long_stalls == 0) fail("the writer never waited for a release");
        if (traps < N_TRAPS)
          fail($sformatf("%0d of %0d PPDUs read after a wrap of their number", traps, N_TRAPS));
        if (clears_freed == 0 || clears_aborted == 0)
          fail("no verdict was cleared by a free or by an abort");
        if (watch_active) fail("a data symbol was still held after its midamble count at the end");
        if (gated_reads == 0 || counts_last < MIN_COUNTS_LAST || counts_early == 0)
          fail($sformatf(
               "%0d data symbols read after a midamble, %0d held until their count, %0d not",
               gated_reads,
               counts_last,
               counts_early
               ));
        $display(
            "midambles: %0d passes counted, %0d data symbols read after one, %0d held until their count, %0d found their count set",
            mid_passes, gated_reads, counts_last, counts_early);
        $display(
            "verdicts cleared: %0d by a free, %0d by an abort, %0d otherwise; %0d entries freed, %0d PPDUs read after a wrap of their number",
            clears_freed, clears_aborted, clears_other, frees, traps);
        if (errors == 0) begin
          $display(
              "PASS tb_ane_symbuf: %0d reads, %0d symbols released, %0d checks, %0d reads of aborted PPDUs skipped, %0d cycles waiting for a release, %0d long stalls",
              reads_out, n_released, checks, skipped, credit_waits, long_stalls);
        end else begin
          $error("FAIL tb_ane_symbuf: %0d errors in %0d checks", errors, checks);
        end
        ended = 1'b1;
        $finish;
        break;
      end
    end
    if (!ended) begin
      $error("watchdog: no end after %0d cycles (%0d of %0d reads)", WATCHDOG_CYCLES, ptr,
             n_expected);
      $finish;
    end
  end

endmodule
