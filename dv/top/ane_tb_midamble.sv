// Midamble monitor: weight time of every midamble pass, midamble counts and EVM per block
module ane_tb_midamble
  import ane_pkg::*;
  import ane_tb_pkg::*;
  import ane_tb_mid_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_s_tvalid,
  input  logic i_s_tready,
  input  logic [1:0][MID_CNT_W-1:0] i_mid_done,
  input  logic i_rpt_tvalid,
  input  logic i_rpt_tready,
  input  logic [RPT_W-1:0] i_rpt_tdata,
  input  logic i_dbg_valid,
  input  logic [DBG_W-1:0] i_dbg_data
);

  localparam int unsigned PRINT_PASSES = 1;

  typedef struct {
    int index;
    int j;
  } mid_point_t;

  // Last sample of a midamble as accepted
  typedef struct {
    int pass;
    int index;
    int j;
    longint cycle;
    bit flagged;
  } mid_end_t;

  typedef struct {
    int ppdu;
    int reason;
    int count;
    longint sample;
  } mid_report_t;

  bit enabled;
  bit timing_checked;
  bit placed;
  string run_dir;
  mid_point_t end_at[longint];

  // Run state
  longint cycle;
  longint accepted;
  logic [1:0][MID_CNT_W-1:0] mid_done_r;
  mid_end_t ends[$];
  longint weight_cycles[longint];
  int weight_bank[longint];
  int stray_passes;
  mid_report_t reports[$];
  bit reports_checked;
  int reported_total;
  int received_total;

  // Tap sums per block of data symbols
  real design_error[int];
  real model_error[int];
  real ideal_power[int];
  int last_symbol[int];

  initial begin
    enabled = $test$plusargs("TARGETS");
    timing_checked = !$test$plusargs("TARGETS_TIMING_REPORT");
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    placed = 1'b0;
    cycle = 0;
  end

  function automatic longint pass_key(int pass, int index, int j);
    return (longint'(pass) * 256 + longint'(index)) * 64 + longint'(j);
  endfunction

  function automatic longint symbol_period(int index);
    return (fft_points(index) + cp_samples(index)) * 9 / longint'(2 << int'(ppdu_bw(index)));
  endfunction

  // A PPDU whose header is rejected or never decoded runs no midamble pass
  function automatic bit header_taken(int index);
    return !(ppdu_table[index].reason inside {REASON_CRC, REASON_RANGE, REASON_TIMEOUT});
  endfunction

  function automatic void place_points();
    int n_mid;
    foreach (ppdu_table[i]) begin
      if (!header_taken(i)) continue;
      n_mid = mid_symbols(i);
      for (int j = 1; j <= midamble_count(i); j++)
        end_at[from_t0(i, mid_first(i, j, n_mid - 1) + 5 * fft_points(i) / 4 - 1)] =
            '{index: i, j: j};
    end
    placed = 1'b1;
  endfunction

  function automatic void take_sample();
    int pass;
    longint position;
    mid_point_t point;
    pass = (samples_per_pass > 0) ? int'(accepted / samples_per_pass) : 0;
    position = (samples_per_pass > 0) ? accepted % samples_per_pass : accepted;
    if (end_at.exists(position)) begin
      point = end_at[position];
      ends.push_back('{pass: pass, index: point.index, j: point.j, cycle: cycle, flagged: 1'b0});
    end
    accepted++;
  endfunction

  // A midamble pass of bank b raised its count to j. It belongs to the latest
  // midamble j whose last sample has arrived and that has no pass yet.
  function automatic void take_pass(int bank, int j);
    longint key;
    for (int k = ends.size() - 1; k >= 0; k--) begin
      if (ends[k].j != j || ends[k].flagged) continue;
      ends[k].flagged = 1'b1;
      key = pass_key(ends[k].pass, ends[k].index, j);
      weight_cycles[key] = cycle - ends[k].cycle;
      weight_bank[key] = bank;
      return;
    end
    stray_passes++;
    $display("targets: midamble pass %0d of bank %0d at cycle %0d follows no midamble", j, bank,
             cycle);
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (enabled && !i_rst_n) begin
      accepted = 0;
      mid_done_r <= '0;
      ends.delete();
      weight_cycles.delete();
      weight_bank.delete();
      stray_passes = 0;
      if (!placed && case_loaded) place_points();
    end else if (enabled) begin
      if (i_s_tvalid && i_s_tready) take_sample();
      for (int b = 0; b < 2; b++) begin
        if (i_mid_done[b] == mid_done_r[b] + 1'b1) begin
          take_pass(b, int'(i_mid_done[b]));
        end else if (i_mid_done[b] != mid_done_r[b] && i_mid_done[b] != '0) begin
          check(0, $sformatf("targets: midamble count of bank %0d went from %0d to %0d, cycle %0d",
                             b, mid_done_r[b], i_mid_done[b], cycle));
        end
      end
      mid_done_r <= i_mid_done;
    end
  end

  // Reports, judged at the end when every PPDU number is placed
  always @(posedge i_clk) begin
    report_t report;
    if (!i_rst_n) begin
      reports.delete();
    end else if (i_rpt_tvalid && i_rpt_tready) begin
      report = report_t'(i_rpt_tdata);
      reports.push_back('{ppdu: int'(report.ppdu), reason: int'(report.reason),
                          count: int'(report.mid_count), sample: samples_played});
    end
  end

  // Equalized DATA tones of received PPDUs, by block of data symbols
  always @(posedge i_clk) begin
    dbg_t record;
    int index;
    int block;
    bit [31:0] key;
    eq_exp_t expected;
    real ideal_i, ideal_q;
    if (i_rst_n && i_dbg_valid && summary.exists("evm_blocks")) begin
      record = dbg_t'(i_dbg_data);
      index = case_index(int'(record.ppdu));
      key = eq_key(index, int'(KIND_DATA), int'(record.dsym), int'($signed(record.tone)));
      if (kind_e'(record.kind) == KIND_DATA && reason_allowed(index, REASON_OK)
          && eq_table.exists(key)) begin
        expected = eq_table[key];
        block = int'(record.dsym) / BLOCK_SYMBOLS;
        if (!ideal_power.exists(block)) begin
          design_error[block] = 0.0;
          model_error[block] = 0.0;
          ideal_power[block] = 0.0;
          last_symbol[block] = 0;
        end
        if (int'(record.dsym) > last_symbol[block]) last_symbol[block] = int'(record.dsym);
        for (int i = 0; i < ppdu_table[index].n_ss; i++) begin
          ideal_i = real'($signed(expected.ideal[2*i]));
          ideal_q = real'($signed(expected.ideal[2*i+1]));
          design_error[block] += (real'($signed(record.x[i].re)) - ideal_i) ** 2
                               + (real'($signed(record.x[i].im)) - ideal_q) ** 2;
          model_error[block] += (real'($signed(expected.x[2*i])) - ideal_i) ** 2
                              + (real'($signed(expected.x[2*i+1])) - ideal_q) ** 2;
          ideal_power[block] += ideal_i ** 2 + ideal_q ** 2;
        end
      end
    end
  end

  // Midambles that the feeder can have taken by a sample position: the window
  // before a midamble's last MID symbol must have ended
  function automatic int taken_by(int index, int pass, longint sample);
    longint position;
    int count;
    position = sample - longint'(pass) * samples_per_pass;
    count = 0;
    for (int j = 1; j <= midamble_count(index); j++)
      if (from_t0(index, mid_before_last(index, j)) < position) count = j;
    return count;
  endfunction

  function automatic void check_reports();
    int index;
    int pass;
    int expected;
    string bound;
    if (reports_checked) return;
    reports_checked = 1'b1;
    reported_total = 0;
    received_total = 0;
    foreach (reports[k]) begin
      index = case_index(reports[k].ppdu);
      pass = case_pass(reports[k].ppdu);
      reported_total += reports[k].count;
      if (reports[k].reason == REASON_OK) begin
        expected = midamble_count(index);
        received_total += reports[k].count;
        check(reports[k].count == expected,
              $sformatf("report of PPDU %0d: mid_count %0d, expected %0d", reports[k].ppdu,
                        reports[k].count, expected));
      end else if (reports[k].reason inside {REASON_CRC, REASON_RANGE, REASON_TIMEOUT}) begin
        expected = 0;
        check(reports[k].count == 0,
              $sformatf("report of PPDU %0d: mid_count %0d after reason %0d", reports[k].ppdu,
                        reports[k].count, reports[k].reason));
      end else begin
        expected = taken_by(index, pass, reports[k].sample);
        check(reports[k].count <= expected,
              $sformatf("report of PPDU %0d: mid_count %0d after reason %0d, at most %0d by the report's time",
                        reports[k].ppdu, reports[k].count, reports[k].reason, expected));
      end
      bound = "expected";
      if (reports[k].reason inside {REASON_OVERFLOW, REASON_SIG_LOSS}) bound = "at most";
      if (reports[k].count != 0 || midamble_count(index) != 0)
        $display("midambles: PPDU %0d (case PPDU %0d pass %0d) reason %0d, mid_count %0d, %s %0d",
                 reports[k].ppdu, index, pass, reports[k].reason, reports[k].count, bound,
                 expected);
    end
  endfunction

  // Every PPDU of the run ended with the reason of its line
  function automatic bit outcomes_as_listed();
    for (int pass = 0; pass < play_repeat; pass++)
      foreach (ppdu_table[i]) if (expected_outcome(i, pass) != ppdu_table[i].reason) return 0;
    return 1;
  endfunction

  // CNT_MIDAMBLE at the end of the run. It counts what the reports count, so
  // it equals their sum when no report was dropped, and the received PPDUs'
  // share equals the model's when every PPDU ended as listed.
  function automatic void check_counter(logic [31:0] value, bit all_reported);
    int model;
    check_reports();
    $display("midambles: CNT_MIDAMBLE %0d, reports %0d, received PPDUs %0d, model %s", value,
             reported_total, received_total,
             summary.exists("midambles") ? $sformatf("%0d", summary_int("midambles", 0) * play_repeat)
                                         : "none");
    if (all_reported)
      check(value == 32'(reported_total),
            $sformatf("CNT_MIDAMBLE %0d, the reports count %0d", value, reported_total));
    else
      check(value >= 32'(reported_total),
            $sformatf("CNT_MIDAMBLE %0d below the reports' %0d", value, reported_total));
    model = summary_int("midambles", 0) * play_repeat;
    if (all_reported && outcomes_as_listed())
      check(received_total == model,
            $sformatf("received PPDUs count %0d midambles, the model %0d", received_total, model));
  endfunction

  function automatic void report_blocks();
    int fd;
    int blocks;
    string without;
    blocks = summary_int("evm_blocks", 0);
    check(ideal_power.num() == blocks,
          $sformatf("blocks: %0d blocks of DATA tones on the tap, the model has %0d",
                    ideal_power.num(), blocks));
    fd = $fopen({run_dir, "/blocks.txt"}, "w");
    foreach (ideal_power[b]) begin
      without = summary.exists($sformatf("evm_nomid_block%0d_db", b))
          ? $sformatf("%0.2f", summary[$sformatf("evm_nomid_block%0d_db", b)]) : "-";
      $display("blocks: symbols %0d to %0d: design %0.2f dB, model %0.2f dB (%0.2f dB within 16 bits), model with the preamble's weights %s dB",
               b * BLOCK_SYMBOLS, last_symbol[b], db10(design_error[b], ideal_power[b]),
               summary[$sformatf("evm_block%0d_db", b)], db10(model_error[b], ideal_power[b]),
               without);
      if (fd != 0)
        $fdisplay(fd, "%0d %0d %0.2f %0.2f %0.2f %s", b * BLOCK_SYMBOLS, last_symbol[b],
                  db10(design_error[b], ideal_power[b]), summary[$sformatf("evm_block%0d_db", b)],
                  db10(model_error[b], ideal_power[b]), without);
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // Weight time of every midamble of every received PPDU
  function automatic void report_timing();
    longint key;
    longint weight;
    longint worst;
    int ppdu;
    int dut_number;
    $display("targets: %0d midamble passes, %0d without a midamble", weight_cycles.num(),
             stray_passes);
    check(stray_passes == 0,
          $sformatf("targets: %0d midamble passes follow no midamble", stray_passes));
    for (int pass = 0; pass < play_repeat; pass++) begin
      foreach (ppdu_table[i]) begin
        if (expected_outcome(i, pass) != REASON_OK || midamble_count(i) == 0) continue;
        dut_number = -1;
        foreach (ppdu_index[number])
          if (ppdu_index[number] == i && ppdu_pass[number] == pass) dut_number = number;
        worst = -1;
        for (int j = 1; j <= midamble_count(i); j++) begin
          key = pass_key(pass, i, j);
          weight = weight_cycles.exists(key) ? weight_cycles[key] : -1;
          check(weight >= 0, $sformatf("targets: PPDU %0d of pass %0d midamble %0d has no pass",
                                       i, pass, j));
          if (weight < 0) continue;
          if (pass < PRINT_PASSES)
            $display("targets: PPDU %0d pass %0d midamble %0d: weight time %0d cycles, limit %0d",
                     i, pass, j, weight, symbol_period(i));
          if (timing_checked)
            check(weight <= symbol_period(i),
                  $sformatf("targets: PPDU %0d of pass %0d midamble %0d: weight time %0d above %0d",
                            i, pass, j, weight, symbol_period(i)));
          if (dut_number >= 0)
            check(weight_bank[key] == dut_number % 2,
                  $sformatf("targets: PPDU %0d of pass %0d is number %0d, midamble %0d on bank %0d",
                            i, pass, dut_number, j, weight_bank[key]));
          if (weight > worst) worst = weight;
        end
        $display("targets: PPDU %0d pass %0d CP 1/%0d: %0d midambles, worst weight time %0d, limit %0d",
                 i, pass, 16 >> ppdu_table[i].cp, midamble_count(i), worst, symbol_period(i));
      end
    end
  endfunction

  function automatic void report();
    check_reports();
    if (summary.exists("evm_blocks")) report_blocks();
    if (enabled) report_timing();
  endfunction

endmodule
