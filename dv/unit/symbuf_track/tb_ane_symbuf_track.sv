// Symbol buffer testbench for the channel update rules, with a stub refresh loop
module tb_ane_symbuf_track;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned MAX_READS = 200000;
  localparam int unsigned MAX_SYMBOLS = 512;
  localparam int unsigned MAX_SEQ = 64;
  localparam int unsigned HISTORY = 8192;
  localparam int unsigned MAX_RECORDS = 4096;
  localparam int unsigned FREE_DELAY_MAX = 40;
  localparam int unsigned STALL_CYCLES = 3000;
  // A tone issued in cycle c leaves the output register at c + 2
  localparam int unsigned ISSUE_TO_OUT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  fft_out_t fft;
  logic [1:0] bank_release;
  ctx_table_t ctx;
  icfo_t icfo;
  wflag_t wflag;
  logic pause;
  track_cfg_t [1:0] track;
  refresh_ptr_t wptr;
  logic refresh_busy;
  train_t train;
  ytone_t ytone;
  logic [APB_DW-1:0] hold_cycles;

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
      .i_track       (track),
      .i_wptr        (wptr),
      .i_refresh_busy(refresh_busy),
      .o_train       (train),
      .o_ytone       (ytone),
      .o_hold_cycles (hold_cycles)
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

  function automatic longint tone_key(int seq, int dsym, int tone);
    return (longint'(seq) << 32) | (longint'(dsym) << TONE_W) | longint'(tone + 2048);
  endfunction

  // Expected reads
  int exp_seq[MAX_READS], exp_ppdu[MAX_READS], exp_kind[MAX_READS], exp_dsym[MAX_READS];
  int exp_mid[MAX_READS], exp_tone[MAX_READS], exp_bin0[MAX_READS], exp_bin1[MAX_READS];
  int exp_pilot[MAX_READS], exp_pidx[MAX_READS], exp_first[MAX_READS], exp_last[MAX_READS];
  int exp_aborted[MAX_READS], exp_track[MAX_READS], exp_hold[MAX_READS];
  // Rows of an update-on data pass, after the pilot phase of their symbol
  bit exp_pass[MAX_READS];
  int n_expected = 0;
  int ptr = 0;

  // Per PPDU: CFO shift, n_mid, update settings of the stub loop
  int shift_of[MAX_SEQ], n_mid_of[MAX_SEQ], latency_of[MAX_SEQ], skip_records_of[MAX_SEQ];
  int calm_of[MAX_SEQ];
  int ltf1_seq_of[2 ** PPDU_W];
  // Per symbol key: an update is made from it, and it carries the long stall
  bit update_of[longint];
  bit stall_of[longint];
  bit stalled_seq[MAX_SEQ];

  int checks = 0;
  int errors = 0;
  int reads_out = 0;
  int skipped = 0;
  bit writer_done = 1'b0;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Cycle count and the free-running slot parity, 0 in the first cycle out of reset
  longint cycle = 0;
  longint reset_end = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && reset_end < 0) reset_end <= cycle;
  end

  function automatic int slot_parity(longint c);
    return int'((c - reset_end) & 1);
  endfunction

  // Input and counter history, as sampled at each clock edge
  bit pause_at[HISTORY];
  bit busy_at[HISTORY];
  logic [APB_DW-1:0] count_at[HISTORY];

  always @(posedge clk) begin
    if (rst_n && ($isunknown(
            hold_cycles
        ) || $isunknown(
            train.valid
        ) || $isunknown(
            ytone.valid
        ) || (ytone.valid && $isunknown(
            {ytone.tone, ytone.tag, ytone.pilot, ytone.pidx}
        )) || (train.valid && $isunknown(
            {train.tone, train.tag}
        ))))
      fail("unknown value on an output");
    pause_at[cycle%HISTORY] = pause;
    busy_at[cycle%HISTORY]  = refresh_busy;
    count_at[cycle%HISTORY] = hold_cycles;
  end

  // The hold serves only an update-on read, so it is never armed while the
  // update is off, from reset on. Neither flag has a port, so both are read
  // inside the reader.
  always @(posedge clk) begin
    if (rst_n && u_dut.track_on_r !== 1'b1) begin
      if (u_dut.hold_on_r !== 1'b0)
        fail($sformatf("cycle %0d: hold armed with the update off", cycle));
      checks++;
    end
  end

  // Feeder credits
  logic [1:0] credit = 2'b11;
  logic [1:0] take = 2'b00;

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n) credit[b] <= 1'b1;
      else if (bank_release[b]) credit[b] <= 1'b1;
      else if (take[b]) credit[b] <= 1'b0;
    end
  end

  // Symbols by write order
  int n_written = 0;
  int sym_seq[MAX_SYMBOLS];
  longint sym_full[MAX_SYMBOLS];
  int n_released = 0;

  int entry_seq[2] = '{-1, -1};
  bit entry_final[2];
  int entry_held[2];
  int free_wait[2];

  task automatic tick();
    @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      if (ctx[e].valid && entry_final[e] && entry_held[e] == 0) begin
        if (free_wait[e] == 0) begin
          ctx[e].valid <= 1'b0;
          entry_final[e] = 1'b0;
        end else begin
          free_wait[e]--;
        end
      end
    end
  endtask

  // Writer. A paced PPDU starts a symbol no sooner than 4 N cycles after
  // the one before, so its reads never run back to back.
  longint calm_until_seq = -1;

  initial begin
    string dir;
    int fd;
    int seq, ppdu, kind, dsym, mid, last, bw, shift, abort_here, final_symbol, period, n_mid;
    int enable, latency, skip_records, paced, stall, calm, update;
    int pairs, bits, gap;
    longint symbol_start;
    logic   wr_bank;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    fd = $fopen({dir, "/track_expected.txt"}, "r");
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
        exp_track[n_expected],
        exp_hold[n_expected]
    ) == 15)
    n_expected++;
    if (n_expected == 0 || n_expected == MAX_READS)
      $fatal(1, "%0d expected reads, of at most %0d", n_expected, MAX_READS - 1);
    $fclose(fd);
    for (int r = 0; r < n_expected; r++) begin
      exp_pass[r] = exp_track[r] != 0 && exp_first[r] == 0 && (exp_pilot[r] == 0 || exp_pass[r-1]);
    end
    fd = $fopen({dir, "/track_symbols.txt"}, "r");
    wr_bank = 1'b0;
    fft = '0;
    ctx = '0;
    track = '0;
    carrier = '0;
    carrier.ant_mask = 4'hf;
    symbol_start = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    tick();
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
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
        enable,
        latency,
        skip_records,
        paced,
        stall,
        calm,
        update
    ) == 19) begin
      if (seq >= MAX_SEQ || n_written >= MAX_SYMBOLS) $fatal(1, "PPDU %0d: tables too small", seq);
      shift_of[seq] = shift;
      n_mid_of[seq] = n_mid;
      latency_of[seq] = latency;
      skip_records_of[seq] = skip_records;
      calm_of[seq] = calm;
      update_of[tone_key(seq, dsym, 0)] = update[0];
      if (kind == KIND_DATA) stall_of[tone_key(seq, dsym, 0)] = stall[0];
      if (stall != 0) stalled_seq[seq] = 1'b1;
      if (calm != 0) calm_until_seq = seq;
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
        // Latched per PPDU when it takes its entry
        track[seq%2].enable <= enable[0];
        track[seq%2].mu <= 4'd4;
        entry_seq[seq%2]  = seq;
        ltf1_seq_of[ppdu] = seq;
      end
      while (!credit[wr_bank] || (paced != 0 && cycle < symbol_start + 4 * longint'(fft_size(
          bw_e'(bw)
      )))) begin
        fft.valid <= 1'b0;
        take <= 2'b00;
        tick();
      end
      symbol_start = cycle;
      sym_seq[n_written] = seq;
      sym_full[n_written] = -1;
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

  always @(posedge clk) begin
    if (rst_n && bank_release != 2'b00) begin
      if (n_released >= n_written) begin
        fail("release of a bank that holds no symbol");
      end else begin
        entry_held[sym_seq[n_released]%2]--;
        n_released++;
      end
    end
  end

  // Estimator and weight-store models, as in the main testbench but quicker
  int icfo_timer  [2] = '{-1, -1};
  int icfo_due_seq[2];
  int hdr_timer = -1, mimo_timer = -1;
  int hdr_ppdu, mimo_ppdu;
  int mid_timer[2] = '{-1, -1};
  bit entry_was_valid[2];
  logic [PPDU_W-1:0] entry_was_ppdu[2];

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
      if (train.valid && train.first && train.tag.kind == KIND_MID
          && int'(train.tag.mid) == n_mid_of[entry_seq[train.tag.ppdu[0]]] - 1) begin
        wflag.mimo_done[train.tag.ppdu[0]] <= 1'b0;
        mid_timer[train.tag.ppdu[0]] = $urandom_range(250, 600);
      end
      for (int e = 0; e < 2; e++) begin
        if (ctx[e].valid && (!entry_was_valid[e] || entry_was_ppdu[e] != ctx[e].ppdu)) begin
          wflag.hdr_done[e]  <= 1'b0;
          wflag.mimo_done[e] <= 1'b0;
          wflag.mid_done[e]  <= '0;
          mid_timer[e] = -1;
        end else if (mid_timer[e] == 0) begin
          if (ctx[e].valid && !ctx[e].aborted) wflag.mid_done[e] <= wflag.mid_done[e] + 1'b1;
          mid_timer[e] = -1;
        end else if (mid_timer[e] > 0) begin
          mid_timer[e]--;
        end
        entry_was_valid[e] = ctx[e].valid;
        entry_was_ppdu[e]  = ctx[e].ppdu;
      end
    end
  end

  // Stub refresh loop. Each data-pass tone of an update-on symbol enters at
  // the output and moves the pointer L cycles after its issue; symbols with
  // no update send no record unless the PPDU's records carry skip instead.
  // busy covers the tones from the cycle after they leave the output up to
  // their record. vis_at holds the first cycle in which the pointer shows a
  // tone's refresh.
  int rec_seq[MAX_RECORDS], rec_dsym[MAX_RECORDS], rec_tone[MAX_RECORDS];
  longint rec_due[MAX_RECORDS];
  int rec_head = 0, rec_tail = 0;
  longint vis_at[longint];
  bit in_data_pass = 1'b0;
  int records = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wptr <= '0;
      refresh_busy <= 1'b0;
    end else begin
      if (ytone.valid && ytone.first) in_data_pass = 1'b0;
      if (ytone.valid && !ytone.pilot) in_data_pass = 1'b1;
      if (ytone.valid && ytone.tag.kind == KIND_DATA && in_data_pass) begin
        int seq;
        seq = entry_seq[ytone.tag.ppdu[0]];
        if (track[ytone.tag.ppdu[0]].enable && (update_of[tone_key(
                seq, int'(ytone.tag.dsym), 0
            )] || skip_records_of[seq] != 0)) begin
          rec_seq[rec_tail%MAX_RECORDS]  = seq;
          rec_dsym[rec_tail%MAX_RECORDS] = int'(ytone.tag.dsym);
          rec_tone[rec_tail%MAX_RECORDS] = int'(ytone.tone);
          rec_due[rec_tail%MAX_RECORDS]  = cycle - ISSUE_TO_OUT + longint'(latency_of[seq]);
          rec_tail++;
        end
      end
      if (rec_head != rec_tail && rec_due[rec_head%MAX_RECORDS] <= cycle) begin
        if (rec_due[rec_head%MAX_RECORDS] != cycle) fail("stub refresh loop fell behind");
        wptr.valid <= 1'b1;
        wptr.ppdu  <= PPDU_W'(rec_seq[rec_head%MAX_RECORDS]);
        wptr.dsym  <= DSYM_W'(rec_dsym[rec_head%MAX_RECORDS]);
        wptr.tone  <= TONE_W'(rec_tone[rec_head%MAX_RECORDS]);
        vis_at[tone_key(
          rec_seq[rec_head%MAX_RECORDS],
          rec_dsym[rec_head%MAX_RECORDS],
          rec_tone[rec_head%MAX_RECORDS]
        )] = cycle + 1;
        rec_head++;
        records++;
      end
      refresh_busy <= rec_head != rec_tail;
    end
  end

  // Framer back-pressure: a light random pause, a long stall at the first
  // tone of each stall symbol, and none from the abort up to the first read
  // of the PPDU that follows it
  int stall = 0;
  bit calm = 1'b0;
  int long_stalls = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pause <= 1'b0;
    end else begin
      if (ctx[0].aborted || ctx[1].aborted) calm = 1'b1;
      if (train.valid && train.first && entry_seq[train.tag.ppdu[0]] == int'(calm_until_seq))
        calm = 1'b0;
      if (ytone.valid && ytone.first && ytone.tag.kind == KIND_DATA && stall_of.exists(
              tone_key(entry_seq[ytone.tag.ppdu[0]], int'(ytone.tag.dsym), 0)
          ) && stall_of[tone_key(
              entry_seq[ytone.tag.ppdu[0]], int'(ytone.tag.dsym), 0
          )]) begin
        stall = STALL_CYCLES;
        long_stalls++;
      end
      if (stall > 0) begin
        stall--;
        pause <= 1'b1;
      end else if (calm) begin
        pause <= 1'b0;
      end else if (!pause) begin
        pause <= $urandom_range(0, 99) < 2;
      end else begin
        pause <= $urandom_range(0, 99) >= 20;
      end
    end
  end

  // Rule model. A tone may issue in cycle c when its slot parity matches
  // (update on), no pause is sampled, and (held symbols) the pointer showed
  // its refresh from the symbol before by cycle c - 1. Inside a read every
  // tone after the first must issue in the first such cycle, and the hold
  // counter must grow by the cycles in which only the refresh was missing
  // besides the slot.
  function automatic bit refreshed(int row, longint c);
    longint key;
    if (exp_hold[row] == 0) return 1'b1;
    key = tone_key(exp_seq[row], exp_dsym[row] - 1, exp_tone[row]);
    return vis_at.exists(key) && vis_at[key] <= c - 1;
  endfunction

  function automatic bit may_issue(int row, longint c);
    if (pause_at[c%HISTORY]) return 1'b0;
    if (exp_track[row] != 0 && slot_parity(c) != (exp_tone[row] & 1)) return 1'b0;
    return refreshed(row, c);
  endfunction

  bit in_read = 1'b0;
  bit recount = 1'b1;
  longint last_issue = -1;
  longint model_held = 0;
  longint slot_waits = 0;
  longint hold_waits = 0;
  longint last_pass_issue = -100;
  int held_tones = 0;
  int train_checked = 0;
  int train_unchecked = 0;
  int follower_waited = 0;
  int per_seq_held[MAX_SEQ];
  int per_seq_symbols[MAX_SEQ];
  longint read_began;
  longint read_cycles_max = 0;

  always @(posedge clk) begin
    if (rst_n && cycle >= ISSUE_TO_OUT + 1 && reset_end >= 0) begin
      longint c;
      c = cycle - ISSUE_TO_OUT;
      if (train.valid || ytone.valid) begin
        tag_t tag;
        int tone, first, last, pilot, pidx;
        bit matched;
        reads_out++;
        checks++;
        if (train.valid && ytone.valid) fail("both outputs valid in one cycle");
        tag = train.valid ? train.tag : ytone.tag;
        tone = train.valid ? int'(train.tone) : int'(ytone.tone);
        first = train.valid ? int'(train.first) : int'(ytone.first);
        last = train.valid ? int'(train.last) : int'(ytone.last);
        pilot = train.valid ? 0 : int'(ytone.pilot);
        pidx = train.valid ? 0 : int'(ytone.pidx);
        matched = 1'b0;
        while (!matched && ptr < n_expected) begin
          if (int'(tag.ppdu) == exp_ppdu[ptr] && int'(tag.kind) == exp_kind[ptr]
              && int'(tag.dsym) == exp_dsym[ptr] && int'(tag.mid) == exp_mid[ptr]
              && tone == exp_tone[ptr]) begin
            matched = 1'b1;
          end else if (exp_aborted[ptr] != 0) begin
            recount = 1'b1;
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
               "tone %0d of ppdu %0d kind %0d dsym %0d out of order (expected tone %0d of ppdu %0d kind %0d dsym %0d)",
               tone,
               tag.ppdu,
               tag.kind,
               tag.dsym,
               exp_tone[ptr],
               exp_ppdu[ptr],
               exp_kind[ptr],
               exp_dsym[ptr]
               ));
          $finish;
        end
        if (first !== exp_first[ptr] || last !== exp_last[ptr] || pilot !== exp_pilot[ptr]
            || pidx !== exp_pidx[ptr])
          fail($sformatf(
               "flags of tone %0d ppdu %0d kind %0d dsym %0d: first %0d last %0d pilot %0d pidx %0d",
               tone,
               tag.ppdu,
               tag.kind,
               tag.dsym,
               first,
               last,
               pilot,
               pidx
               ));
        if (train.valid === (exp_bin1[ptr] < 0))
          fail($sformatf("tone %0d of ppdu %0d read as the wrong width", tone, tag.ppdu));
        for (int a = 0; a < N_ANT; a++) begin
          cs16_t got;
          got = train.valid ? train.y[0][a] : ytone.y[a];
          checks++;
          if (got !== bin_word(
                  int'(tag.ppdu), int'(tag.kind), int'(tag.dsym), int'(tag.mid), exp_bin0[ptr], a
              ))
            fail($sformatf(
                 "data of tone %0d antenna %0d ppdu %0d: not bin %0d",
                 tone,
                 a,
                 tag.ppdu,
                 exp_bin0[ptr]
                 ));
        end

        // Slot, hold and pause rules at the issue cycle
        checks++;
        if (!may_issue(ptr, c))
          fail($sformatf(
               "tone %0d of ppdu %0d kind %0d dsym %0d issued in cycle %0d against the rules (pause %0d, slot %0d, refreshed %0d)",
               tone,
               tag.ppdu,
               tag.kind,
               tag.dsym,
               c,
               pause_at[c%HISTORY],
               slot_parity(
                   c
               ),
               refreshed(
                   ptr, c
               )
               ));

        // Hold counter: exact inside a read, at most the model's count
        // across a read boundary, where the wait before the start is not counted
        if (last_issue >= 0 && !recount) begin
          longint grown;
          grown = longint'(count_at[(c+1)%HISTORY] - count_at[(last_issue+1)%HISTORY]);
          checks++;
          if (first == 0 ? grown !== model_held : grown > model_held)
            fail($sformatf(
                 "hold counter grew by %0d up to tone %0d of ppdu %0d dsym %0d, model %0d",
                 grown,
                 tone,
                 tag.ppdu,
                 tag.dsym,
                 model_held
                 ));
        end
        if (first == 1) begin
          read_began = c;
        end
        if (model_held > 0 && first == 0) held_tones++;
        if (first == 0) per_seq_held[exp_seq[ptr]] += int'(model_held);
        if (last == 1 && exp_kind[ptr] == KIND_DATA && exp_track[ptr] != 0) begin
          per_seq_symbols[exp_seq[ptr]]++;
          if (c - read_began > read_cycles_max) read_cycles_max = c - read_began;
        end

        // Training-start rule. With no pause in the cycle before the first
        // pair, that cycle was the start, and no refresh tone may have been
        // in flight then: none issued in the two cycles before it, and the
        // stub not busy.
        if (train.valid && first == 1) begin
          longint start;
          start = c - 1;
          if (!pause_at[start%HISTORY]) begin
            checks++;
            train_checked++;
            if (busy_at[start%HISTORY] || last_pass_issue >= start - 2)
              fail($sformatf(
                   "training read of ppdu %0d kind %0d began in cycle %0d with a refresh in flight",
                   tag.ppdu,
                   tag.kind,
                   start
                   ));
            // The PPDU after the abort waits for the loop to drain and
            // starts in the first cycle after it
            if (calm_of[exp_seq[ptr]] != 0 && tag.kind == KIND_LTF1) begin
              checks++;
              if (busy_at[(start-1)%HISTORY] || last_pass_issue >= start - 3) follower_waited++;
              else
                fail($sformatf(
                     "the PPDU after the abort did not wait for the refresh loop (start %0d, last data-pass issue %0d, busy %0d)",
                     start,
                     last_pass_issue,
                     busy_at[(start-1)%HISTORY]
                     ));
            end
          end else begin
            train_unchecked++;
          end
        end
        if (exp_pass[ptr]) last_pass_issue = c;
        in_read = last == 0;
        recount = 1'b0;
        last_issue = c;
        model_held = 0;
        ptr++;
      end else if (in_read && ptr < n_expected && exp_first[ptr] == 0) begin
        // No tone in cycle c: the next one must not have been free to go
        if (ctx[exp_ppdu[ptr]%2].aborted || exp_aborted[ptr] != 0
            && ctx[exp_ppdu[ptr]%2].ppdu != PPDU_W'(exp_ppdu[ptr])) begin
          in_read = 1'b0;
          recount = 1'b1;
        end else begin
          checks++;
          if (may_issue(ptr, c))
            fail($sformatf(
                 "bubble in cycle %0d before tone %0d of ppdu %0d kind %0d dsym %0d",
                 c,
                 exp_tone[ptr],
                 exp_ppdu[ptr],
                 exp_kind[ptr],
                 exp_dsym[ptr]
                 ));
          if (!pause_at[c%HISTORY] && !refreshed(ptr, c)) begin
            model_held++;
            hold_waits++;
          end else if (!pause_at[c%HISTORY]) begin
            slot_waits++;
          end
        end
      end else if (ptr < n_expected && exp_first[ptr] == 1) begin
        // Before a read starts: the counter may count only held cycles
        if (!pause_at[c%HISTORY] && !refreshed(ptr, c)) model_held++;
      end
    end
  end

  initial begin
    static bit ended = 1'b0;
    for (int c = 0; c < WATCHDOG_CYCLES; c++) begin
      @(posedge clk);
      if (writer_done && credit == 2'b11 && rec_head == rec_tail) begin
        repeat (20) @(posedge clk);
        while (ptr < n_expected && exp_aborted[ptr] != 0) begin
          ptr++;
          skipped++;
        end
        if (ptr != n_expected) fail($sformatf("%0d expected reads never came", n_expected - ptr));
        if (n_released != n_written)
          fail($sformatf("%0d symbols written, %0d released", n_written, n_released));
        if (checks == 0) fail("no checks ran");
        if (hold_cycles == 0 || hold_waits == 0 || held_tones == 0) fail("the hold never acted");
        if (slot_waits == 0) fail("no tone ever waited for its slot");
        if (follower_waited == 0) fail("the PPDU after the abort never waited for the loop");
        if (train_checked == 0) fail("no training start was checked");
        if (long_stalls == 0) fail("no long stall");
        for (int s = 0; s < MAX_SEQ; s++) begin
          if (stalled_seq[s] && per_seq_held[s] == 0)
            fail($sformatf("PPDU %0d: no hold in the back-to-back reads after its stall", s));
          if (per_seq_symbols[s] > 0)
            $display(
                "PPDU %0d: %0d update-on data symbols, %0d cycles held",
                s,
                per_seq_symbols[s],
                per_seq_held[s]
            );
        end
        $display(
            "hold counter %0d, %0d held cycles and %0d slot waits in the model, %0d tones held, %0d records, longest update-on data read %0d cycles",
            hold_cycles, hold_waits, slot_waits, held_tones, records, read_cycles_max);
        $display(
            "training starts: %0d checked, %0d behind a pause, the PPDU after the abort waited %0d time(s)",
            train_checked, train_unchecked, follower_waited);
        if (errors == 0) begin
          $display(
              "PASS tb_ane_symbuf_track: %0d reads, %0d symbols released, %0d checks, %0d reads of aborted PPDUs skipped",
              reads_out, n_released, checks, skipped);
        end else begin
          $error("FAIL tb_ane_symbuf_track: %0d errors in %0d checks", errors, checks);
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
