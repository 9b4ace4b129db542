// H store: training passes at 512 and 2048 points, and the channel update's
// reads and write-backs, read back against the testbench's own record of
// what was written
module tb_ane_hstore;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  localparam int K_512 = 241;
  localparam int K_2048 = 961;
  localparam int N_WORDS = 960;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  hrec_lanes_t hrec;
  hrec_t refresh;
  hrd_t hrd;
  hwords_t hwords;

  always #1 clk = ~clk;

  ane_hstore u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_hrec   (hrec),
      .i_refresh(refresh),
      .i_hrd    (hrd),
      .o_hwords (hwords)
  );

  int n_checks = 0;
  int n_errors = 0;
  longint now = 0;

  function automatic void fail(input string text);
    n_errors++;
    $error("%s", text);
  endfunction

  // Placement from the specification: tones counted from -961 up with the
  // DC gap left out, two counts to a word, the tone's parity picks the half
  function automatic int word_of(input int tone);
    return ((tone < 0) ? tone + 961 : tone + 958) / 2;
  endfunction

  function automatic int tone_at(input int word, input int half);
    int count;
    count = 2 * word;
    if (count < 960) count = count - 961;
    else count = count - 958;
    // count now holds the tone of count 2 word, and the pair's other tone
    // is the next one up
    return (((count % 2) + 2) % 2 == half) ? count : count + 1;
  endfunction

  // Record: the latest word written to each tone, the word before it, and
  // the first cycle in which a read sees the latest one
  hmat_t  model       [int];
  hmat_t  model_before[int];
  longint ready_at    [int];

  function automatic hmat_t random_h();
    hmat_t h;
    for (int r = 0; r < N_ANT; r++) begin
      for (int s = 0; s < N_SS_MAX; s++) begin
        h[r][s] = cs16_t'($urandom());
      end
    end
    return h;
  endfunction

  function automatic logic expected(input int tone, input longint at, output hmat_t h);
    if (!model.exists(tone)) return 1'b0;
    if (at >= ready_at[tone]) begin
      h = model[tone];
      return 1'b1;
    end
    if (!model_before.exists(tone)) return 1'b0;
    h = model_before[tone];
    return 1'b1;
  endfunction

  // Tones of interest: band edges and the pairs beside DC
  int edge_checks[int];

  function automatic logic is_edge(input int tone);
    int k;
    k = tone < 0 ? -tone : tone;
    return k == 2 || k == 3 || k == K_512 - 1 || k == K_512 || k == K_512 + 1 || k == K_2048 - 1
        || k == K_2048;
  endfunction

  // Checker. A read sampled at one edge meets the writes of records sampled
  // two or more edges before, loses its half to the write of a record
  // sampled one edge before, and is answered HSTORE_RD_LAT edges later.
  typedef struct {
    logic [N_LANES-1:0] valid;
    int word;
    hmat_t h[N_LANES];
    logic known[N_LANES];
  } read_t;

  read_t in_flight[$];
  logic [N_LANES-1:0] writing = '0;
  logic [N_LANES-1:0] refreshing = '0;
  int n_reads = 0;
  int n_lost = 0;
  int n_refreshed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      read_t due;
      read_t taken;
      due.valid = '0;
      if (in_flight.size() == HSTORE_RD_LAT) due = in_flight.pop_front();
      for (int h = 0; h < N_LANES; h++) begin
        // Case inequality, so that an unknown valid or word fails the check
        if (hwords.valid[h] !== due.valid[h]) begin
          fail($sformatf(
               "cycle %0d half %0d: valid %0d, expected %0d", now, h, hwords.valid[h], due.valid[h]
               ));
        end else if (due.valid[h] && due.known[h]) begin
          int tone;
          tone = tone_at(due.word, h);
          if (hwords.h[h] !== due.h[h])
            fail($sformatf("word %0d tone %0d: wrong H", due.word, tone));
          if (is_edge(tone)) edge_checks[tone]++;
          n_reads++;
        end
        n_checks++;
      end

      taken.valid = hrd.valid & ~writing;
      taken.word  = int'(hrd.word);
      for (int h = 0; h < N_LANES; h++) begin
        taken.known[h] = taken.valid[h] && expected(tone_at(taken.word, h), now, taken.h[h]);
      end
      n_lost += $countones(hrd.valid & writing);
      in_flight.push_back(taken);

      // The write stage marks a refresh write-back apart from a training
      // write, because only the refresh must never meet a read of its half.
      // The mark has no port of its own, so it is read inside the store.
      if (u_dut.wr_refresh_r !== refreshing) begin
        fail($sformatf(
             "cycle %0d: refresh write-back mark %b, expected %b",
             now,
             u_dut.wr_refresh_r,
             refreshing
             ));
      end
      if (refreshing != '0) n_checks++;

      writing = '0;
      refreshing = '0;
      for (int l = 0; l < N_LANES; l++) begin
        if (hrec[l].valid && hrec[l].pass != PASS_HDR) begin
          int tone;
          tone = int'(hrec[l].tone);
          if (model.exists(tone)) model_before[tone] = model[tone];
          model[tone] = hrec[l].h;
          ready_at[tone] = now + 2;
          writing[l] = 1'b1;
        end
      end
      if (refresh.valid) begin
        int tone;
        tone = int'(refresh.tone);
        if (model.exists(tone)) model_before[tone] = model[tone];
        model[tone] = refresh.h;
        ready_at[tone] = now + 2;
        writing[tone%2!=0] = 1'b1;
        refreshing[tone%2!=0] = 1'b1;
        n_refreshed++;
      end
    end
    now++;
  end

  // Ascending pairs of occupied tones, lane 0 taking the even tone. With
  // gaps, an idle cycle follows a pair now and then and is used for a read
  // of the other half's word of an earlier pair, or of the pair just
  // written, which must already see it.
  task automatic write_pass(input pass_e pass, input int k_max, input int gap_pct);
    int pairs[$];
    int n;
    for (int t = -k_max; t < -2; t += 2) pairs.push_back(t);
    for (int t = 2; t < k_max; t += 2) pairs.push_back(t);
    n = pairs.size();
    for (int c = 0; c < n; c++) begin
      hrec_lanes_t h;
      h = '0;
      for (int l = 0; l < N_LANES; l++) begin
        int tone;
        tone = (((pairs[c] % 2) + 2) % 2 == l) ? pairs[c] : pairs[c] + 1;
        h[l].valid = 1'b1;
        h[l].pass = pass;
        h[l].first = c == 0;
        h[l].last = c == n - 1;
        h[l].ppdu = 8'd5;
        h[l].n_ss_m1 = 2'd3;
        h[l].tone = TONE_W'(tone);
        h[l].h = random_h();
      end
      hrec <= h;
      hrd  <= '0;
      @(posedge clk);
      if ($urandom_range(99) < gap_pct) begin
        // The write of the pair holds both ports in this cycle
        hrec <= '0;
        @(posedge clk);
        hrd.valid <= 2'b11;
        hrd.word  <= HALF_AW'(word_of(pairs[$urandom_range(c)]));
        @(posedge clk);
        hrd <= '0;
      end
    end
    hrec <= '0;
    @(posedge clk);
  endtask

  // Every word of the store in a random order, both halves, or one half
  task automatic read_all(input logic [N_LANES-1:0] halves);
    int order[$];
    for (int w = 0; w < N_WORDS; w++) order.push_back(w);
    order.shuffle();
    for (int w = 0; w < N_WORDS; w++) begin
      hrd.valid <= halves;
      hrd.word  <= HALF_AW'(order[w]);
      @(posedge clk);
    end
    hrd <= '0;
    repeat (HSTORE_RD_LAT + 1) @(posedge clk);
  endtask

  // Reads of the halves in turn, as the update will issue them, each in a
  // cycle when the other half may be written
  task automatic read_alternate(input int k_max);
    for (int t = -k_max; t <= k_max; t++) begin
      if (t >= -1 && t <= 1) continue;
      hrd.valid <= 2'b01 << (((t % 2) + 2) % 2);
      hrd.word  <= HALF_AW'(word_of(t));
      @(posedge clk);
    end
    hrd <= '0;
    repeat (HSTORE_RD_LAT + 1) @(posedge clk);
  endtask

  // Tones that were never written may hold anything, so a full read-back
  // checks only the tones of the record
  function automatic int tones_recorded();
    return model.size();
  endfunction

  // Edge and DC tones read back since the last call, and at 512 points the
  // tones just outside the band and at the 2048-point edges, which must
  // have kept their older H
  task automatic check_edges(input string step, input int k_max);
    int tones[$];
    tones = '{-k_max, -k_max + 1, -3, -2, 2, 3, k_max - 1, k_max};
    if (k_max == K_512) begin
      tones.push_back(-K_2048);
      tones.push_back(-K_512 - 1);
      tones.push_back(K_512 + 1);
      tones.push_back(K_2048);
    end
    foreach (tones[i]) begin
      if (!edge_checks.exists(tones[i]) || edge_checks[tones[i]] == 0)
        fail($sformatf("%s: tone %0d never read back", step, tones[i]));
      n_checks++;
    end
    edge_checks.delete();
  endtask

  // A read that meets a write on its half is lost and the other half's
  // read goes on, and the write lands at its own word. The assertion that
  // forbids it is held off for this case.
  task automatic collide();
    hrec_lanes_t h;
    h = '0;
    h[0].valid = 1'b1;
    h[0].pass = PASS_MID;
    h[0].tone = TONE_W'(-960);
    h[0].h = random_h();
    $assertoff(0, u_dut.g_half_check[0].a_no_read_under_write);
    hrec <= h;
    @(posedge clk);
    hrec <= '0;
    hrd.valid <= 2'b11;
    hrd.word <= HALF_AW'(word_of(-700));
    @(posedge clk);
    hrd <= '0;
    repeat (HSTORE_RD_LAT) @(posedge clk);
    $asserton(0, u_dut.g_half_check[0].a_no_read_under_write);
  endtask

  // The channel update: tone k read in a cycle of parity k mod 2, ascending
  // with a bubble where two tones of one parity meet, and its refresh
  // presented LOOP - 1 cycles after the read, so that it lands LOOP cycles
  // after it. Some tones are skipped and write nothing.
  localparam int LOOP = 13;

  task automatic refresh_pass(input int k_max, input int skip_pct);
    int tones[$];
    int due_tone[int];
    hmat_t due_h[int];
    int next;
    int cycle;
    int last_due;
    for (int t = -k_max; t <= k_max; t++) begin
      if (t < -1 || t > 1) tones.push_back(t);
    end
    next = 0;
    cycle = 0;
    last_due = -1;
    while (next < tones.size() || cycle <= last_due) begin
      hrd_t  read;
      hrec_t rec;
      read = '0;
      rec  = '0;
      if (next < tones.size() && (((tones[next] % 2) + 2) % 2) == (cycle % 2)) begin
        read.valid = 2'b01 << (((tones[next] % 2) + 2) % 2);
        read.word  = HALF_AW'(word_of(tones[next]));
        if ($urandom_range(99) >= skip_pct) begin
          due_tone[cycle+LOOP-1] = tones[next];
          due_h[cycle+LOOP-1] = random_h();
          last_due = cycle + LOOP - 1;
        end
        next++;
      end
      if (due_tone.exists(cycle)) begin
        rec.valid = 1'b1;
        rec.pass = PASS_REFRESH;
        rec.ppdu = 8'd6;
        rec.n_ss_m1 = 2'd3;
        rec.tone = TONE_W'(due_tone[cycle]);
        rec.h = due_h[cycle];
      end
      hrd <= read;
      refresh <= rec;
      @(posedge clk);
      cycle++;
    end
    hrd <= '0;
    refresh <= '0;
    repeat (HSTORE_RD_LAT + 1) @(posedge clk);
  endtask

  task automatic read_word(input int tone);
    hrd.valid <= 2'b11;
    hrd.word  <= HALF_AW'(word_of(tone));
    @(posedge clk);
    hrd <= '0;
    repeat (HSTORE_RD_LAT + 1) @(posedge clk);
  endtask

  initial begin
    int reads_before;
    hrec <= '0;
    refresh <= '0;
    hrd <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // 2048 points: MIMO pass back to back, then a midamble pass with gaps
    write_pass(PASS_MIMO, K_2048, 0);
    read_all(2'b11);
    check_edges("2048-point MIMO pass", K_2048);
    write_pass(PASS_MID, K_2048, 30);
    read_all(2'b11);
    read_alternate(K_2048);
    check_edges("2048-point midamble pass", K_2048);
    if (tones_recorded() != 2 * (K_2048 - 1))
      fail($sformatf("%0d tones in the record after 2048 points", tones_recorded()));
    n_checks++;

    // A header pass is not kept
    write_pass(PASS_HDR, K_2048, 10);
    read_all(2'b11);

    // 512 points over the 2048-point words: the tones outside the band keep
    // the midamble's H
    write_pass(PASS_MIMO, K_512, 0);
    read_all(2'b11);
    check_edges("512-point MIMO pass", K_512);
    write_pass(PASS_MID, K_512, 50);
    read_all(2'b01);
    read_all(2'b10);
    read_alternate(K_512);
    check_edges("512-point midamble pass", K_512);

    // The channel update over the 512-point band, twice, then read back
    refresh_pass(K_512, 20);
    refresh_pass(K_512, 0);
    read_all(2'b11);
    check_edges("512-point refresh", K_512);
    if (n_refreshed < 2 * (K_512 - 1) + (K_512 - 1))
      fail($sformatf("%0d refresh write-backs, expected more", n_refreshed));
    n_checks++;

    // Port conflict: one word of the read, then both pairs read again
    reads_before = n_reads;
    collide();
    read_word(-960);
    read_word(-700);
    if (n_reads - reads_before != 5 || n_lost != 1)
      fail($sformatf(
           "%0d words read and %0d lost around the conflict, expected 5 and 1",
           n_reads - reads_before,
           n_lost
           ));
    n_checks++;

    repeat (10) @(posedge clk);
    $display("%0d words read back and checked, %0d tones in the record, %0d refresh write-backs",
             n_reads, tones_recorded(), n_refreshed);
    if (n_checks == 0) begin
      $error("no checks ran");
    end else if (n_errors != 0) begin
      $error("FAIL tb_ane_hstore: %0d errors in %0d checks", n_errors, n_checks);
    end else begin
      $display("PASS tb_ane_hstore: %0d checks", n_checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog: no finish after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
