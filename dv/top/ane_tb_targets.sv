// Target monitor: weight times, latency per data symbol and soft bits delivered
module ane_tb_targets
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_s_tvalid,
  input  logic i_s_tready,
  input  logic i_llr_tvalid,
  input  logic i_llr_tready,
  input  logic [LLR_USER_W-1:0] i_llr_tuser,
  input  logic i_hdr_req_tvalid,
  input  logic i_hdr_req_tready,
  input  logic i_hdr_req_tlast,
  input  logic [1:0] i_hdr_done,
  input  logic [1:0] i_mimo_done
);

  localparam longint CYCLES_PER_US = 360;
  localparam int unsigned SLOTS_PER_PPDU = 1024;
  localparam int unsigned PRINT_SYMBOLS_PASSES = 1;
  localparam int LTF2_SLOT = -3;
  localparam int HDR_SLOT = -2;
  localparam int MLTF4_SLOT = -1;
  localparam longint SYMBOL_WRONG_FLOOR = 4;

  // Sample positions of interest within one pass
  typedef struct {
    int index;
    int dsym;
  } point_t;

  bit enabled;
  bit timing_checked;
  bit latency_checked;
  bit placed;
  string run_dir;
  point_t point_at[longint];

  // Run state
  longint cycle;
  longint accepted;
  longint dropped;
  logic [1:0] hdr_done_r;
  logic [1:0] mimo_done_r;
  logic rst_n_r;
  longint last_ltf_key;
  longint last_hdr_key;
  longint request_cycle[longint];
  longint last_mltf_key;
  longint sample_cycle[longint];
  longint beat_cycle[longint];
  int beats[longint];
  longint weight_cycles[longint];
  int weight_bank[longint];
  longint header_cycle[longint];
  int header_bank[longint];
  int stray_flags;
  int stray_header_flags;

  // Wrong sure signs per compared symbol and stream
  int symbol_per_mille;
  int symbols_seen;
  longint mismatches_seen;
  longint sure_seen;
  int symbol_groups;
  int symbol_failures;
  longint worst_group_wrong;
  longint worst_group_sure;

  // Off unless +TARGETS. +TARGETS_TIMING_REPORT prints the timing figures
  // without checking them, +TARGETS_LATENCY_REPORT only the latency.
  // +SYMBOL_SURE_PER_MILLE=n bounds the wrong sure signs of each symbol and
  // stream, so that tones overwritten in one symbol are not lost in the total.
  initial begin
    enabled = $test$plusargs("TARGETS");
    timing_checked = !$test$plusargs("TARGETS_TIMING_REPORT");
    latency_checked = timing_checked && !$test$plusargs("TARGETS_LATENCY_REPORT");
    if (!$value$plusargs("SYMBOL_SURE_PER_MILLE=%d", symbol_per_mille)) symbol_per_mille = 0;
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    placed = 1'b0;
    cycle = 0;
  end

  function automatic longint point_key(int pass, int index, int dsym);
    return (longint'(pass) * 256 + longint'(index)) * SLOTS_PER_PPDU + longint'(dsym - LTF2_SLOT);
  endfunction

  function automatic longint ppdu_key(int pass, int index);
    return point_key(pass, index, MLTF4_SLOT);
  endfunction

  // Numerology of one PPDU of the case
  function automatic longint fft_points(int index);
    return longint'(fft_size(ppdu_bw(index)));
  endfunction

  function automatic longint cp_samples(int index);
    return longint'(cp_len(cp_e'(ppdu_table[index].cp), ppdu_bw(index)));
  endfunction

  function automatic longint symbol_period(int index);
    longint samples_per_9;
    samples_per_9 = longint'(2 << int'(ppdu_bw(index)));
    return (fft_points(index) + cp_samples(index)) * 9 / samples_per_9;
  endfunction

  function automatic longint weight_limit(int index);
    return symbol_period(index);
  endfunction

  function automatic longint latency_limit(int index);
    return 2 * symbol_period(index) + CYCLES_PER_US;
  endfunction

  function automatic string cp_name(int index);
    case (ppdu_table[index].cp)
      0: return "1/16";
      1: return "1/8";
      default: return "1/4";
    endcase
  endfunction

  function automatic int bw_mhz(int index);
    return 80 << int'(ppdu_bw(index));
  endfunction

  // Field ends from T0, stretched by the sampling offset that the PPDU's last
  // sample shows, since the case only carries T0 and the last sample
  function automatic longint from_t0(int index, longint offset);
    longint n;
    longint ppdu_end;
    real stretch;
    n = fft_points(index);
    ppdu_end = 2 * n + 25 * n / 4 + ane_tb_mid_pkg::payload_samples(index);
    stretch = real'(ppdu_table[index].last + 1 - ppdu_table[index].t0) / real'(ppdu_end);
    return ppdu_table[index].t0 + longint'(real'(offset) * stretch);
  endfunction

  function automatic longint ltf2_last(int index);
    return from_t0(index, 2 * fft_points(index) - 1);
  endfunction

  function automatic longint hdr_last(int index);
    return from_t0(index, 13 * fft_points(index) / 4 - 1);
  endfunction

  function automatic longint mltf4_last(int index);
    longint n;
    n = fft_points(index);
    return from_t0(index, 2 * n + 5 * n + n / 4 + n - 1);
  endfunction

  function automatic longint data_last(int index, int dsym);
    longint n;
    longint c;
    n = fft_points(index);
    c = cp_samples(index);
    return from_t0(index, 2 * n + 25 * n / 4 + c + n - 1 + longint'(dsym) * (n + c)
                   + longint'(ane_tb_mid_pkg::midambles_before(index, dsym))
                   * ane_tb_mid_pkg::midamble_samples(index));
  endfunction

  function automatic void place_points();
    foreach (ppdu_table[i]) begin
      point_at[ltf2_last(i)] = '{index: i, dsym: LTF2_SLOT};
      point_at[hdr_last(i)] = '{index: i, dsym: HDR_SLOT};
      point_at[mltf4_last(i)] = '{index: i, dsym: MLTF4_SLOT};
      for (int d = 0; d < ppdu_table[i].n_sym; d++)
        point_at[data_last(i, d)] = '{index: i, dsym: d};
    end
    placed = 1'b1;
  endfunction

  // Sample side: pass and position of every accepted sample
  function automatic void take_sample();
    int pass;
    longint position;
    point_t point;
    pass = (samples_per_pass > 0) ? int'(accepted / samples_per_pass) : 0;
    position = (samples_per_pass > 0) ? accepted % samples_per_pass : accepted;
    if (point_at.exists(position)) begin
      point = point_at[position];
      sample_cycle[point_key(pass, point.index, point.dsym)] = cycle;
      if (point.dsym == LTF2_SLOT) last_ltf_key = ppdu_key(pass, point.index);
      if (point.dsym == HDR_SLOT) last_hdr_key = ppdu_key(pass, point.index);
      if (point.dsym == MLTF4_SLOT) last_mltf_key = ppdu_key(pass, point.index);
    end
    accepted++;
  endfunction

  // Weight side: a rising MIMO-pass flag belongs to the latest MLTF4
  function automatic void take_flag(int bank);
    if (last_mltf_key < 0 || weight_cycles.exists(last_mltf_key)) begin
      stray_flags++;
      $display("targets: MIMO-pass flag of bank %0d at cycle %0d follows no new MLTF4", bank,
               cycle);
      return;
    end
    weight_cycles[last_mltf_key] = cycle - sample_cycle[last_mltf_key];
    weight_bank[last_mltf_key] = bank;
  endfunction

  // A rising header-pass flag belongs to the latest LTF2
  function automatic void take_header_flag(int bank);
    if (last_ltf_key < 0 || header_cycle.exists(last_ltf_key)) begin
      stray_header_flags++;
      $display("targets: header-pass flag of bank %0d at cycle %0d follows no new LTF2", bank,
               cycle);
      return;
    end
    header_cycle[last_ltf_key] = cycle;
    header_bank[last_ltf_key] = bank;
  endfunction

  // Soft-bit side: beats per symbol and the beat that ends the last stream
  function automatic void take_beat(llr_user_t user);
    int index;
    int pass;
    longint key;
    if (user.abort) return;
    index = case_index(int'(user.ppdu));
    pass = case_pass(int'(user.ppdu));
    key = point_key(pass, index, int'(user.dsym));
    beats[key] = beats.exists(key) ? beats[key] + 1 : 1;
    if (user.last_beat && int'(user.stream) == ppdu_table[index].n_ss - 1) beat_cycle[key] = cycle;
  endfunction

  // The soft-bit comparison adds to the package's counts. Two compares can
  // land between two of these samples, so a group is one or more symbols.
  function automatic void take_compare();
    longint wrong;
    longint sure;
    if (symbols_compared == symbols_seen) return;
    wrong = sure_mismatches - mismatches_seen;
    sure = sure_bits_checked - sure_seen;
    symbol_groups++;
    if (wrong * 1000 > longint'(symbol_per_mille) * sure + SYMBOL_WRONG_FLOOR * 1000) begin
      symbol_failures++;
      check(0, $sformatf("targets: %0d of %0d sure soft bits of a symbol wrong, cycle %0d", wrong,
                         sure, cycle));
    end
    if (wrong * worst_group_sure > worst_group_wrong * sure || worst_group_sure == 0) begin
      worst_group_wrong = wrong;
      worst_group_sure = sure;
    end
    symbols_seen = symbols_compared;
    mismatches_seen = sure_mismatches;
    sure_seen = sure_bits_checked;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    rst_n_r <= i_rst_n;
    if (enabled && symbol_per_mille > 0) begin
      if (!i_rst_n) begin
        symbols_seen = symbols_compared;
        mismatches_seen = sure_mismatches;
        sure_seen = sure_bits_checked;
      end else begin
        take_compare();
      end
    end
    if (enabled && !i_rst_n) begin
      accepted = 0;
      dropped = 0;
      hdr_done_r <= '0;
      mimo_done_r <= '0;
      last_ltf_key = -1;
      last_hdr_key = -1;
      request_cycle.delete();
      last_mltf_key = -1;
      stray_flags = 0;
      stray_header_flags = 0;
      sample_cycle.delete();
      beat_cycle.delete();
      beats.delete();
      weight_cycles.delete();
      weight_bank.delete();
      header_cycle.delete();
      header_bank.delete();
      if (!placed && case_loaded) place_points();
    end else if (enabled) begin
      if (i_s_tvalid && i_s_tready) take_sample();

      // The ready comes from a flop, so it is still low in the first cycle
      // after reset, where the front end holds its sample
      if (i_s_tvalid && !i_s_tready && rst_n_r) dropped++;
      for (int b = 0; b < 2; b++) if (i_hdr_done[b] && !hdr_done_r[b]) take_header_flag(b);
      // The last beat of a header request belongs to the latest HDR
      if (i_hdr_req_tvalid && i_hdr_req_tready && i_hdr_req_tlast && last_hdr_key >= 0
          && !request_cycle.exists(last_hdr_key))
        request_cycle[last_hdr_key] = cycle;
      for (int b = 0; b < 2; b++) if (i_mimo_done[b] && !mimo_done_r[b]) take_flag(b);
      hdr_done_r <= i_hdr_done;
      mimo_done_r <= i_mimo_done;
      if (i_llr_tvalid && i_llr_tready) take_beat(llr_user_t'(i_llr_tuser));
    end
  end

  // Block's PPDU number of a case PPDU, -1 if it made no header request
  function automatic int dut_ppdu(int pass, int index);
    foreach (ppdu_index[ppdu])
      if (ppdu_index[ppdu] == index && ppdu_pass[ppdu] == pass) return ppdu;
    return -1;
  endfunction

  // Catch-up after the case's decoder stall: the symbols from the worst
  // latency until the latency is back within CATCH_UP_CYCLES of data symbol
  // 0's, which the stall cases leave before the stall
  localparam longint CATCH_UP_CYCLES = 4;
  longint symbol_latency[$];

  function automatic void report_catch_up(int index, int worst);
    int back;
    if (worst < 0 || symbol_latency.size() == 0) return;
    back = -1;
    for (int d = worst + 1; d < symbol_latency.size(); d++)
      if (back < 0 && symbol_latency[d] >= 0
          && symbol_latency[d] <= symbol_latency[0] + CATCH_UP_CYCLES)
        back = d;
    if (back < 0)
      $display("targets: PPDU %0d catch-up: latency %0d at symbol %0d, still %0d at the last symbol, %0d before the stall",
               index, symbol_latency[worst], worst, symbol_latency[$], symbol_latency[0]);
    else
      $display("targets: PPDU %0d catch-up: latency %0d at symbol %0d, back to %0d at symbol %0d, %0d symbols or %0d cycles later",
               index, symbol_latency[worst], worst, symbol_latency[back], back, back - worst,
               longint'(back - worst) * symbol_period(index));
  endfunction

  // Report and checks at the end of the run
  function automatic void report();
    int fd;
    longint key;
    longint weight;
    longint header;
    longint margin;
    longint ltf_key;
    longint hdr_key;
    longint latency;
    longint worst_latency;
    int worst_symbol;
    int expected_beats;
    int ppdu;
    longint limit;
    bit received;
    bit bits_complete;

    if (!enabled) return;
    fd = $fopen({run_dir, "/targets.txt"}, "w");
    $display("targets: %0d samples accepted, %0d dropped, %0d per pass, %0d passes", accepted,
             dropped, samples_per_pass, play_repeat);
    check(dropped == 0, $sformatf("targets: %0d samples dropped", dropped));
    check(samples_per_pass > 0 && accepted == samples_per_pass * play_repeat,
          $sformatf("targets: %0d samples accepted, expected %0d x %0d", accepted,
                    samples_per_pass, play_repeat));
    check(stray_flags == 0,
          $sformatf("targets: %0d MIMO-pass flags without an MLTF4", stray_flags));
    check(stray_header_flags == 0,
          $sformatf("targets: %0d header-pass flags without an LTF2", stray_header_flags));
    if (symbol_per_mille > 0) begin
      $display("targets: %0d symbol groups compared, %0d above %0d per mille plus %0d, worst %0d of %0d sure soft bits",
               symbol_groups, symbol_failures, symbol_per_mille, SYMBOL_WRONG_FLOOR,
               worst_group_wrong, worst_group_sure);
      check(symbol_groups > 0, "targets: no symbol compared for the per-symbol bound");
    end

    for (int pass = 0; pass < play_repeat; pass++) begin
      foreach (ppdu_table[i]) begin
        key = ppdu_key(pass, i);
        received = expected_outcome(i, pass) == REASON_OK;
        ppdu = dut_ppdu(pass, i);

        // Weight time
        weight = weight_cycles.exists(key) ? weight_cycles[key] : -1;
        limit = weight_limit(i);
        if (received) begin
          check(weight >= 0, $sformatf("targets: PPDU %0d of pass %0d has no MIMO-pass flag", i,
                                       pass));
          if (weight >= 0 && ppdu >= 0)
            check(weight_bank[key] == ppdu % 2,
                  $sformatf("targets: PPDU %0d of pass %0d is number %0d but raised bank %0d",
                            i, pass, ppdu, weight_bank[key]));
        end
        if (weight < 0) begin
          $display("targets: PPDU %0d pass %0d %0d MHz CP %s: no weight time", i, pass, bw_mhz(i),
                   cp_name(i));
        end else begin
          $display("targets: PPDU %0d pass %0d %0d MHz CP %s: weight time %0d cycles, limit %0d",
                   i, pass, bw_mhz(i), cp_name(i), weight, limit);
          if (timing_checked)
            check(weight <= limit,
                  $sformatf("targets: PPDU %0d of pass %0d: weight time %0d cycles above %0d",
                            i, pass, weight, limit));
        end

        // Header-pass time, and its margin to the HDR's last sample
        ltf_key = point_key(pass, i, LTF2_SLOT);
        hdr_key = point_key(pass, i, HDR_SLOT);
        header = -1;
        margin = 0;
        if (header_cycle.exists(key) && sample_cycle.exists(ltf_key)
            && sample_cycle.exists(hdr_key)) begin
          header = header_cycle[key] - sample_cycle[ltf_key];
          margin = sample_cycle[hdr_key] - header_cycle[key];
        end
        if (received) begin
          check(header >= 0, $sformatf("targets: PPDU %0d of pass %0d has no header-pass flag", i,
                                       pass));
          if (header >= 0 && ppdu >= 0)
            check(header_bank[key] == ppdu % 2,
                  $sformatf("targets: PPDU %0d of pass %0d is number %0d but header bank %0d", i,
                            pass, ppdu, header_bank[key]));
        end
        if (header < 0) begin
          $display("targets: PPDU %0d pass %0d %0d MHz CP %s: no header time", i, pass, bw_mhz(i),
                   cp_name(i));
        end else begin
          // Printed only: the specification bounds the header request that
          // follows, not the pass, and a late flag shows as a negative margin
          $display("targets: PPDU %0d pass %0d %0d MHz CP %s: header time %0d cycles, HDR margin %0d",
                   i, pass, bw_mhz(i), cp_name(i), header, margin);
        end
        if (request_cycle.exists(key) && sample_cycle.exists(hdr_key))
          $display("targets: PPDU %0d pass %0d %0d MHz: header request ends %0d cycles after the HDR",
                   i, pass, bw_mhz(i), request_cycle[key] - sample_cycle[hdr_key]);
        if (!received) continue;

        // Latency and soft bits of every data symbol
        limit = latency_limit(i);
        expected_beats = ppdu_table[i].n_ss
            * beats_per_symbol(data_bits(ppdu_bw(i), ppdu_table[i].modulation));
        worst_latency = -1;
        worst_symbol = -1;
        bits_complete = 1'b1;
        symbol_latency.delete();
        for (int d = 0; d < ppdu_table[i].n_sym; d++) begin
          key = point_key(pass, i, d);
          latency = (beat_cycle.exists(key) && sample_cycle.exists(key))
              ? beat_cycle[key] - sample_cycle[key] : -1;
          if (pass < PRINT_SYMBOLS_PASSES)
            $display("targets: PPDU %0d pass %0d symbol %0d: latency %0d cycles, limit %0d", i,
                     pass, d, latency, limit);
          check(latency >= 0, $sformatf("targets: PPDU %0d of pass %0d symbol %0d: no last beat",
                                        i, pass, d));
          if (latency_checked)
            check(latency <= limit,
                  $sformatf("targets: PPDU %0d of pass %0d symbol %0d: latency %0d above %0d",
                            i, pass, d, latency, limit));
          check(beats.exists(key) && beats[key] == expected_beats,
                $sformatf("targets: PPDU %0d of pass %0d symbol %0d: %0d beats, expected %0d", i,
                          pass, d, beats.exists(key) ? beats[key] : 0, expected_beats));
          if (!beats.exists(key) || beats[key] != expected_beats) bits_complete = 1'b0;
          if (latency > worst_latency) begin
            worst_latency = latency;
            worst_symbol = d;
          end
          symbol_latency.push_back(latency);
        end
        $display("targets: PPDU %0d pass %0d: worst latency %0d at symbol %0d, limit %0d, %s",
                 i, pass, worst_latency, worst_symbol, limit,
                 bits_complete ? "soft bits complete" : "soft bits missing");
        if (summary.exists("llr_hold_at") && pass < PRINT_SYMBOLS_PASSES)
          report_catch_up(i, worst_symbol);
        if (fd != 0)
          $fdisplay(fd, "%0d %0d %0d %s %0d %0d %0d %0d %0d", i, pass, bw_mhz(i), cp_name(i),
                    ppdu_table[i].n_ss, weight, weight_limit(i), worst_latency, limit);
      end
    end
    if (fd != 0) $fclose(fd);
  endfunction

  // The MIMO pass of a PPDU ends after its header pass on the same bank, and
  // only a new PPDU on the bank clears the header-pass flag in between
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_mimo_after_header :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !enabled)
      $rose(i_mimo_done[b]) |-> i_hdr_done[b])
    else check(0, $sformatf("targets: MIMO-pass flag of bank %0d rose, header-pass flag low", b));
  end

endmodule
