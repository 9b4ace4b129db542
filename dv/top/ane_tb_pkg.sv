// Expected values, bookkeeping and air-interface helpers of the top-level testbench
package ane_tb_pkg;
  import ane_pkg::*;

  localparam int unsigned SOFT_MAX = 1856 * MAX_BITS;
  localparam int unsigned ERROR_PRINT_MAX = 20;
  localparam int unsigned RPT_FIFO_DEPTH = 4;

  // Header answer latency codes of ppdu.txt
  localparam int HDR_LATENCY_DEFAULT = 0;
  localparam int HDR_NO_ANSWER = -1;

  // Second outcome of ppdu.txt for a PPDU that may go undetected
  localparam int MAY_MISS = -2;

  // Report reasons
  localparam int REASON_OK = 0;
  localparam int REASON_CRC = 1;
  localparam int REASON_RANGE = 2;
  localparam int REASON_TIMEOUT = 3;
  localparam int REASON_OVERFLOW = 4;
  localparam int REASON_SIG_LOSS = 5;

  typedef bit [SOFT_MAX-1:0] soft_vec_t;

  // One line of ppdu.txt
  typedef struct packed {
    bit [47:0] hdr;
    int n_ss;
    int modulation;
    int cp;
    int n_sym;
    int ldpc;
    int reason;
    longint t0;
    longint last;
    int bw;
    int alt_reason;
    int hdr_latency;
  } ppdu_exp_t;

  // One line of report.txt
  typedef struct packed {
    int rssi_qdb;
    bit [3:0][31:0] snr_qdb;
    longint cfo;
    longint ltf_cnt;
    int t0_tol;
    int cfo_tol;
  } report_exp_t;

  // One line of llr.txt
  typedef struct packed {
    int n_bits;
    soft_vec_t tx;
    soft_vec_t sign;
    soft_vec_t sure;
    soft_vec_t saturated;
  } llr_exp_t;

  // One line of eq.txt, streams 0 to 3 as I and Q pairs
  typedef struct packed {
    bit [7:0][15:0] x;
    bit [7:0][15:0] ideal;
  } eq_exp_t;

  // Header decoder answers, for the report checks
  typedef struct packed {
    bit crc_ok;
    bit [HDR_INFO_W-1:0] info;
  } hdr_answer_t;

  // One line of track.txt: TRACK before the PPDU and in its middle (-1 for
  // none), the model's gated tones and how many of them lie near the gate
  typedef struct packed {
    longint word;
    longint during;
    longint skipped;
    longint near;
  } track_exp_t;

  // Case description
  real summary[string];
  track_exp_t track_table[$];
  ppdu_exp_t ppdu_table[$];
  report_exp_t report_table[int];
  llr_exp_t llr_table[bit [31:0]];
  eq_exp_t eq_table[bit [31:0]];
  bit case_loaded;

  // Run settings
  string case_dir;
  int play_repeat = 1;

  // Run state shared by the models
  longint samples_played;
  int ppdu_index[int];
  int ppdu_pass[int];
  bit hdr_requested[int];
  hdr_answer_t hdr_answers[int];
  longint samples_per_pass;
  int reports_seen;
  int ppdus_closed;
  int ppdus_aborted;
  int stale_answers;
  bit reported[int];
  longint report_sample[int];

  // Reasons reported where the case allows a second outcome, by pass and PPDU
  int outcome[longint];

  // Hard decisions against the model
  longint soft_bits_checked;
  longint sure_bits_checked;
  longint sure_mismatches;
  longint design_bit_errors;
  longint model_bit_errors;
  int symbols_compared;
  longint sat_bits_checked;
  longint sat_mismatches;

  // Debug tap sums
  real tap_error_power;
  real tap_ideal_power;
  real tap_model_power;
  real tap_hdr_error_power;
  real tap_hdr_ideal_power;
  longint tap_data_tones;
  longint tap_records;
  real tap_tail_error_power;
  real tap_tail_ideal_power;
  longint tap_tail_tones;
  int tap_cut_symbols[int];

  // Verdict
  int checks;
  int errors;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= ERROR_PRINT_MAX) $error("%s", message);
      else if (errors == ERROR_PRINT_MAX + 1) $display("further errors are counted, not printed");
    end
  endfunction

  // Keys of the expected tables
  function automatic bit [31:0] llr_key(int index, int kind, int dsym, int stream);
    return {8'(index), 3'(kind), 9'(dsym), 12'(stream)};
  endfunction

  function automatic bit [31:0] eq_key(int index, int kind, int dsym, int tone);
    return {8'(index), 3'(kind), 9'(dsym), 12'(tone)};
  endfunction

  function automatic int summary_int(string key, int fallback);
    if (!summary.exists(key)) return fallback;
    return int'(summary[key]);
  endfunction

  function automatic string case_file(string dir, string name);
    return {dir, "/", name};
  endfunction

  // File loading
  function automatic void load_summary(string dir);
    int fd;
    string key;
    real value;
    fd = $fopen(case_file(dir, "summary.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file(dir, "summary.txt"));
    while ($fscanf(fd, "%s %f", key, value) == 2) summary[key] = value;
    $fclose(fd);
  endfunction

  function automatic void load_ppdus(string dir);
    int fd;
    int index, n_ss, modulation, cp, n_sym, ldpc, reason, bw, alt_reason, hdr_latency;
    bit [47:0] hdr;
    longint t0, last;
    ppdu_exp_t entry;
    fd = $fopen(case_file(dir, "ppdu.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file(dir, "ppdu.txt"));
    while ($fscanf(fd, "%d %h %d %d %d %d %d %d %d %d %d %d %d", index, hdr, n_ss, modulation, cp,
                   n_sym, ldpc, reason, t0, last, bw, alt_reason, hdr_latency) == 13) begin
      if (index != ppdu_table.size()) $fatal(1, "ppdu.txt out of order at %0d", index);
      entry = '{hdr: hdr, n_ss: n_ss, modulation: modulation, cp: cp, n_sym: n_sym, ldpc: ldpc,
                reason: reason, t0: t0, last: last, bw: bw, alt_reason: alt_reason,
                hdr_latency: hdr_latency};
      ppdu_table.push_back(entry);
    end
    $fclose(fd);
  endfunction

  function automatic void load_reports(string dir);
    int fd;
    int index, rssi_qdb, snr0, snr1, snr2, snr3, t0_tol, cfo_tol;
    longint cfo, ltf_cnt;
    report_exp_t entry;
    fd = $fopen(case_file(dir, "report.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file(dir, "report.txt"));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", index, rssi_qdb, snr0, snr1, snr2, snr3,
                   cfo, ltf_cnt, t0_tol, cfo_tol) == 10) begin
      entry.rssi_qdb = rssi_qdb;
      entry.snr_qdb = {snr3, snr2, snr1, snr0};
      entry.cfo = cfo;
      entry.ltf_cnt = ltf_cnt;
      entry.t0_tol = t0_tol;
      entry.cfo_tol = cfo_tol;
      report_table[index] = entry;
    end
    $fclose(fd);
  endfunction

  function automatic void load_llrs(string dir);
    int fd;
    int index, kind, dsym, stream, n_bits;
    soft_vec_t tx, sign, sure, saturated;
    llr_exp_t entry;
    fd = $fopen(case_file(dir, "llr.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file(dir, "llr.txt"));
    while ($fscanf(fd, "%d %d %d %d %d %h %h %h %h", index, kind, dsym, stream, n_bits, tx, sign,
                   sure, saturated) == 9) begin
      entry.n_bits = n_bits;
      entry.tx = tx;
      entry.sign = sign;
      entry.sure = sure;
      entry.saturated = saturated;
      llr_table[llr_key(index, kind, dsym, stream)] = entry;
    end
    $fclose(fd);
  endfunction

  function automatic void load_eq(string dir);
    int fd;
    int index, kind, dsym, tone;
    int values[16];
    eq_exp_t entry;
    fd = $fopen(case_file(dir, "eq.txt"), "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file(dir, "eq.txt"));
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                   index, kind, dsym, tone, values[0], values[1], values[2], values[3],
                   values[4], values[5], values[6], values[7], values[8], values[9],
                   values[10], values[11], values[12], values[13], values[14],
                   values[15]) == 20) begin
      // The model saturates its tones to the tap's 16 bits, and this clamp
      // keeps any wider value of a case file in the tap's range
      for (int i = 0; i < 8; i++) begin
        entry.x[i] = 16'((values[i] > 32767) ? 32767 : (values[i] < -32768) ? -32768 : values[i]);
        entry.ideal[i] = 16'(values[8 + i]);
      end
      eq_table[eq_key(index, kind, dsym, tone)] = entry;
    end
    $fclose(fd);
  endfunction

  // track.txt comes only with cases that set the update. Without it the
  // testbench leaves TRACK at its reset value.
  function automatic void load_track(string dir);
    int fd;
    int index;
    longint word, during, skipped, near;
    fd = $fopen(case_file(dir, "track.txt"), "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%d %d %d %d %d", index, word, during, skipped, near) == 5) begin
      if (index != track_table.size()) $fatal(1, "track.txt out of order at %0d", index);
      track_table.push_back('{word: word, during: during, skipped: skipped, near: near});
    end
    $fclose(fd);
    if (track_table.size() != ppdu_table.size())
      $fatal(1, "track.txt has %0d lines for %0d PPDUs", track_table.size(), ppdu_table.size());
  endfunction

  function automatic void load_case(string dir);
    load_summary(dir);
    load_ppdus(dir);
    load_reports(dir);
    load_llrs(dir);
    load_eq(dir);
    load_track(dir);
    case_loaded = 1;
    $display("case %s: %0d PPDUs, %0d report lines, %0d soft-bit lines, %0d tap lines, %0d update lines",
             dir, ppdu_table.size(), report_table.num(), llr_table.num(), eq_table.num(),
             track_table.size());
  endfunction

  // Clear the per-reset run state
  function automatic void restart_run();
    hdr_answers.delete();
    ppdu_index.delete();
    ppdu_pass.delete();
    hdr_requested.delete();
    reports_seen = 0;
    ppdus_closed = 0;
    ppdus_aborted = 0;
    stale_answers = 0;
    reported.delete();
    report_sample.delete();
    outcome.delete();
  endfunction

  // PPDU number to case index. The header request places each PPDU: it is the
  // latest one sent whose T0 the front end has passed. Numbers without a request
  // fall back to counting, which holds while nothing is lost.
  function automatic void place_ppdu(int ppdu);
    longint position;
    int index;
    int pass;
    pass = (samples_per_pass > 0) ? int'(samples_played / samples_per_pass) : 0;
    position = (samples_per_pass > 0) ? samples_played % samples_per_pass : samples_played;
    index = -1;
    foreach (ppdu_table[i]) if (ppdu_table[i].t0 <= position) index = i;
    if (index < 0) begin
      index = ppdu_table.size() - 1;
      pass--;
    end
    ppdu_index[ppdu] = index;
    ppdu_pass[ppdu] = pass;
    hdr_requested[ppdu] = 1'b1;
    if (index != ppdu % ppdu_table.size() || pass != ppdu / ppdu_table.size())
      $display("PPDU number %0d is PPDU %0d of pass %0d", ppdu, index, pass);
  endfunction

  // A PPDU aborted before its header request is placed by its reported T0
  function automatic void place_by_t0(int ppdu, longint ltf_cnt);
    longint position;
    longint distance;
    longint best;
    int pass;
    pass = (samples_per_pass > 0) ? int'(ltf_cnt / samples_per_pass) : 0;
    position = (samples_per_pass > 0) ? ltf_cnt % samples_per_pass : ltf_cnt;
    best = longint'(FFT_N_MAX);
    foreach (ppdu_table[i]) begin
      distance = abs64(ppdu_table[i].t0 - position);
      if (distance < best) begin
        best = distance;
        ppdu_index[ppdu] = i;
        ppdu_pass[ppdu] = pass;
      end
    end
    if (ppdu_index.exists(ppdu))
      $display("PPDU number %0d is PPDU %0d of pass %0d by its T0", ppdu, ppdu_index[ppdu], pass);
  endfunction

  function automatic int case_index(int ppdu);
    if (ppdu_index.exists(ppdu)) return ppdu_index[ppdu];
    return ppdu % ppdu_table.size();
  endfunction

  function automatic int case_pass(int ppdu);
    if (ppdu_pass.exists(ppdu)) return ppdu_pass[ppdu];
    return ppdu / ppdu_table.size();
  endfunction

  // A PPDU that the case lets end in either of two ways is held to the way
  // that its report gives.
  function automatic longint outcome_key(int index, int pass);
    return longint'(pass) * longint'(ppdu_table.size()) + longint'(index);
  endfunction

  function automatic bit reason_allowed(int index, int reason);
    return reason == ppdu_table[index].reason || reason == ppdu_table[index].alt_reason;
  endfunction

  function automatic bit may_abort(int index);
    return ppdu_table[index].reason != REASON_OK || ppdu_table[index].alt_reason > REASON_OK;
  endfunction

  function automatic void record_outcome(int index, int pass, int reason);
    if (ppdu_table[index].alt_reason >= 0) outcome[outcome_key(index, pass)] = reason;
  endfunction

  function automatic int expected_outcome(int index, int pass);
    if (outcome.exists(outcome_key(index, pass))) return outcome[outcome_key(index, pass)];
    return ppdu_table[index].reason;
  endfunction

  // Numerology, per PPDU since a run can change the carrier
  function automatic bw_e ppdu_bw(int index);
    return bw_e'(ppdu_table[index].bw);
  endfunction

  function automatic int data_bits(bw_e bw, int modulation);
    return int'(n_data_tones(bw)) * int'(bits_per_tone(mod_e'(modulation)));
  endfunction

  function automatic int beats_per_symbol(int n_bits);
    return (n_bits + BEAT_LLRS - 1) / BEAT_LLRS;
  endfunction

  function automatic bit is_data_tone(bw_e bw, int tone);
    int magnitude;
    magnitude = (tone < 0) ? -tone : tone;
    if (magnitude < 2 || magnitude > int'(tone_max(bw))) return 0;
    if (magnitude >= int'(PILOT_FIRST) && (magnitude - int'(PILOT_FIRST)) % int'(PILOT_STEP) == 0
        && (magnitude - int'(PILOT_FIRST)) / int'(PILOT_STEP) < int'(n_pilots(bw)) / 2)
      return 0;
    return 1;
  endfunction

  // S7 whitening bit
  function automatic bit s7_bit(int index);
    bit [6:0] state;
    bit out;
    state = '1;
    for (int n = 0; n <= index % 127; n++) begin
      out = state[6] ^ state[3];
      state = {state[5:0], out};
    end
    return out;
  endfunction

  // Header CRC over bits 31:0, h[32 + i] = r[15 - i]
  function automatic bit [15:0] header_crc(bit [31:0] info);
    bit [15:0] r;
    bit feedback;
    r = '1;
    for (int i = 0; i < 32; i++) begin
      feedback = info[i] ^ r[15];
      r = {r[14:0], 1'b0};
      if (feedback) r ^= 16'h1021;
    end
    return r;
  endfunction

  function automatic bit header_crc_ok(bit [47:0] hdr);
    bit [15:0] r;
    r = header_crc(hdr[31:0]);
    for (int i = 0; i < 16; i++) if (hdr[32 + i] != r[15 - i]) return 0;
    return 1;
  endfunction

  // Compare the signs of one symbol and stream with the model's line. A soft bit
  // of 0 has no sign, so a design 0 never counts against a sure bit. Where the
  // model's soft bit is twice the limit, the design's must be saturated.
  function automatic void compare_soft(int index, int kind, int dsym, int stream,
                                       soft_vec_t design_sign, soft_vec_t design_zero,
                                       int n_bits, soft_vec_t design_saturated = '0);
    llr_exp_t expected;
    soft_vec_t mask;
    int mismatches;
    int zeros;
    int unsaturated;
    bit [31:0] key;
    key = llr_key(index, kind, dsym, stream);
    if (!llr_table.exists(key)) return;
    expected = llr_table[key];
    check(n_bits == expected.n_bits,
          $sformatf("PPDU %0d kind %0d symbol %0d stream %0d: %0d soft bits, expected %0d",
                    index, kind, dsym, stream, n_bits, expected.n_bits));
    mask = '0;
    for (int n = 0; n < expected.n_bits; n++) mask[n] = 1'b1;
    mismatches = $countones((design_sign ^ expected.sign) & ~design_zero & expected.sure & mask);
    zeros = $countones(design_zero & expected.sure & mask);
    soft_bits_checked += expected.n_bits;
    sure_bits_checked += $countones(expected.sure & mask);
    sure_mismatches += mismatches;
    design_bit_errors += $countones((design_sign ^ expected.tx) & mask);
    model_bit_errors += $countones((expected.sign ^ expected.tx) & mask);
    unsaturated = $countones(expected.saturated & mask & ~design_saturated);
    sat_bits_checked += $countones(expected.saturated & mask);
    sat_mismatches += unsaturated;
    symbols_compared++;
    if (mismatches != 0 || zeros != 0 || unsaturated != 0)
      $display("PPDU %0d kind %0d symbol %0d stream %0d: sure soft bits %0d wrong sign, %0d zero, %0d not saturated",
               index, kind, dsym, stream, mismatches, zeros, unsaturated);
  endfunction

  // Signed difference modulo 2^32
  function automatic longint wrap_diff32(longint a, longint b);
    bit [31:0] difference;
    difference = 32'(a - b);
    return longint'($signed(difference));
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic real db10(real numerator, real denominator);
    if (denominator <= 0.0 || numerator <= 0.0) return -999.0;
    return 10.0 * $log10(numerator / denominator);
  endfunction

endpackage
