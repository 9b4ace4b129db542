// Training-read starts against the refresh tones still in flight
module ane_tb_train_start
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input train_t i_train,
  input ytone_t i_ytone,
  input track_cfg_t [1:0] i_track,
  input fft_out_t i_fft,
  input logic i_refresh_busy,
  input logic i_upd_busy,
  input logic i_href_valid,
  input logic i_href_skip
);

  // Refresh loop latencies of the specification (TRACK_Y_DELAY, TRACK_LAT,
  // TRACK_WR_LAT), and the reader's start, issue and two output stages
  localparam longint Y_DELAY = 258;
  localparam longint UPDATER_LAT = 26;
  localparam longint WRITE_LAT = 64;
  localparam longint START_TO_OUTPUT = 3;
  localparam int HISTORY = 4096;

  bit enabled;
  bit mid_hold_expected;
  int watched;
  longint now;
  longint last_update_tone;
  longint last_record;
  longint last_tone;
  longint ltf1_written[int];
  longint real_records[$];
  bit in_flight_at[HISTORY];
  bit busy_at[HISTORY];
  int starts_checked;

  // Watched PPDU's LTF1
  bit watched_seen;
  longint watched_ready;
  longint watched_start;
  longint watched_free;
  longint watched_written;
  longint watched_previous;
  bit watched_in_flight;
  int watched_real;

  // Midamble reads: each MID symbol's hold from the cycle it could start
  longint mid_written[longint];
  longint last_train_tone;
  int mid_reads;
  longint mid_hold_worst;
  bit mid_hold_worst_in_flight;
  string mid_hold_worst_at;

  initial begin
    enabled = $test$plusargs("TRAIN_START_CHECK") || $test$plusargs("TRACK_TRAIN_WAIT_PPDU=");
    if (!$value$plusargs("TRACK_TRAIN_WAIT_PPDU=%d", watched)) watched = -1;
    mid_hold_expected = $test$plusargs("TRACK_MID_HOLD_SEEN");
    now = 0;
    last_update_tone = -1;
    last_record = -1;
    last_tone = -1;
    starts_checked = 0;
    watched_seen = 1'b0;
    last_train_tone = -1;
    mid_reads = 0;
    mid_hold_worst = -1;
    mid_hold_worst_in_flight = 1'b0;
    mid_hold_worst_at = "";
  end

  function automatic longint mid_key(tag_t tag);
    return (longint'(tag.ppdu) * 4096 + longint'(tag.dsym)) * 16 + longint'(tag.mid);
  endfunction

  // A MID read is ready once its symbol is written and the previous read has
  // issued its last tone. The hold counts every cycle after that.
  function automatic void report_mid(longint start, tag_t tag);
    longint ready;
    longint previous;
    longint hold;
    bit in_flight;
    string at;
    previous = (tag.mid == 0) ? last_tone : last_train_tone;
    ready = mid_written.exists(mid_key(tag)) ? mid_written[mid_key(tag)] + 1 : start;
    if (previous + 1 > ready) ready = previous + 1;
    hold = start - ready;
    in_flight = (hold >= 0 && hold < HISTORY) ? in_flight_at[int'(ready % HISTORY)] : 1'b0;
    mid_reads++;
    at = $sformatf("PPDU number %0d before data symbol %0d, MID %0d", tag.ppdu, tag.dsym,
                   tag.mid);
    $display("train start: %s ready in cycle %0d, refresh tones in flight then %0d, read started in cycle %0d (held %0d cycles)",
             at, ready, in_flight, start, hold);
    if (hold > mid_hold_worst) begin
      mid_hold_worst = hold;
      mid_hold_worst_in_flight = in_flight;
      mid_hold_worst_at = at;
    end
  endfunction

  // A tone counts from the cycle after it leaves the reader until its
  // refresh write has landed, as the specification defines i_refresh_busy
  function automatic bit model_in_flight(longint at, bit updater_busy);
    if (last_update_tone >= 0 && at > last_update_tone && at - last_update_tone <= Y_DELAY)
      return 1'b1;
    if (updater_busy) return 1'b1;
    if (last_record >= 0 && at > last_record && at - last_record <= WRITE_LAT) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int real_in_flight(longint at);
    int count;
    count = 0;
    foreach (real_records[i])
      if (real_records[i] + WRITE_LAT >= at && real_records[i] <= at + UPDATER_LAT) count++;
    return count;
  endfunction

  function automatic void check_start(longint start, int ppdu, kind_e kind, tag_t tag);
    int slot;
    slot = int'(start % HISTORY);
    starts_checked++;
    check(!in_flight_at[slot] && !busy_at[slot],
          $sformatf("train start: %s read of PPDU number %0d started in cycle %0d with refresh tones in flight (model %0d, i_refresh_busy %0d, last update-on tone %0d)",
                    kind.name(), ppdu, start, in_flight_at[slot], busy_at[slot],
                    last_update_tone));
    if (kind == KIND_MID) report_mid(start, tag);
    if (kind != KIND_LTF1 || case_index(ppdu) != watched || case_pass(ppdu) != 0) return;
    watched_seen = 1'b1;
    watched_start = start;
    watched_written = ltf1_written.exists(ppdu) ? ltf1_written[ppdu] : -1;
    watched_previous = last_tone;
    watched_ready = ltf1_written.exists(ppdu) ? ltf1_written[ppdu] + 2 : start;
    if (last_tone + 1 > watched_ready) watched_ready = last_tone + 1;
    watched_in_flight = (watched_ready <= start && start - watched_ready < HISTORY)
        ? in_flight_at[int'(watched_ready % HISTORY)] : 1'b0;
    watched_free = watched_ready;
    while (watched_free < start && in_flight_at[int'(watched_free % HISTORY)]) watched_free++;
    watched_real = real_in_flight(watched_ready);
  endfunction

  always @(posedge i_clk) begin
    int slot;
    now <= now + 1;
    if (enabled && i_rst_n) begin
      slot = int'(now % HISTORY);
      if (i_ytone.valid) begin
        last_tone = now;
        if (i_ytone.tag.kind == KIND_DATA && i_track[i_ytone.tag.ppdu[0]].enable)
          last_update_tone = now;
      end
      if (i_href_valid) begin
        last_record = now;
        if (!i_href_skip) real_records.push_back(now);
        while (real_records.size() > 0 && real_records[0] + WRITE_LAT + HISTORY < now)
          void'(real_records.pop_front());
      end
      in_flight_at[slot] = model_in_flight(now, i_upd_busy);
      busy_at[slot] = i_refresh_busy;
      if (i_fft.valid && i_fft.last && i_fft.tag.kind == KIND_LTF1)
        ltf1_written[int'(i_fft.tag.ppdu)] = now;
      if (i_train.valid && i_train.first && now >= START_TO_OUTPUT)
        check_start(now - START_TO_OUTPUT, int'(i_train.tag.ppdu), i_train.tag.kind, i_train.tag);
      if (i_train.valid && i_train.last) last_train_tone = now - START_TO_OUTPUT;
      if (i_fft.valid && i_fft.last && i_fft.tag.kind == KIND_MID) mid_written[mid_key(i_fft.tag)] = now;
    end
  end

  // The watched LTF1 must have found refresh tones in flight when it was
  // ready, so that the rule had to hold it
  function automatic void report();
    if (!enabled) return;
    $display("train start: %0d training reads checked", starts_checked);
    check(starts_checked > 0, "train start: no training read started");
    if (mid_reads > 0)
      $display("train start: %0d MID reads, longest hold %0d cycles at %s", mid_reads,
               mid_hold_worst, mid_hold_worst_at);
    if (mid_hold_expected)
      check(mid_hold_worst > 0 && mid_hold_worst_in_flight,
            "train start: no MID read was held by refresh tones, so the case missed the rule");
    if (watched < 0) return;
    check(watched_seen, $sformatf("train start: no LTF1 read of PPDU %0d", watched));
    if (!watched_seen) return;
    $display("train start: LTF1 of PPDU %0d written in cycle %0d, previous read's last tone in cycle %0d, ready in cycle %0d, tones in flight %0d, free in cycle %0d, read started in cycle %0d (held %0d cycles), %0d unskipped refresh records in flight when ready",
             watched, watched_written, watched_previous, watched_ready, watched_in_flight,
             watched_free, watched_start, watched_start - watched_ready, watched_real);
    check(watched_in_flight,
          $sformatf("train start: LTF1 of PPDU %0d was ready in cycle %0d with no refresh tone in flight, so the rule was not exercised",
                    watched, watched_ready));
  endfunction

endmodule
