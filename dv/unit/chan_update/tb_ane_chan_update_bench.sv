// One channel updater and its schedule: bins, tracker tones and settings, an
// H store of HSTORE_RD_LAT, refresh records checked against the model
module tb_ane_chan_update_bench #(
    parameter int unsigned Y_DELAY = 258,
    parameter string NAME = "delay_258"
) (
    output logic o_done,
    output int   o_errors
);
  import ane_pkg::*;
  import ane_mmse_pkg::*;
  import ane_track_pkg::*;

  // Figures of the specification's timing table
  localparam int unsigned SPEC_Y_DELAY = 258;
  localparam int unsigned READ_LAT = 14;
  localparam int unsigned RECORD_LAT = 26;
  localparam int unsigned WRITE_BACK_LAT = 1;
  localparam int unsigned LOOP_LAT = 13;
  localparam int unsigned RESET_CYCLES = 12;
  localparam int unsigned WATCHDOG_MARGIN = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  carrier_t carrier;
  ctx_table_t ctx;
  track_table_t track;
  hrec_t hrec;
  ytone_t ytone;
  upd_tone_t upd;
  hrd_t hrd;
  hwords_t hwords;
  href_t href;
  refresh_ptr_t wptr;
  logic skip_pulse;
  logic busy;

  always #1 clk = ~clk;

  // The updater checks its bin delay against the refresh loop's, which the
  // shortest and longest delays here are not
  ane_chan_update #(
      .Y_DELAY         (Y_DELAY),
      .LOOP_DELAY_CHECK(Y_DELAY == TRACK_Y_DELAY)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_carrier(carrier),
      .i_ctx   (ctx),
      .i_track (track),
      .i_hrec  (hrec),
      .i_ytone (ytone),
      .i_upd   (upd),
      .o_hrd   (hrd),
      .i_hwords(hwords),
      .o_href  (href),
      .o_wptr  (wptr),
      .o_skip  (skip_pulse),
      .o_busy  (busy)
  );

  // Expected refresh record of one taken tone. A tone caught by a reset in
  // flight is read but leaves no record, and counts as busy until the reset.
  typedef struct {
    int cycle;
    int record;
    int leaves;
    int skip;
    int gate;
    int ppdu;
    int dsym;
    int n_ss_m1;
    int tone;
    int s2_man;
    int s2_exp;
    int h[N_ANT][N_SS_MAX][2];
    int bound[N_ANT][N_SS_MAX];
  } expect_t;

  expect_t expected[$];
  hmat_t store[N_LANES][HALF_DEPTH];
  hwords_t words_at[int];

  int errors = 0;
  int checks = 0;
  int records = 0;
  int reads = 0;
  int gate_pulses = 0;
  int worst = 0;
  int end_cycle = 0;
  int cycle = 0;
  bit pointer_set = 1'b0;
  refresh_ptr_t pointer_exp;
  int write_half = -1;
  int reset_at = -1;
  int reset_len = 0;

  int ytone_fd, upd_fd, event_fd, expect_fd;
  int ytone_next = -1, upd_next = -1, event_next = -1;

  task automatic fail(string msg);
    if (errors < 40) $error("%s cycle %0d: %s", NAME, cycle, msg);
    errors++;
  endtask

  function automatic int word_of(int tone);
    int count;
    count = (tone < 0) ? tone + 961 : tone + 958;
    return count >>> 1;
  endfunction

  // Vector files
  task automatic open_files();
    string dir;
    int fd, file_delay;
    if (!$value$plusargs("VEC_DIR=%s", dir)) $fatal(1, "VEC_DIR not given");
    dir = {dir, "/", NAME};
    ytone_fd = $fopen({dir, "/ytone.txt"}, "r");
    upd_fd = $fopen({dir, "/upd.txt"}, "r");
    event_fd = $fopen({dir, "/events.txt"}, "r");
    expect_fd = $fopen({dir, "/expected.txt"}, "r");
    fd = $fopen({dir, "/end.txt"}, "r");
    if (ytone_fd == 0 || upd_fd == 0 || event_fd == 0 || expect_fd == 0 || fd == 0)
      $fatal(1, "vectors missing in %s", dir);
    if ($fscanf(fd, "%d %d", end_cycle, file_delay) != 2) $fatal(1, "end.txt unreadable");
    if (file_delay != Y_DELAY) $fatal(1, "vectors made for a bin delay of %0d", file_delay);
    if ($fscanf(ytone_fd, "%d", ytone_next) != 1) ytone_next = -1;
    if ($fscanf(upd_fd, "%d", upd_next) != 1) upd_next = -1;
    if ($fscanf(event_fd, "%d", event_next) != 1) event_next = -1;
  endtask

  task automatic read_expected();
    expect_t e;
    while ($fscanf(
        expect_fd,
        "%d %d %d %d %d %d %d %d %d %d %d",
        e.cycle,
        e.record,
        e.leaves,
        e.skip,
        e.gate,
        e.ppdu,
        e.dsym,
        e.n_ss_m1,
        e.tone,
        e.s2_man,
        e.s2_exp
    ) == 11) begin
      for (int r = 0; r < N_ANT; r++)
      for (int s = 0; s < N_SS_MAX; s++)
      void'($fscanf(expect_fd, "%d %d", e.h[r][s][0], e.h[r][s][1]));
      for (int r = 0; r < N_ANT; r++)
      for (int s = 0; s < N_SS_MAX; s++) void'($fscanf(expect_fd, "%d", e.bound[r][s]));
      expected.push_back(e);
    end
  endtask

  // Inputs of one cycle
  task automatic drive_cycle(int now);
    ytone_t y_next;
    upd_tone_t u_next;
    hrec_t h_next;
    int pilot, pidx, tone, first, last, ppdu, kind, dsym, tag_last, offset, re, im, man, exponent;
    int phase, entry, value, aborted, n_ss_m1, modulation, mid, enable, mu, bw, mask, pass;
    string what;

    h_next = '0;
    if (reset_at >= 0 && now == reset_at + reset_len) rst_n <= 1'b1;
    while (event_next == now) begin
      void'($fscanf(event_fd, "%s", what));
      if (what == "reset") begin
        void'($fscanf(event_fd, "%d", reset_len));
        reset_at = now;
        rst_n <= 1'b0;
      end else if (what == "carrier") begin
        void'($fscanf(event_fd, "%d %d", bw, mask));
        carrier.bw <= bw_e'(bw);
        carrier.ant_mask <= N_ANT'(mask);
      end else if (what == "ctx") begin
        void'($fscanf(
            event_fd, "%d %d %d %d %d %d %d", entry, value, ppdu, aborted, n_ss_m1, modulation, mid
        ));
        ctx[entry].valid <= value[0];
        ctx[entry].ppdu <= PPDU_W'(ppdu);
        ctx[entry].aborted <= aborted[0];
        ctx[entry].hdr_ok <= 1'b1;
        ctx[entry].hdr.n_ss_m1 <= 2'(n_ss_m1);
        ctx[entry].hdr.modulation <= mod_e'(modulation);
        ctx[entry].hdr.mid_period <= mid_period_e'(mid);
      end else if (what == "track") begin
        void'($fscanf(event_fd, "%d %d %d", entry, enable, mu));
        track[entry].enable <= enable[0];
        track[entry].mu <= 4'(mu);
      end else if (what == "hrec") begin
        void'($fscanf(event_fd, "%d %d %d %d", ppdu, pass, man, exponent));
        h_next.valid = 1'b1;
        h_next.pass = pass_e'(pass);
        h_next.ppdu = PPDU_W'(ppdu);
        h_next.n_ss_m1 = 2'd3;
        h_next.sigma2.man = MAN_W'(man);
        h_next.sigma2.exp = EXP_W'(exponent);
      end else begin
        $fatal(1, "unknown event %s", what);
      end
      if ($fscanf(event_fd, "%d", event_next) != 1) event_next = -1;
    end
    hrec <= h_next;

    y_next = '0;
    if (ytone_next == now) begin
      void'($fscanf(
          ytone_fd,
          "%d %d %d %d %d %d %d %d %d %d",
          pilot,
          pidx,
          tone,
          first,
          last,
          ppdu,
          kind,
          dsym,
          tag_last,
          offset
      ));
      y_next.valid = 1'b1;
      y_next.pilot = pilot[0];
      y_next.pidx = PILOT_IDX_W'(pidx);
      y_next.tone = TONE_W'(tone);
      y_next.first = first[0];
      y_next.last = last[0];
      y_next.tag.ppdu = PPDU_W'(ppdu);
      y_next.tag.kind = kind_e'(kind);
      y_next.tag.dsym = DSYM_W'(dsym);
      y_next.tag.last = tag_last[0];
      y_next.tag.offset = OFFSET_W'(offset);
      for (int r = 0; r < N_ANT; r++) begin
        void'($fscanf(ytone_fd, "%d %d", re, im));
        y_next.y[r].re = SIG_W'(re);
        y_next.y[r].im = SIG_W'(im);
      end
      if ($fscanf(ytone_fd, "%d", ytone_next) != 1) ytone_next = -1;
      else if (ytone_next <= now) $fatal(1, "bin schedule out of order");
    end
    ytone <= y_next;

    u_next = '0;
    if (upd_next == now) begin
      hmat_t h_word;
      void'($fscanf(
          upd_fd,
          "%d %d %d %d %d %d %d %d %d %d",
          first,
          last,
          pilot,
          pidx,
          tone,
          ppdu,
          kind,
          dsym,
          tag_last,
          offset
      ));
      u_next.valid = 1'b1;
      u_next.first = first[0];
      u_next.last = last[0];
      u_next.pilot = pilot[0];
      u_next.pidx = PILOT_IDX_W'(pidx);
      u_next.tone = TONE_W'(tone);
      u_next.tag.ppdu = PPDU_W'(ppdu);
      u_next.tag.kind = kind_e'(kind);
      u_next.tag.dsym = DSYM_W'(dsym);
      u_next.tag.last = tag_last[0];
      u_next.tag.offset = OFFSET_W'(offset);
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(upd_fd, "%d %d", re, im));
        u_next.x[s].re = SIG_W'(re);
        u_next.x[s].im = SIG_W'(im);
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(upd_fd, "%d %d", man, exponent));
        u_next.sinr[s].man = MAN_W'(man);
        u_next.sinr[s].exp = EXP_W'(exponent);
      end
      void'($fscanf(upd_fd, "%d", phase));
      u_next.phase = ANGLE_W'(phase);

      // The store holds the tone's H of this symbol from now on
      for (int r = 0; r < N_ANT; r++)
      for (int s = 0; s < N_SS_MAX; s++) begin
        void'($fscanf(upd_fd, "%d %d", re, im));
        h_word[r][s].re = SIG_W'(re);
        h_word[r][s].im = SIG_W'(im);
      end
      store[tone&1][word_of(tone)] = h_word;
      if ($fscanf(upd_fd, "%d", upd_next) != 1) upd_next = -1;
      else if (upd_next <= now) $fatal(1, "tone schedule out of order");
    end
    upd <= u_next;

    hwords <= words_at.exists(now) ? words_at[now] : '0;
    if (words_at.exists(now)) words_at.delete(now);
  endtask

  // Outputs of one cycle
  task automatic check_cycle(int now);
    int parity;
    bit in_flight, recent;

    if ($isunknown({href.valid, hrd.valid, skip_pulse, busy, wptr.valid}))
      fail("unknown value on a valid, the skip pulse or busy");

    // Tones lost in a reset leave the queue once it has taken effect
    while (expected.size() != 0 && expected[0].record == 0 && expected[0].leaves < now)
      void'(expected.pop_front());
    if (reset_at >= 0 && now > reset_at && now <= reset_at + reset_len) begin
      checks++;
      pointer_set = 1'b0;
      if (href.valid !== 1'b0 || hrd.valid !== '0 || busy !== 1'b0 || skip_pulse !== 1'b0
          || wptr.valid !== 1'b0)
        fail("an output is valid or busy in reset");
    end

    // H store reads
    if (hrd.valid !== '0) begin
      hwords_t word;
      reads++;
      word = '0;
      word.valid = hrd.valid;
      for (int half = 0; half < N_LANES; half++) begin
        if (hrd.valid[half] === 1'b1 && int'(hrd.word) < HALF_DEPTH)
          word.h[half] = store[half][hrd.word];
        if (hrd.valid[half] === 1'b1 && write_half == half)
          fail($sformatf("read of half %0d in the cycle its write-back lands", half));
      end
      words_at[now+HSTORE_RD_LAT] = word;
    end
    write_half = -1;

    // Reads due now, from the tones taken READ_LAT cycles ago
    begin
      int due_tone;
      bit due = 1'b0;
      foreach (expected[i]) begin
        if (expected[i].cycle + READ_LAT == now) begin
          due = 1'b1;
          due_tone = expected[i].tone;
        end
        if (expected[i].cycle + READ_LAT > now) break;
      end
      checks++;
      if (due) begin
        if (hrd.valid !== N_LANES'(1 << (due_tone & 1)) || hrd.word !== HALF_AW'(word_of(due_tone)))
          fail($sformatf(
               "tone %0d: read valid %b word %0d, expected half %0d word %0d",
               due_tone,
               hrd.valid,
               hrd.word,
               due_tone & 1,
               word_of(
                   due_tone
               )
               ));
      end else if (hrd.valid !== '0) begin
        fail($sformatf("read of word %0d with no tone due", hrd.word));
      end
    end

    // Busy: high while a taken tone is strictly between its input and its
    // record, low when none was taken within the record latency
    in_flight = 1'b0;
    recent = 1'b0;
    foreach (expected[i]) begin
      if (expected[i].cycle > now) break;
      if (now > expected[i].cycle && now < expected[i].leaves) in_flight = 1'b1;
      if (now >= expected[i].cycle && now <= expected[i].leaves) recent = 1'b1;
    end
    checks++;
    if (in_flight && busy !== 1'b1) fail("busy low with a tone in flight");
    if (!recent && busy !== 1'b0) fail("busy high with no tone in flight");

    // Refresh records
    if (href.valid === 1'b1) begin
      records++;
      if (expected.size() == 0) begin
        fail($sformatf("record of tone %0d with none expected", href.tone));
      end else begin
        expect_t e;
        e = expected.pop_front();
        if (e.record == 0) fail($sformatf("record of tone %0d, lost in a reset", e.tone));
        checks++;
        if (now != e.cycle + RECORD_LAT)
          fail($sformatf(
               "tone %0d: record %0d cycles after the tone, expected %0d",
               e.tone,
               now - e.cycle,
               RECORD_LAT
               ));
        if (href.skip !== e.skip[0] || href.ppdu !== PPDU_W'(e.ppdu) || href.dsym !== DSYM_W'(e.dsym)
            || href.n_ss_m1 !== 2'(e.n_ss_m1) || href.tone !== TONE_W'(e.tone)
            || href.sigma2.man !== MAN_W'(e.s2_man) || href.sigma2.exp !== EXP_W'(e.s2_exp))
          fail($sformatf(
               "record: skip %0b ppdu %0d dsym %0d n_ss_m1 %0d tone %0d sigma2 %0d,%0d; expected %0d %0d %0d %0d %0d %0d,%0d",
               href.skip,
               href.ppdu,
               href.dsym,
               href.n_ss_m1,
               $signed(
                   href.tone
               ),
               href.sigma2.man,
               $signed(
                   href.sigma2.exp
               ),
               e.skip,
               e.ppdu,
               e.dsym,
               e.n_ss_m1,
               e.tone,
               e.s2_man,
               e.s2_exp
               ));
        checks++;
        if (skip_pulse !== e.gate[0])
          fail($sformatf(
               "ppdu %0d dsym %0d tone %0d: skip pulse %b, expected %0d",
               e.ppdu,
               e.dsym,
               e.tone,
               skip_pulse,
               e.gate
               ));
        gate_pulses += int'(skip_pulse === 1'b1);
        for (int r = 0; r < N_ANT; r++)
        for (int s = 0; s < N_SS_MAX; s++) begin
          int got[2];
          got[0] = int'($signed(href.h[r][s].re));
          got[1] = int'($signed(href.h[r][s].im));
          for (int axis = 0; axis < 2; axis++) begin
            int diff;
            diff = got[axis] - e.h[r][s][axis];
            if (diff < 0) diff = -diff;
            checks++;
            if (diff > worst) worst = diff;
            if ($isunknown(href.h[r][s]) || diff > e.bound[r][s])
              fail($sformatf(
                   "ppdu %0d dsym %0d tone %0d H[%0d][%0d] axis %0d: %0d, model %0d, bound %0d",
                   e.ppdu,
                   e.dsym,
                   e.tone,
                   r,
                   s,
                   axis,
                   got[axis],
                   e.h[r][s][axis],
                   e.bound[r][s]
                   ));
          end
        end
        pointer_set = 1'b1;
        pointer_exp.valid = 1'b1;
        pointer_exp.ppdu = PPDU_W'(e.ppdu);
        pointer_exp.dsym = DSYM_W'(e.dsym);
        pointer_exp.tone = TONE_W'(e.tone);
        if (!e.skip[0]) write_half = e.tone & 1;
      end
    end else if (skip_pulse !== 1'b0) begin
      fail("skip pulse with no record");
    end

    // Write pointer: the last record's fields, invalid only before the first
    checks++;
    if (pointer_set) begin
      if (wptr !== pointer_exp)
        fail($sformatf(
             "pointer %0b %0d %0d %0d, expected %0d %0d %0d",
             wptr.valid,
             wptr.ppdu,
             wptr.dsym,
             $signed(
                 wptr.tone
             ),
             pointer_exp.ppdu,
             pointer_exp.dsym,
             $signed(
                 pointer_exp.tone
             )
             ));
    end else if (wptr.valid !== 1'b0) begin
      fail("pointer valid before the first record");
    end

  endtask

  // Reset, then one schedule. Inputs for cycle n are set at the edge that
  // starts it, and outputs seen at an edge belong to the cycle before.
  initial begin
    o_done = 1'b0;
    o_errors = 0;
    carrier = '0;
    ctx = '0;
    track = '0;
    hrec = '0;
    ytone = '0;
    upd = '0;
    hwords = '0;
    open_files();
    if (TRACK_HRD_LAT != READ_LAT || TRACK_LAT != RECORD_LAT || HSTORE_WB_LAT != WRITE_BACK_LAT
        || TRACK_HLOOP_LAT != LOOP_LAT || TRACK_HLOOP_LAT % 2 != 1 || TRACK_Y_DELAY != SPEC_Y_DELAY)
      $fatal(1, "the package's latencies differ from the specification's timing table");
    read_expected();
    if (expected.size() == 0) $fatal(1, "no expected records");
    for (int i = 0; i < RESET_CYCLES; i++) begin
      @(posedge clk);
      if (i > 1 && (href.valid !== 1'b0 || hrd.valid !== '0 || busy !== 1'b0
                    || skip_pulse !== 1'b0 || wptr.valid !== 1'b0))
        fail("an output is valid or busy in reset");
    end
    rst_n <= 1'b1;
    cycle = 0;
    drive_cycle(0);
    while (cycle < end_cycle + WATCHDOG_MARGIN) begin
      @(posedge clk);
      check_cycle(cycle);
      cycle++;
      drive_cycle(cycle);
      if (cycle > end_cycle && expected.size() == 0 && upd_next < 0 && ytone_next < 0) break;
    end
    if (expected.size() != 0) fail($sformatf("%0d records never came", expected.size()));
    if (records == 0 || checks == 0) fail("no records checked");
    if (errors == 0)
      $display(
          "PASS %s: %0d records, %0d reads, %0d gate skips, %0d checks, largest error %0d LSB",
          NAME,
          records,
          reads,
          gate_pulses,
          checks,
          worst
      );
    else $error("FAIL %s: %0d errors in %0d checks", NAME, errors, checks);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
