// Ingress buffer testbench: sample stream at 4/9, 8/9 and 2/9, a feeder
// reading windows as pairs with CP skips, RSSI latches, signal loss, overflow
// and, where the vectors ask for it, a carrier change while samples flow
module tb_ane_ingress;
  import ane_pkg::*;

  localparam int unsigned MAX_SAMPLES = 32768;
  localparam int unsigned N_EVENTS = 11;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int CP_SKIP = 32;
  localparam int FIRST_WINDOW = 3501;
  localparam int FEED_START = 7000;
  localparam int SWITCH_FEED_LAG = 3000;
  localparam int OVERFLOW_PHASE = 22000;
  localparam int OVERFLOW_LIMIT = INGRESS_DEPTH - 16;
  localparam int WAIT_OFFSET = 500;
  localparam int LATCH_PAUSE = 12;
  localparam int LOSS_SLACK = 16;
  localparam int WR_CNT_LAG_MAX = 1;

  logic                               clk;
  logic                               rst_n;
  carrier_t                           carrier;
  logic                               s_tvalid;
  logic        [N_ANT*2*SAMPLE_W-1:0] s_tdata;
  logic                               s_tready;
  live_t                              live;
  logic        [          SCNT_W-1:0] wr_cnt;
  logic                               rd_valid;
  logic        [          SCNT_W-1:0] rd_cnt;
  logic                               rd_ready;
  logic                               rd_data_valid;
  ant12_pair_t                        rd_data;
  logic                               keep_valid;
  logic        [          SCNT_W-1:0] keep_cnt;
  logic                               wait_valid;
  logic        [          SCNT_W-1:0] wait_cnt;
  logic                               overflow;
  logic                               overflow_wait;
  logic                               rssi_latch;
  logic                               rssi_valid;
  logic        [                31:0] rssi;
  logic                               loss_arm;
  logic        [                 3:0] loss_shift;
  logic                               sig_loss;
  logic                               loss_check;
  logic        [          SCNT_W-1:0] loss_cnt;

  logic        [N_ANT*2*SAMPLE_W-1:0] samples        [MAX_SAMPLES];
  logic        [                31:0] events         [   N_EVENTS];
  int                                 n_samples;
  int                                 sent;
  int                                 cycle;
  int                                 checks;
  int                                 errors;
  bit                                 input_done;
  bit                                 feeder_stop;
  bit                                 overflow_phase;
  int                                 keep_base;

  ane_ingress u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_carrier      (carrier),
      .i_s_tvalid     (s_tvalid),
      .i_s_tdata      (s_tdata),
      .o_s_tready     (s_tready),
      .o_live         (live),
      .o_wr_cnt       (wr_cnt),
      .i_rd_valid     (rd_valid),
      .i_rd_cnt       (rd_cnt),
      .o_rd_ready     (rd_ready),
      .o_rd_data_valid(rd_data_valid),
      .o_rd_data      (rd_data),
      .i_keep_valid   (keep_valid),
      .i_keep_cnt     (keep_cnt),
      .i_wait_valid   (wait_valid),
      .i_wait_cnt     (wait_cnt),
      .o_overflow     (overflow),
      .o_overflow_wait(overflow_wait),
      .i_rssi_latch   (rssi_latch),
      .o_rssi_valid   (rssi_valid),
      .o_rssi         (rssi),
      .i_loss_arm     (loss_arm),
      .i_loss_shift   (loss_shift),
      .o_loss_check   (loss_check),
      .o_loss_cnt     (loss_cnt),
      .o_sig_loss     (sig_loss)
  );

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Clock, reset and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  initial begin
    string vec_dir;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      $fatal(1, "missing +VEC_DIR");
    end
    $readmemh({vec_dir, "/samples.hex"}, samples);
    $readmemh({vec_dir, "/events.hex"}, events);
    carrier = '{bw: bw_e'(events[8][1:0]), ant_mask: 4'b1101};
    n_samples = int'(events[0]);
    rst_n = 1'b0;
    repeat (5) begin
      @(posedge clk);
      #1;
      if (s_tready) begin
        fail("tready high in reset");
      end
    end
    rst_n = 1'b1;
  end

  //--------------------------------------------------------------------------
  // Sample source and the RSSI, arm and overflow controls, all placed by
  // sample count
  function automatic int rate_of(input int count);
    if (count < 6000) return 4;
    if (count < 16000) return 8;
    if (count < OVERFLOW_PHASE) return 2;
    return 8;
  endfunction

  initial begin
    logic [8:0] frame;
    int slot;
    int latch_index;
    s_tvalid = 1'b0;
    s_tdata = '0;
    rssi_latch = 1'b0;
    loss_arm = 1'b0;
    loss_shift = 4'(events[6]);
    keep_base = 0;
    wait_valid = 1'b0;
    wait_cnt = '0;
    overflow_phase = 1'b0;
    input_done = 1'b0;
    sent = 0;
    slot = 9;
    latch_index = 0;
    frame = '0;
    @(posedge clk iff rst_n);
    #1;
    while (sent < n_samples) begin
      // RSSI latch after the power pipeline has drained
      if (latch_index < 2 && sent == int'(events[1+latch_index])) begin
        s_tvalid = 1'b0;
        repeat (LATCH_PAUSE) @(posedge clk);
        #1;
        rssi_latch = 1'b1;
        @(posedge clk);
        #1;
        rssi_latch = 1'b0;
        if (rssi_valid !== 1'b1 || rssi !== events[3+latch_index]) begin
          fail($sformatf(
               "RSSI at sample %0d: valid %0b value %0d, expected %0d",
               sent,
               rssi_valid,
               rssi,
               events[3+latch_index]
               ));
        end
        checks++;
        latch_index++;
      end
      if (sent == int'(events[5])) begin
        loss_arm = 1'b1;
      end

      // Carrier change with the input running: sample events[9] is the
      // first one accepted under the new carrier
      if (sent == int'(events[9])) begin
        carrier.bw = bw_e'(events[10][1:0]);
      end
      if (sent == OVERFLOW_PHASE && !overflow_phase) begin
        feeder_stop = 1'b1;
        s_tvalid = 1'b0;
        repeat (8) @(posedge clk);
        #1;
        overflow_phase = 1'b1;
        keep_base = OVERFLOW_PHASE - 100;
        wait_valid = 1'b1;
        wait_cnt = SCNT_W'(keep_base + WAIT_OFFSET);
      end

      // k valid cycles in every frame of nine
      if (slot == 9) begin
        frame = '0;
        while ($countones(
            frame
        ) < rate_of(
            sent
        )) begin
          frame[$urandom_range(8)] = 1'b1;
        end
        slot = 0;
      end
      s_tvalid = frame[slot];
      s_tdata  = samples[sent];
      slot++;
      @(posedge clk);
      if (s_tvalid && s_tready) begin
        sent++;
      end
      #1;
    end
    s_tvalid = 1'b0;
    repeat (20) @(posedge clk);
    input_done = 1'b1;
  end

  //--------------------------------------------------------------------------
  // Feeder: windows of N consecutive counts with a CP skip between them, read
  // as pairs n and n + N/2, each pair once its second sample is written. After
  // a carrier change the buffer is read only from the change on, because the
  // halves are chosen by the new N.
  int window_start;
  int next_cnt;
  int pending_cnt[$];
  int pending_half[$];
  int pending_cycle[$];
  int wanted_cycles;
  int granted_cycles;
  int pair_cycles;
  int pair_write_cycles;

  assign keep_valid = 1'b1;
  assign keep_cnt   = overflow_phase ? SCNT_W'(keep_base) : SCNT_W'(next_cnt);

  function automatic int half_size();
    return int'(fft_size(carrier.bw)) / 2;
  endfunction

  initial begin
    bit behind;
    int feed_start;
    feeder_stop = 1'b0;
    rd_valid = 1'b0;
    rd_cnt = '0;
    window_start = FIRST_WINDOW;
    feed_start = FEED_START;
    wanted_cycles = 0;
    granted_cycles = 0;
    pair_cycles = 0;
    pair_write_cycles = 0;
    @(posedge clk iff rst_n);
    #1;
    if (int'(events[9]) < n_samples) begin
      window_start = int'(events[9]) + 1;
      feed_start   = window_start + SWITCH_FEED_LAG;
    end
    next_cnt = window_start;
    @(posedge clk iff (int'(wr_cnt) >= feed_start));
    #1;
    while (!feeder_stop) begin
      // Idle now and then in the slow segment
      rd_valid = (next_cnt + half_size() < int'(wr_cnt)) &&
          !(sent >= 16000 && $urandom_range(9) == 0);
      rd_cnt = SCNT_W'(next_cnt);
      behind = int'(wr_cnt) - next_cnt > 2 * half_size() + 64;
      @(posedge clk);
      if (behind && rd_valid) begin
        wanted_cycles++;
        granted_cycles += int'(rd_ready);
      end
      if (rd_valid && rd_ready) begin
        pending_cnt.push_back(next_cnt);
        pending_half.push_back(half_size());
        pending_cycle.push_back(cycle - 1);
        pair_cycles++;
        next_cnt++;
        if (next_cnt == window_start + half_size()) begin
          // Odd skips now and then, so that windows start on either half of a word
          window_start += 2 * half_size() + CP_SKIP + int'($urandom_range(1));
          next_cnt = window_start;
        end
      end
      #1;
    end
    rd_valid = 1'b0;
  end

  //--------------------------------------------------------------------------
  // Checkers
  int live_expected;
  int last_wr_cnt;
  int overflow_count;
  int overflow_wait_count;
  int loss_count;
  int compare_count;
  longint last_compare;
  bw_e last_compare_bw;
  int reads_checked;

  initial begin
    int cnt;
    int half;
    int accepted;
    live_expected = 0;
    last_wr_cnt = 0;
    overflow_count = 0;
    overflow_wait_count = 0;
    loss_count = 0;
    compare_count = 0;
    last_compare = 0;
    last_compare_bw = BW_80;
    reads_checked = 0;
    @(posedge clk iff rst_n);
    forever begin
      @(posedge clk);
      #0.5;
      if (s_tready !== 1'b1 || rd_ready !== 1'b1) begin
        fail("tready or read ready low outside reset");
      end

      // Both halves read while the input writes one of them
      if (u_dut.s1_valid_r && u_dut.live_valid_r) begin
        pair_write_cycles++;
      end

      // Live samples in order
      if (live.valid) begin
        if ($isunknown(
                live.cnt
            ) || int'(live.cnt) != live_expected || live.s !== samples[live_expected]) begin
          fail($sformatf(
               "live sample %0d: count %0d data %h, expected %h",
               live_expected,
               live.cnt,
               live.s,
               samples[live_expected]
               ));
        end
        live_expected++;
        checks++;
      end

      // Written count: monotonic, close behind the input
      if ($isunknown(
              wr_cnt
          ) || int'(wr_cnt) < last_wr_cnt || int'(wr_cnt) > sent ||
              sent - int'(wr_cnt) > WR_CNT_LAG_MAX) begin
        fail($sformatf("wr_cnt %0d with %0d samples accepted", wr_cnt, sent));
      end
      last_wr_cnt = int'(wr_cnt);

      // Read data INGRESS_RD_LAT cycles after the request
      if (rd_data_valid) begin
        if (pending_cnt.size() == 0) begin
          fail("read data with no request");
        end else begin
          cnt = pending_cnt.pop_front();
          half = pending_half.pop_front();
          accepted = pending_cycle.pop_front();
          if (cycle - accepted != int'(INGRESS_RD_LAT)) begin
            fail($sformatf("read of %0d took %0d cycles", cnt, cycle - accepted));
          end
          if (rd_data[0] !== samples[cnt] || rd_data[1] !== samples[cnt+half]) begin
            fail($sformatf(
                 "read of pair %0d, %0d gave %h %h, expected %h %h",
                 cnt,
                 cnt + half,
                 rd_data[0],
                 rd_data[1],
                 samples[cnt],
                 samples[cnt+half]
                 ));
          end
          reads_checked++;
          checks++;
        end
      end

      // Overflow against the rule, by the count of accepted samples. An unknown
      // pulse counts, so that the pulse counts fail on it.
      if (overflow !== 1'b0) begin
        overflow_count++;
        if (!overflow_phase || sent < keep_base + OVERFLOW_LIMIT
            || sent > keep_base + OVERFLOW_LIMIT + 3) begin
          fail($sformatf("overflow at %0d samples, kept sample %0d", sent, keep_cnt));
        end
        checks++;
      end
      if (overflow_wait !== 1'b0) begin
        overflow_wait_count++;
        if (!overflow_phase || sent < int'(wait_cnt) + OVERFLOW_LIMIT
            || sent > int'(wait_cnt) + OVERFLOW_LIMIT + 3) begin
          fail($sformatf("waiting overflow at %0d samples, waiting sample %0d", sent, wait_cnt));
        end
        checks++;
      end

      // Every compare names the last sample of its window, one sub-block
      // after the previous compare under the same carrier
      if (loss_check !== 1'b0) begin
        if (compare_count > 0 && last_compare_bw == carrier.bw
            && longint'(loss_cnt) != last_compare + longint'(fft_size(
                carrier.bw
            ) / 8)) begin
          fail($sformatf("window compare on sample %0d, the previous on %0d", loss_cnt, last_compare
               ));
        end
        compare_count++;
        last_compare = longint'(loss_cnt);
        last_compare_bw = carrier.bw;
        checks++;
      end

      // Signal loss first at the golden sub-block boundary, and then on
      // every later window below the limit
      if (sig_loss !== 1'b0) begin
        if (loss_check !== 1'b1) fail("signal loss without a window compare");
        if (loss_count == 0) begin
          if (sent < int'(events[7]) || sent > int'(events[7]) + LOSS_SLACK) begin
            fail($sformatf("signal loss at %0d samples, expected at %0d", sent, events[7]));
          end
          if (longint'(loss_cnt) != longint'(events[7]) - 1) begin
            fail($sformatf(
                 "first window below the limit ends on sample %0d, expected %0d",
                 loss_cnt,
                 events[7] - 1
                 ));
          end
        end
        loss_count++;
        checks++;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Finish
  initial begin
    real read_rate;
    while (!input_done) begin
      @(posedge clk);
      if (cycle > int'(WATCHDOG_CYCLES)) begin
        $error("watchdog: %0d samples sent after %0d cycles", sent, cycle);
        $finish;
      end
    end
    if (overflow_count != 1 || overflow_wait_count != 1 || loss_count < 2) begin
      fail($sformatf(
           "%0d overflow, %0d waiting overflow and %0d loss pulses, expected one, one and several",
           overflow_count,
           overflow_wait_count,
           loss_count
           ));
    end
    read_rate = (wanted_cycles == 0) ? 0.0 : real'(granted_cycles) / real'(wanted_cycles);
    $display(
        "feeder: %0d pairs checked, %0d of %0d requests granted while behind (%0.4f), %0d reads in write cycles",
        reads_checked, granted_cycles, wanted_cycles, read_rate, pair_write_cycles);
    if (wanted_cycles < 2000 || granted_cycles != wanted_cycles) begin
      fail("a pair read was held off while the feeder was behind");
    end
    if (pair_write_cycles < 1000) begin
      fail("too few pair reads in cycles with a write");
    end
    if (checks == 0 || reads_checked == 0) begin
      $error("no checks ran");
    end else if (errors == 0) begin
      $display("PASS tb_ane_ingress: %0d checks", checks);
    end
    $finish;
  end

endmodule
