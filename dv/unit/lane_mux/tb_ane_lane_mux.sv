// MMSE lane input mux: training passes, refresh records and idle cycles,
// directed and then random, with resets under traffic
module tb_ane_lane_mux;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  localparam int K_MAX = 961;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  hrec_lanes_t hrec;
  hrec_t refresh;
  hrec_lanes_t lanes;

  always #1 clk = ~clk;

  ane_lane_mux u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_hrec   (hrec),
      .i_refresh(refresh),
      .o_hrec   (lanes)
  );

  int n_checks = 0;
  int n_errors = 0;
  int n_training = 0;
  int n_refresh[N_LANES];
  int n_idle = 0;
  int n_reset = 0;
  int n_both = 0;
  logic inject_both = 1'b0;
  logic one_source = 1'b0;

  function automatic void fail(input string text);
    n_errors++;
    if (n_errors <= 40) $error("%s", text);
  endfunction

  // Lane of a tone, from the tone's parity with negative tones included
  function automatic int lane_of(input int tone);
    return ((tone % 2) + 2) % 2;
  endfunction

  function automatic int random_tone();
    int magnitude;
    magnitude = 2 + int'($urandom_range(K_MAX - 2));
    return $urandom_range(1) ? magnitude : -magnitude;
  endfunction

  // Every field random, the valid bit as given
  function automatic hrec_t random_record(input logic valid);
    hrec_t record;
    logic [$bits(hrec_t)-1:0] bits;
    for (int i = 0; i < $bits(hrec_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    record = hrec_t'(bits);
    record.valid = valid;
    return record;
  endfunction

  // A training record, never of pass PASS_REFRESH
  function automatic hrec_t training_record();
    hrec_t record;
    record = random_record(1'b1);
    record.pass = pass_e'($urandom_range(PASS_MID));
    return record;
  endfunction

  function automatic hrec_t refresh_record(input int tone);
    hrec_t record;
    record = random_record(1'b1);
    record.pass = PASS_REFRESH;
    record.first = 1'b0;
    record.last = 1'b0;
    record.tone = TONE_W'(tone);
    return record;
  endfunction

  // Checker: the mux is combinational, so each cycle's output follows that
  // cycle's input. A lane carries either the estimator's record as it came
  // or the refresh record, in the refresh record's lane only.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    logic any_training;
    int   lane;
    any_training = hrec[0].valid || hrec[1].valid;
    if (!rst_n) begin
      // From the second reset cycle on, with the inputs quiet
      if (reset_seen) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (lanes[l].valid !== 1'b0) fail($sformatf("lane %0d valid in reset", l));
        end
        n_checks++;
      end
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;
      if (refresh.valid && any_training) begin
        // Only under +INJECT_BOTH: one source, never a mix of both
        logic from_training;
        logic from_refresh;
        from_training = 1'b0;
        from_refresh  = 1'b0;
        for (int l = 0; l < N_LANES; l++) begin
          if (lanes[l] === hrec[l] && hrec[l].valid) from_training = 1'b1;
          if (lanes[l] === refresh && l == lane_of(int'(refresh.tone))) from_refresh = 1'b1;
          if (lanes[l].valid === 1'b1 && lanes[l] !== hrec[l] && lanes[l] !== refresh)
            fail($sformatf("lane %0d: record of neither source with both sources valid", l));
        end
        // The specification leaves this output open, so only +ONE_SOURCE
        // makes a mix an error
        if (from_training && from_refresh) begin
          if (one_source) fail("both sources forwarded in one cycle");
          else $display("note: both sources forwarded in one cycle");
        end
        n_both++;
        n_checks++;
      end else if (refresh.valid) begin
        lane = lane_of(int'(refresh.tone));
        for (int l = 0; l < N_LANES; l++) begin
          if (l == lane) begin
            if (lanes[l] !== refresh)
              fail($sformatf(
                   "lane %0d: refresh record of tone %0d not forwarded unchanged",
                   l,
                   int'(refresh.tone)
                   ));
          end else if (lanes[l].valid !== 1'b0) begin
            fail($sformatf(
                 "lane %0d valid beside a refresh record of tone %0d", l, int'(refresh.tone)));
          end
        end
        n_refresh[lane]++;
        n_checks++;
      end else if (any_training) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (hrec[l].valid) begin
            if (lanes[l] !== hrec[l])
              fail($sformatf(
                   "lane %0d: training record of tone %0d not forwarded unchanged",
                   l,
                   int'(hrec[l].tone)
                   ));
          end else if (lanes[l].valid !== 1'b0) begin
            fail($sformatf("lane %0d valid without a record of its own", l));
          end
        end
        n_training++;
        n_checks++;
      end else begin
        for (int l = 0; l < N_LANES; l++) begin
          if (lanes[l].valid !== 1'b0) fail($sformatf("lane %0d valid in an idle cycle", l));
        end
        n_idle++;
        n_checks++;
      end
    end
  end

  // Handshake rules at the output
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lanes[l].valid))
    else $error("lane %0d: valid unknown", l);

    a_refresh_own_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        lanes[l].valid === 1'b1 && lanes[l].pass === PASS_REFRESH && !inject_both |->
        lanes[l].tone[0] === 1'(l) && lanes[l] === refresh)
    else $error("lane %0d: refresh record off its lane or changed", l);

    a_training_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n)
        hrec[l].valid && !refresh.valid |-> lanes[l] === hrec[l])
    else $error("lane %0d: training record changed", l);
  end

  a_one_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh.valid && !hrec[0].valid && !hrec[1].valid |->
      lanes[lane_of(
      int'(refresh.tone)
  )] === refresh && lanes[1-lane_of(
      int'(refresh.tone)
  )].valid === 1'b0)
  else $error("refresh record not alone in its lane");

  a_no_mix :
  assert property (@(posedge clk) disable iff (!rst_n || (inject_both && !one_source))
      !(lanes[0].valid === 1'b1 && lanes[1].valid === 1'b1 &&
        ((lanes[0] === refresh && refresh.valid) || (lanes[1] === refresh && refresh.valid))))
  else $error("a refresh record and another record in one cycle");

  // Stimulus, driven on the falling edge
  task automatic idle_inputs();
    hrec[0] = random_record(1'b0);
    hrec[1] = random_record(1'b0);
    refresh = random_record(1'b0);
  endtask

  task automatic tick();
    @(negedge clk);
  endtask

  // Reset for a few cycles, inputs quiet as the block's units are in reset
  task automatic reset_cycles(input int cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) tick();
    rst_n = 1'b1;
    n_reset++;
  endtask

  // A training pass over tones -k..k in ascending pairs, DC gap left out,
  // with a reset before pair reset_at (none if negative)
  task automatic training_pass(input pass_e pass, input int k, input int gap_percent,
                               input int reset_at = -1);
    int pairs[$];
    logic [PPDU_W-1:0] ppdu;
    logic [1:0] n_ss_m1;
    ppdu = PPDU_W'($urandom());
    n_ss_m1 = 2'($urandom());
    for (int t = -k; t < -1; t += 2) pairs.push_back(t);
    for (int t = 2; t < k; t += 2) pairs.push_back(t);
    foreach (pairs[p]) begin
      if (p == reset_at) reset_cycles(3);
      while ($urandom_range(
          99
      ) < gap_percent) begin
        idle_inputs();
        tick();
      end
      idle_inputs();
      for (int l = 0; l < N_LANES; l++) begin
        hrec[l] = random_record(1'b1);
        hrec[l].pass = pass;
        hrec[l].first = p == 0;
        hrec[l].last = p == pairs.size() - 1;
        hrec[l].ppdu = ppdu;
        hrec[l].n_ss_m1 = n_ss_m1;
        hrec[l].tone = TONE_W'(pairs[p] + l);
      end
      tick();
    end
    idle_inputs();
  endtask

  // Refresh records over tones -k..k ascending, one a cycle, DC left out,
  // with a reset before tone reset_at (none if out of the band)
  task automatic refresh_pass(input int k, input int gap_percent, input int reset_at = 0);
    for (int t = -k; t <= k; t++) begin
      if (t >= -1 && t <= 1) continue;
      if (t == reset_at) reset_cycles(1);
      while ($urandom_range(
          99
      ) < gap_percent) begin
        idle_inputs();
        tick();
      end
      idle_inputs();
      refresh = refresh_record(t);
      tick();
    end
    idle_inputs();
  endtask

  initial begin
    int mode;
    inject_both = $test$plusargs("INJECT_BOTH");
    one_source  = $test$plusargs("ONE_SOURCE");
    idle_inputs();
    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    // Directed: each pass kind at 2048 points and at the band of 512 points,
    // then refresh records back to back and with gaps, the band edges and
    // the tones beside DC included
    training_pass(PASS_HDR, 961, 0);
    training_pass(PASS_MIMO, 961, 0);
    refresh_pass(961, 0);
    training_pass(PASS_MID, 241, 30);
    refresh_pass(241, 40);
    training_pass(PASS_MIMO, 241, 0);

    // Reset in the middle of a pass and of a refresh run, traffic at once
    // after it
    training_pass(PASS_MIMO, 241, 10, 57);
    refresh = refresh_record(-961);
    tick();
    refresh_pass(241, 10, -37);
    hrec[0] = training_record();
    hrec[1] = training_record();
    tick();
    idle_inputs();
    tick();

    // Random: each cycle idle, a training record on either or both lanes,
    // or one refresh record, and now and then a reset
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      idle_inputs();
      mode = $urandom_range(9);
      if (mode < 3) begin
        // idle, with random fields under the low valid bits
      end else if (mode < 6) begin
        hrec[0].valid = $urandom_range(3) != 0;
        hrec[1].valid = !hrec[0].valid || $urandom_range(3) != 0;
        hrec[0].pass  = pass_e'($urandom_range(PASS_MID));
        hrec[1].pass  = pass_e'($urandom_range(PASS_MID));
      end else begin
        refresh = refresh_record(random_tone());
      end
      if ($urandom_range(4999) == 0) begin
        reset_cycles(1 + $urandom_range(4));
      end else begin
        tick();
      end
    end
    idle_inputs();
    tick();

    // Under +INJECT_BOTH, one cycle that breaks the rule; the mux's own
    // assertion must fire and the output must still come from one source
    if (inject_both) begin
      hrec[0] = training_record();
      hrec[1] = training_record();
      refresh = refresh_record(random_tone());
      tick();
      idle_inputs();
      tick();
    end

    repeat (4) tick();
    $display("%0d training cycles, %0d and %0d refresh records on lanes 0 and 1, %0d idle cycles",
             n_training, n_refresh[0], n_refresh[1], n_idle);
    $display("%0d resets, %0d cycles with both sources valid", n_reset, n_both);
    if (n_training < 1000 || n_refresh[0] < 1000 || n_refresh[1] < 1000 || n_idle < 1000 ||
        n_reset < 4 || (inject_both && n_both != 1) || (!inject_both && n_both != 0))
      fail("the stimulus missed a case it was written for");
    if (n_checks == 0) begin
      $error("no checks ran");
    end else if (n_errors != 0) begin
      $error("FAIL tb_ane_lane_mux: %0d errors in %0d checks", n_errors, n_checks);
    end else begin
      $display("PASS tb_ane_lane_mux: %0d checks", n_checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog: no finish after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
