// Testbench of the LLR framer: scoreboard of both output ports
module tb_ane_llr_framer;
  import ane_pkg::*;

  localparam int unsigned MAX_PPDUS = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned PAUSE_LAG_MAX = 120;

  logic clk;
  logic rst_n;
  carrier_t carrier;
  llr_rec_t llr_in;
  ctx_table_t ctx;
  abort_t abort_in;
  logic pause;
  logic llr_tvalid;
  logic [BEAT_W-1:0] llr_tdata;
  logic [BEAT_LLRS-1:0] llr_tkeep;
  llr_user_t llr_tuser;
  logic llr_tlast;
  logic llr_tready;
  logic hdr_tvalid;
  logic [BEAT_W-1:0] hdr_tdata;
  logic [BEAT_LLRS-1:0] hdr_tkeep;
  logic hdr_tlast;
  logic [PPDU_W-1:0] hdr_tuser;
  logic hdr_tready;
  logic hdr_done;
  logic [PPDU_W-1:0] hdr_done_ppdu;
  logic ppdu_done;
  logic [PPDU_W-1:0] ppdu_done_ppdu;

  ane_llr_framer u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_carrier       (carrier),
      .i_llr           (llr_in),
      .i_ctx           (ctx),
      .i_abort         (abort_in),
      .o_pause         (pause),
      .o_llr_tvalid    (llr_tvalid),
      .o_llr_tdata     (llr_tdata),
      .o_llr_tkeep     (llr_tkeep),
      .o_llr_tuser     (llr_tuser),
      .o_llr_tlast     (llr_tlast),
      .i_llr_tready    (llr_tready),
      .o_hdr_tvalid    (hdr_tvalid),
      .o_hdr_tdata     (hdr_tdata),
      .o_hdr_tkeep     (hdr_tkeep),
      .o_hdr_tlast     (hdr_tlast),
      .o_hdr_tuser     (hdr_tuser),
      .i_hdr_tready    (hdr_tready),
      .o_hdr_done      (hdr_done),
      .o_hdr_done_ppdu (hdr_done_ppdu),
      .o_ppdu_done     (ppdu_done),
      .o_ppdu_done_ppdu(ppdu_done_ppdu)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Expected data
  typedef struct {
    int bw;
    int n_ss_m1;
    int modulation;
    int n_sym;
    int abort_tone;
    int n_llr_beats;
    int n_hdr_beats;
    int llr_first;
    int hdr_first;
  } ppdu_plan_t;

  typedef struct {
    logic [23:0] user;
    logic [BEAT_LLRS-1:0] keep;
    logic last;
    logic [BEAT_W-1:0] data;
  } beat_exp_t;

  typedef struct {
    int ppdu;
    int kind;
    int dsym;
    int tag_last;
    int first;
    int last;
    int n_bits;
    logic [N_SS_MAX*MAX_BITS*LLR_W-1:0] llr;
  } tone_t;

  ppdu_plan_t plan[MAX_PPDUS];
  int n_ppdus;
  beat_exp_t llr_exp[$];
  beat_exp_t hdr_exp[$];
  tone_t tones[$];

  int checks;
  int errors;
  int abort_beats;
  int padded_headers;
  int pause_cycles;
  int quiet_aborts;
  string vec_dir;
  int seed;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_ane_llr_framer: %s", what);
    end
  endtask

  task automatic load_vectors();
    int fd;
    int count;
    int number;
    string path;
    beat_exp_t beat;
    tone_t tone;
    int llr_total;
    int hdr_total;

    path = {vec_dir, "/ppdus.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", n_ppdus));
    llr_total = 0;
    hdr_total = 0;
    for (int p = 0; p < n_ppdus; p++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          number,
          plan[p].bw,
          plan[p].n_ss_m1,
          plan[p].modulation,
          plan[p].n_sym,
          plan[p].abort_tone,
          plan[p].n_llr_beats,
          plan[p].n_hdr_beats
      ));
      plan[p].llr_first = llr_total;
      plan[p].hdr_first = hdr_total;
      llr_total += plan[p].n_llr_beats;
      hdr_total += plan[p].n_hdr_beats;
    end
    $fclose(fd);

    path = {vec_dir, "/llr_beats.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%d %h %h %d %h", number, beat.user, beat.keep, beat.last, beat.data));
      llr_exp.push_back(beat);
    end
    $fclose(fd);

    path = {vec_dir, "/hdr_beats.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%d %h %d %h", number, beat.keep, beat.last, beat.data));
      beat.user = 24'(number);
      hdr_exp.push_back(beat);
    end
    $fclose(fd);

    path = {vec_dir, "/tones.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    for (int i = 0; i < count; i++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %h",
          tone.ppdu,
          tone.kind,
          tone.dsym,
          tone.tag_last,
          tone.first,
          tone.last,
          tone.n_bits,
          tone.llr
      ));
      tones.push_back(tone);
    end
    $fclose(fd);
  endtask

  // Context table and aborts, as the sequencer drives them
  bit aborted[MAX_PPDUS];
  bit done_seen[MAX_PPDUS];
  int allocated;

  task automatic allocate(input int p);
    ctx_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.ppdu = PPDU_W'(p);
    entry.hdr_ok = 1'b1;
    entry.hdr.n_ss_m1 = 2'(plan[p].n_ss_m1);
    entry.hdr.modulation = mod_e'(plan[p].modulation);
    entry.hdr.n_sym = NSYM_W'(plan[p].n_sym);
    ctx[p%2] <= entry;
  endtask

  task automatic abort_ppdu(input int p);
    aborted[p] = 1'b1;
    ctx[p%2].aborted <= 1'b1;
    abort_in.valid <= 1'b1;
    abort_in.ppdu <= PPDU_W'(p);
    abort_in.reason <= ABORT_OVERFLOW;
    @(posedge clk);
    abort_in.valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && ppdu_done) begin
      check(!done_seen[ppdu_done_ppdu], $sformatf("PPDU %0d done twice", ppdu_done_ppdu));
      done_seen[ppdu_done_ppdu] = 1'b1;
      check(ctx[ppdu_done_ppdu[0]].valid && ctx[ppdu_done_ppdu[0]].ppdu == ppdu_done_ppdu,
            "done for a PPDU without its entry");
      ctx[ppdu_done_ppdu[0]].valid <= 1'b0;
    end
  end

  // Tone source with the reader's pause lag
  int pause_lag;
  int fed;

  task automatic feed();
    int index;
    int p;
    int tone_in_ppdu;
    index = 0;
    for (p = 0; p < n_ppdus; p++) begin
      // Carrier changes only when the block is idle
      if (plan[p].bw != int'(carrier.bw)) begin
        wait (!ctx[0].valid && !ctx[1].valid);
        repeat (20) @(posedge clk);
        carrier.bw <= bw_e'(plan[p].bw);
        @(posedge clk);
      end
      wait (!ctx[p%2].valid);
      @(posedge clk);
      allocate(p);
      @(posedge clk);
      tone_in_ppdu = 0;
      while (index < tones.size() && tones[index].ppdu == p) begin
        if (tone_in_ppdu == plan[p].abort_tone) begin
          llr_in.valid <= 1'b0;
          abort_ppdu(p);
        end
        if (pause) begin
          pause_lag++;
        end else begin
          pause_lag = 0;
        end
        if (pause_lag > PAUSE_LAG_MAX || $urandom_range(99) < 25) begin
          llr_in.valid <= 1'b0;
          @(posedge clk);
          continue;
        end
        llr_in.valid <= 1'b1;
        llr_in.first <= 1'(tones[index].first);
        llr_in.last <= 1'(tones[index].last);
        llr_in.n_bits <= 4'(tones[index].n_bits);
        llr_in.llr <= tones[index].llr;
        llr_in.tag.ppdu <= PPDU_W'(p);
        llr_in.tag.kind <= kind_e'(tones[index].kind);
        llr_in.tag.dsym <= DSYM_W'(tones[index].dsym);
        llr_in.tag.last <= 1'(tones[index].tag_last);
        llr_in.tag.offset <= '0;
        @(posedge clk);
        index++;
        tone_in_ppdu++;
        fed++;
      end
      llr_in.valid <= 1'b0;
      if (plan[p].abort_tone >= tone_in_ppdu) begin
        abort_ppdu(p);
      end
    end
  endtask

  // Backpressure
  int llr_ready_pct;
  int hdr_ready_pct;

  always @(posedge clk) begin
    llr_tready <= ($urandom_range(99) < llr_ready_pct);
    hdr_tready <= ($urandom_range(99) < hdr_ready_pct);
  end

  // LLR port scoreboard: a PPDU shows its expected beats in order, or a
  // prefix of them closed by one abort beat, or nothing if it was aborted.
  int llr_ppdu;
  int llr_index;

  function automatic string beat_text(input int p, input int i);
    return $sformatf("PPDU %0d beat %0d", p, i);
  endfunction

  always @(posedge clk) begin
    if (rst_n && llr_tvalid && llr_tready) begin
      while (llr_ppdu < n_ppdus && llr_ppdu != int'(llr_tuser.ppdu) && llr_index == 0) begin
        check(aborted[llr_ppdu], $sformatf("PPDU %0d put out nothing but was not aborted", llr_ppdu
              ));
        llr_ppdu++;
      end
      check(!$isunknown(llr_tuser.ppdu) && llr_ppdu == int'(llr_tuser.ppdu), $sformatf(
            "beat of PPDU %0d while PPDU %0d is open", llr_tuser.ppdu, llr_ppdu));
      if (llr_tuser.abort) begin
        check(aborted[llr_ppdu], "abort beat for a PPDU that was not aborted");
        check(llr_index > 0, "abort beat with no beat before it");
        check(llr_tlast && llr_tkeep == '0 && llr_tdata == '0 && llr_tuser.stream == 0,
              "abort beat fields");
        llr_ppdu++;
        llr_index = 0;
      end else begin
        beat_exp_t expected;
        check(llr_index < plan[llr_ppdu].n_llr_beats, "more beats than expected");
        expected = llr_exp[plan[llr_ppdu].llr_first+llr_index];
        check(llr_tuser == expected.user, {
              beat_text(llr_ppdu, llr_index),
              $sformatf(" TUSER %h, expected %h", llr_tuser, expected.user)
              });
        check(llr_tkeep == expected.keep, {beat_text(llr_ppdu, llr_index), " TKEEP"});
        check(llr_tlast == expected.last, {beat_text(llr_ppdu, llr_index), " TLAST"});
        check(llr_tdata == expected.data, {beat_text(llr_ppdu, llr_index), " TDATA"});
        llr_index++;
        if (llr_tlast) begin
          check(llr_index == plan[llr_ppdu].n_llr_beats, "TLAST before the last beat");
          llr_ppdu++;
          llr_index = 0;
        end
      end
    end
  end

  // Header port scoreboard: a request once started is complete, and after an
  // abort its remaining beats are zero.
  int hdr_ppdu;
  int hdr_index;
  bit hdr_padding;
  int hdr_done_count;

  always @(posedge clk) begin
    if (rst_n && hdr_tvalid && hdr_tready) begin
      beat_exp_t expected;
      while (hdr_ppdu < n_ppdus && hdr_ppdu != int'(hdr_tuser) && hdr_index == 0) begin
        check(aborted[hdr_ppdu], $sformatf("PPDU %0d sent no header but was not aborted", hdr_ppdu
              ));
        hdr_ppdu++;
      end
      check(!$isunknown(hdr_tuser) && hdr_ppdu == int'(hdr_tuser),
            "header beat of an unexpected PPDU");
      expected = hdr_exp[plan[hdr_ppdu].hdr_first+hdr_index];
      check(hdr_tkeep == expected.keep, $sformatf("header %0d beat %0d TKEEP", hdr_ppdu, hdr_index
            ));
      check(hdr_tlast == expected.last, $sformatf("header %0d beat %0d TLAST", hdr_ppdu, hdr_index
            ));
      if (hdr_tdata !== expected.data) begin
        check(aborted[hdr_ppdu] && hdr_tdata == '0, $sformatf(
              "header %0d beat %0d TDATA", hdr_ppdu, hdr_index));
        hdr_padding = 1'b1;
      end else begin
        check(!hdr_padding || hdr_tdata == '0, "header data after padding started");
      end
      hdr_index++;
      if (hdr_tlast) begin
        if (hdr_padding) padded_headers++;
        hdr_ppdu++;
        hdr_index   = 0;
        hdr_padding = 1'b0;
      end
    end
    if (rst_n && hdr_done) begin
      hdr_done_count++;
    end
  end

  // Scenario coverage
  always @(posedge clk) begin
    if (rst_n) begin
      if (llr_tvalid && llr_tready && llr_tuser.abort) abort_beats++;
      if (pause) pause_cycles++;
      if (ppdu_done && aborted[ppdu_done_ppdu] && !(llr_tvalid && llr_tready && llr_tlast))
        quiet_aborts++;
    end
  end

  // Pause bound: the FIFOs must absorb every tone that arrives after a pause
  always @(posedge clk) begin
    if (rst_n && pause_lag > PAUSE_LAG_MAX + 2) begin
      check(!llr_in.valid, "tone sent long after the pause");
    end
  end

  // Watchdog
  int cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("tb_ane_llr_framer: watchdog expired after %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = "build/framer";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    llr_ppdu = 0;
    llr_index = 0;
    hdr_ppdu = 0;
    hdr_index = 0;
    hdr_padding = 1'b0;
    hdr_done_count = 0;
    pause_lag = 0;
    fed = 0;
    cycles = 0;
    abort_beats = 0;
    padded_headers = 0;
    pause_cycles = 0;
    quiet_aborts = 0;
    llr_ready_pct = 70;
    hdr_ready_pct = 60;
    load_vectors();

    rst_n = 1'b0;
    carrier = '0;
    carrier.bw = BW_80;
    carrier.ant_mask = 4'hF;
    llr_in = '0;
    ctx = '0;
    abort_in = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      begin
        // A stall long enough to fill the FIFOs and raise the pause
        repeat (3000) @(posedge clk);
        llr_ready_pct = 0;
        repeat (2500) @(posedge clk);
        llr_ready_pct = 70;
        repeat (20000) @(posedge clk);
        llr_ready_pct = 15;
      end
    join_none
    feed();
    wait (!ctx[0].valid && !ctx[1].valid);
    repeat (50) @(posedge clk);

    for (int p = 0; p < n_ppdus; p++) begin
      check(done_seen[p], $sformatf("PPDU %0d never done", p));
    end
    check(llr_index == 0 && hdr_index == 0, "a PPDU was left open on an output port");
    for (int p = llr_ppdu; p < n_ppdus; p++) begin
      check(aborted[p], $sformatf("PPDU %0d put out nothing but was not aborted", p));
    end
    for (int p = hdr_ppdu; p < n_ppdus; p++) begin
      check(aborted[p], $sformatf("PPDU %0d sent no header but was not aborted", p));
    end
    check(!llr_tvalid && !hdr_tvalid, "beats left after the last PPDU");
    check(hdr_done_count > 0, "no header done pulse");
    check(abort_beats > 0, "no abort beat was exercised");
    check(padded_headers > 0, "no padded header request was exercised");
    check(pause_cycles > 0, "the pause never rose");
    check(quiet_aborts > 0, "no PPDU was aborted before its first beat");
    $display("tb_ane_llr_framer: %0d abort beats, %0d padded headers, %0d pause cycles",
             abort_beats, padded_headers, pause_cycles);
    if (checks == 0) $error("tb_ane_llr_framer: no checks ran");
    if (errors == 0) begin
      $display("PASS tb_ane_llr_framer: %0d checks, %0d tones, %0d PPDUs, %0d cycles", checks, fed,
               n_ppdus, cycles);
    end else begin
      $display("FAIL tb_ane_llr_framer: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
