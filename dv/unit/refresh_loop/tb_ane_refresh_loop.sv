// Refresh loop: data symbols with the update on and off, a context entry
// given to a new PPDU, an abort and a reset with refreshes in flight, then
// random traffic. The reader and the updater are models in the testbench,
// placed at the specification's latencies.
module tb_ane_refresh_loop;

  import ane_pkg::*;
  import ane_mmse_pkg::*;
  import ane_track_pkg::*;

  // Figures of the specification's weight loop table
  localparam int Y_DELAY = 258;
  localparam int UPD_LAT = 26;
  localparam int LANE_REG = 0;
  localparam int LANE_DEPTH = 64;
  localparam int WR_LAT = 64;
  localparam int WRD_LAT = 1;
  localparam int WLOOP = 347;

  // 512-point band and its pilots
  localparam int K_BAND = 241;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ctx_table_t ctx;
  track_table_t track;
  ytone_t ytone;
  href_t href;
  refresh_ptr_t wptr_in;
  logic upd_busy;
  hrec_t hwrite;
  hrec_t refresh;
  refresh_ptr_t wptr_out;
  logic busy;

  always #1 clk = ~clk;

  ane_refresh_loop u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ctx     (ctx),
      .i_track   (track),
      .i_ytone   (ytone),
      .i_href    (href),
      .i_wptr    (wptr_in),
      .i_upd_busy(upd_busy),
      .o_hwrite  (hwrite),
      .o_refresh (refresh),
      .o_wptr    (wptr_out),
      .o_busy    (busy)
  );

  // Cycle count, one step per rising edge. Inputs driven on a falling edge
  // are sampled at the rising edge numbered cycle.
  longint cycle = 0;

  int n_checks = 0;
  int n_errors = 0;

  function automatic void fail(input string text);
    n_errors++;
    if (n_errors <= 40) $error("cycle %0d: %s", cycle, text);
  endfunction

  // The specification's figures against the package
  initial begin
    if (WLOOP != Y_DELAY - WRD_LAT + UPD_LAT + LANE_REG + LANE_DEPTH || WLOOP % 2 != 1)
      fail("the weight loop table does not add up to an odd latency");
    if (TRACK_WLOOP_LAT != WLOOP || TRACK_WR_LAT != WR_LAT || TRACK_LANE_REG != LANE_REG ||
        LANE_LAT != LANE_DEPTH || TRACK_Y_DELAY != Y_DELAY || TRACK_LAT != UPD_LAT)
      fail($sformatf(
           "package latencies %0d %0d %0d %0d %0d %0d differ from the specification's table",
           TRACK_WLOOP_LAT,
           TRACK_WR_LAT,
           TRACK_LANE_REG,
           LANE_LAT,
           TRACK_Y_DELAY,
           TRACK_LAT
           ));
    if (TRACK_LANE_REG != LANE_LAT % 2 || TRACK_WLOOP_LAT % 2 != 1)
      fail("the lane register does not keep the weight loop odd");
    n_checks++;
  end

  function automatic logic entry_holds(input ctx_table_t table_now, input logic [PPDU_W-1:0] ppdu);
    return table_now[ppdu[0]].valid && table_now[ppdu[0]].ppdu == ppdu;
  endfunction

  // Drop check of a DATA tone with the update on
  function automatic logic update_on(input ctx_table_t table_now, input track_table_t settings,
                                     input tag_t tag);
    return tag.kind == KIND_DATA && entry_holds(table_now, tag.ppdu) &&
        !table_now[tag.ppdu[0]].aborted && settings[tag.ppdu[0]].enable;
  endfunction

  function automatic longint tone_key(input logic [PPDU_W-1:0] ppdu, input logic [DSYM_W-1:0] dsym,
                                      input int tone);
    return (longint'(ppdu) << 32) | (longint'(dsym) << 16) | longint'(tone + 4096);
  endfunction

  function automatic longint record_key(input logic [PPDU_W-1:0] ppdu, input int tone);
    return (longint'(ppdu) << 16) | longint'(tone + 4096);
  endfunction

  // Record into the H store and the lane, from the specification
  function automatic hrec_t expected_hrec(input href_t record);
    hrec_t out;
    out = '0;
    out.valid = 1'b1;
    out.pass = PASS_REFRESH;
    out.first = 1'b0;
    out.last = 1'b0;
    out.ppdu = record.ppdu;
    out.n_ss_m1 = record.n_ss_m1;
    out.tone = record.tone;
    out.h = record.h;
    out.sigma2 = record.sigma2;
    return out;
  endfunction

  // Checker

  typedef struct {
    longint due;
    hrec_t rec;
    logic [DSYM_W-1:0] dsym;
  } pending_t;

  pending_t pending[$];
  refresh_ptr_t wptr_history[longint];
  logic move_history[longint];
  logic [1:0] read_halves[longint];
  logic [1:0] write_halves[longint];
  longint read_at[longint];
  href_t recent_href[longint];
  logic [DSYM_W-1:0] latest_dsym[longint];

  logic reset_seen = 1'b0;
  longint release_cycle = 0;
  longint busy_tone_until = -1;
  longint busy_record_until = -1;
  logic stale = 1'b1;
  ctx_table_t ctx_before;
  ctx_table_t ctx_before2;
  logic loop_checks = 1'b1;

  int n_hwrite = 0;
  int n_refresh = 0;
  int n_loop = 0;
  int n_meet_cycles = 0;
  int n_wptr_valid = 0;
  int n_wptr_stale = 0;
  int n_busy_high = 0;
  int n_after_abort = 0;
  int n_wrap_held = 0;
  int n_reset_masked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // From the second reset cycle on nothing is valid and busy is low
      if (reset_seen) begin
        if (hwrite.valid !== 1'b0 || refresh.valid !== 1'b0 || wptr_out.valid !== 1'b0 ||
            busy !== 1'b0)
          fail("an output is valid or busy in reset");
        n_checks++;
      end
      reset_seen = 1'b1;
      pending.delete();
      busy_tone_until = -1;
      busy_record_until = -1;
      stale = 1'b1;
      // Reads and weight writes still in the reader and the lanes are lost
      foreach (write_halves[c]) if (c >= cycle) write_halves[c] = 2'b00;
      foreach (read_halves[c]) if (c >= cycle) read_halves[c] = 2'b00;
    end else begin
      if (reset_seen) release_cycle = cycle;
      reset_seen = 1'b0;
      check_hwrite();
      check_refresh();
      check_wptr();
      check_busy();
      check_halves();
    end
    wptr_history[cycle] = rst_n ? wptr_in : '0;
    move_history[cycle] = rst_n && href.valid;
    if (rst_n && href.valid) recent_href[cycle] = href;
    if (wptr_history.exists(cycle - 4 * WR_LAT)) begin
      wptr_history.delete(cycle - 4 * WR_LAT);
      move_history.delete(cycle - 4 * WR_LAT);
    end
    if (recent_href.exists(cycle - 8)) recent_href.delete(cycle - 8);
    ctx_before2 = ctx_before;
    ctx_before  = ctx;
    cycle++;
  end

  function automatic void mark_half(ref logic [1:0] halves[longint], input longint at,
                                    input int tone);
    if (!halves.exists(at)) halves[at] = 2'b00;
    halves[at] |= 2'b01 << (tone & 1);
  endfunction

  // H store write-back in the record's cycle
  task automatic check_hwrite();
    hrec_t want;
    if (href.valid === 1'b1 && href.skip === 1'b0) begin
      want = expected_hrec(href);
      if (hwrite !== want)
        fail($sformatf("H store write-back of tone %0d not the record as it came", int'(href.tone)
             ));
      n_hwrite++;
      if (ctx[href.ppdu[0]].aborted) n_after_abort++;
      pending.push_back('{cycle + LANE_REG, want, href.dsym});
      latest_dsym[record_key(href.ppdu, int'(href.tone))] = href.dsym;
    end else if (hwrite.valid !== 1'b0) begin
      fail("H store write-back without a record to write");
    end
    n_checks++;
  endtask

  // Lane record TRACK_LANE_REG cycles after the record. Its weight write
  // comes LANE_LAT after the lane record as it is seen, which must close
  // the loop from the tone's weight read.
  task automatic check_refresh();
    pending_t due;
    longint   key;
    longint   loop;
    if (pending.size() != 0 && pending[0].due == cycle) begin
      due = pending.pop_front();
      if (refresh !== due.rec) begin
        fail($sformatf(
             "lane record of tone %0d not the record as it came, %s",
             int'(due.rec.tone),
             refresh_offset()
             ));
      end else begin
        n_refresh++;
      end
    end else if (refresh.valid !== 1'b0) begin
      fail($sformatf(
           "lane record of tone %0d without a record due, %s", int'(refresh.tone), refresh_offset()
           ));
    end
    n_checks++;
    if (loop_checks && refresh.valid === 1'b1) begin
      mark_half(write_halves, cycle + LANE_DEPTH, int'(refresh.tone));
      key = tone_key(
          refresh.ppdu,
          latest_dsym[record_key(
              refresh.ppdu, int'(refresh.tone)
          )],
          int'(refresh.tone)
      );
      if (!read_at.exists(key)) begin
        fail($sformatf("lane record of tone %0d with no weight read of it", int'(refresh.tone)));
      end else begin
        loop = cycle + LANE_DEPTH - read_at[key];
        if (loop != WLOOP)
          fail($sformatf(
               "weight read to refresh write of tone %0d is %0d cycles, not %0d",
               int'(refresh.tone),
               loop,
               WLOOP
               ));
        n_loop++;
      end
      n_checks++;
    end
  endtask

  // For a message: which recent record the lane output matches, if any
  function automatic string refresh_offset();
    for (int back = 0; back < 8; back++) begin
      if (recent_href.exists(
              cycle - back
          ) && !recent_href[cycle-back].skip && refresh === expected_hrec(
              recent_href[cycle-back]
          ))
        return $sformatf("it carries the record of %0d cycles before", back);
    end
    return "it matches no recent record";
  endfunction

  // Reader's pointer: the updater's, WR_LAT cycles later, once the delay
  // has filled after reset, and invalid from the cycle its PPDU leaves its
  // context entry until a record moves it. One cycle of lag is allowed
  // after a change of the context table, and while the pointer's PPDU is
  // aborted either reading is taken, because the documents leave it open.
  task automatic check_wptr();
    refresh_ptr_t raw;
    logic move;
    logic live;
    logic lenient;
    logic want_valid;
    raw  = '0;
    move = 1'b0;
    if (cycle - WR_LAT >= release_cycle && wptr_history.exists(cycle - WR_LAT)) begin
      raw  = wptr_history[cycle-WR_LAT];
      move = move_history[cycle-WR_LAT];
    end
    live = entry_holds(ctx, raw.ppdu);
    if (!live) stale = 1'b1;
    else if (move) stale = 1'b0;
    want_valid = raw.valid && !stale;
    lenient = ctx != ctx_before || ctx != ctx_before2 || (live && ctx[raw.ppdu[0]].aborted);
    if (!lenient && wptr_out.valid !== want_valid)
      fail($sformatf(
           "pointer valid %b, expected %b (ppdu %0d dsym %0d tone %0d)",
           wptr_out.valid,
           want_valid,
           raw.ppdu,
           raw.dsym,
           int'(raw.tone)
           ));
    if (wptr_out.valid === 1'b1 && (!raw.valid || wptr_out.ppdu !== raw.ppdu ||
                                    wptr_out.dsym !== raw.dsym || wptr_out.tone !== raw.tone))
      fail($sformatf(
           "pointer %0d/%0d/%0d, expected %0d/%0d/%0d",
           wptr_out.ppdu,
           wptr_out.dsym,
           int'(wptr_out.tone),
           raw.ppdu,
           raw.dsym,
           int'(raw.tone)
           ));
    if (want_valid) n_wptr_valid++;
    if (raw.valid && live && stale) n_wrap_held++;
    if (cycle - WR_LAT < release_cycle && wptr_history.exists(
            cycle - WR_LAT
        ) && wptr_history[cycle-WR_LAT].valid)
      n_reset_masked++;
    if (raw.valid && stale) n_wptr_stale++;
    n_checks++;
  endtask

  // Busy after each update-on DATA tone for Y_DELAY cycles, while the
  // updater is busy, and after each record for WR_LAT cycles. The record's
  // own cycle may go either way.
  task automatic check_busy();
    logic want;
    want = cycle <= busy_tone_until || upd_busy || cycle <= busy_record_until;
    if (want) begin
      if (busy !== 1'b1) fail("busy low with a refresh tone in flight");
      n_busy_high++;
    end else if (href.valid) begin
      if ($isunknown(busy)) fail("busy unknown");
    end else if (busy !== 1'b0) begin
      fail("busy high with no refresh tone in flight");
    end
    n_checks++;
    if (ytone.valid && update_on(ctx, track, ytone.tag)) busy_tone_until = cycle + Y_DELAY;
    if (href.valid) busy_record_until = cycle + WR_LAT;
  endtask

  // A weight write never meets a read of its half
  task automatic check_halves();
    if (loop_checks && ytone.valid) begin
      mark_half(read_halves, cycle + WRD_LAT, int'(ytone.tone));
      if (ytone.tag.kind == KIND_DATA)
        read_at[tone_key(ytone.tag.ppdu, ytone.tag.dsym, int'(ytone.tone))] = cycle + WRD_LAT;
    end
    if (read_halves.exists(cycle) && write_halves.exists(cycle)) begin
      if ((read_halves[cycle] & write_halves[cycle]) != 2'b00)
        fail($sformatf(
             "refresh write and weight read on one half (%b)",
             read_halves[cycle] & write_halves[cycle]
             ));
      if (read_halves[cycle] != 2'b00 && write_halves[cycle] != 2'b00) n_meet_cycles++;
      n_checks++;
    end
    if (read_halves.exists(cycle)) read_halves.delete(cycle);
    if (write_halves.exists(cycle)) write_halves.delete(cycle);
  endtask

  // Handshake rules
  a_hwrite_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      href.valid && !href.skip |-> hwrite.valid === 1'b1 && hwrite.pass === PASS_REFRESH &&
      hwrite.first === 1'b0 && hwrite.last === 1'b0 && hwrite.tone === href.tone &&
      hwrite.ppdu === href.ppdu)
  else $error("record not written back in its cycle");

  a_no_skip_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !href.valid || href.skip |-> hwrite.valid === 1'b0)
  else $error("write-back of a skipped or absent record");

  // TRACK_LANE_REG is 0 in the specification's table
  a_refresh_lane_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      href.valid && !href.skip |-> refresh.valid === 1'b1 && refresh.pass === PASS_REFRESH &&
      refresh.tone === href.tone && refresh.ppdu === href.ppdu)
  else $error("record not at the lane input in its own cycle");

  a_busy_after_tone :
  assert property (@(posedge clk) disable iff (!rst_n) ytone.valid && update_on(
      ctx, track, ytone.tag
  ) |=> busy === 1'b1)
  else $error("busy low after an update-on DATA tone");

  a_busy_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) href.valid |=> busy === 1'b1)
  else $error("busy low after a record");

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> {hwrite.valid, refresh.valid, wptr_out.valid, busy} === 4'b0000)
  else $error("output valid or busy in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {hwrite.valid, refresh.valid, wptr_out.valid, busy}
  ))
  else $error("an output valid or busy is unknown");

  // Stimulus: the reader, the updater and the context table

  // Tones of the pilot phase go by the updater, which takes only the data
  // pass from the tracker
  ytone_t reader_queue[$];
  logic data_pass_queue[$];
  ytone_t issued[longint];
  href_t record_plan[longint];
  logic busy_plan[longint];
  refresh_ptr_t updater_wptr = '0;
  int gate_skip_percent = 20;
  int released_parity_base = 0;
  longint drive_release = 0;
  logic reset_driven = 1'b1;
  int n_taken = 0;
  int n_inflight_at_reset = 0;

  function automatic ytone_t random_ytone();
    ytone_t tone;
    logic [$bits(ytone_t)-1:0] bits;
    for (int i = 0; i < $bits(ytone_t); i += 32) bits[i+:32] = $urandom();
    tone = ytone_t'(bits);
    return tone;
  endfunction

  function automatic href_t random_href();
    href_t record;
    logic [$bits(href_t)-1:0] bits;
    for (int i = 0; i < $bits(href_t); i += 32) bits[i+:32] = $urandom();
    record = href_t'(bits);
    return record;
  endfunction

  function automatic logic is_pilot(input int tone, output int index);
    int magnitude;
    magnitude = tone < 0 ? -tone : tone;
    index = 0;
    if (magnitude < int'(PILOT_FIRST) || (magnitude - int'(PILOT_FIRST)) % int'(PILOT_STEP) != 0)
      return 1'b0;
    index = (magnitude - int'(PILOT_FIRST)) / int'(PILOT_STEP);
    return 1'b1;
  endfunction

  // One symbol into the reader: for DATA a pilot phase, then every tone
  // of the band in ascending order
  task automatic queue_symbol(input logic [PPDU_W-1:0] ppdu, input kind_e kind, input int dsym,
                              input logic last);
    ytone_t tone;
    int index;
    tone = random_ytone();
    tone.valid = 1'b1;
    tone.first = 1'b0;
    tone.last = 1'b0;
    tone.tag.ppdu = ppdu;
    tone.tag.kind = kind;
    tone.tag.dsym = DSYM_W'(dsym);
    tone.tag.mid = '0;
    tone.tag.last = last;
    if (kind == KIND_DATA) begin
      for (int t = -K_BAND; t <= K_BAND; t++) begin
        if (is_pilot(t, index) && index < 8) begin
          tone.pilot = 1'b1;
          tone.pidx = PILOT_IDX_W'(t < 0 ? 7 - index : 8 + index);
          tone.tone = TONE_W'(t);
          tone.y = random_ytone().y;
          reader_queue.push_back(tone);
          data_pass_queue.push_back(1'b0);
        end
      end
    end
    for (int t = -K_BAND; t <= K_BAND; t++) begin
      if (t >= -1 && t <= 1) continue;
      tone.pilot = is_pilot(t, index);
      tone.pidx = tone.pilot ? PILOT_IDX_W'(t < 0 ? 7 - index : 8 + index) : '0;
      tone.first = t == -K_BAND;
      tone.last = t == K_BAND;
      tone.tone = TONE_W'(t);
      tone.y = random_ytone().y;
      reader_queue.push_back(tone);
      data_pass_queue.push_back(kind == KIND_DATA);
    end
  endtask

  // Drive one cycle's inputs, then wait for the next falling edge
  task automatic tick();
    ytone_t next;
    href_t  record;
    longint taken_at;
    ytone = random_ytone();
    ytone.valid = 1'b0;
    href = random_href();
    href.valid = 1'b0;
    upd_busy = 1'b0;
    if (!rst_n) begin
      // The reader and the updater are in reset too
      reset_driven = 1'b1;
      if (record_plan.num() != 0) n_inflight_at_reset++;
      reader_queue.delete();
      data_pass_queue.delete();
      issued.delete();
      record_plan.delete();
      busy_plan.delete();
      updater_wptr = '0;
    end else begin
      if (reset_driven) drive_release = cycle;
      reset_driven = 1'b0;

      // Reader: drops the tones of a PPDU that is no longer live, and
      // issues tone k only in a cycle of parity k mod 2
      while (reader_queue.size() != 0 && (!entry_holds(
          ctx, reader_queue[0].tag.ppdu
      ) || ctx[reader_queue[0].tag.ppdu[0]].aborted)) begin
        void'(reader_queue.pop_front());
        void'(data_pass_queue.pop_front());
      end
      if (reader_queue.size() != 0 &&
          ((cycle - drive_release) & 1) == (int'(reader_queue[0].tone) & 1)) begin
        ytone = reader_queue.pop_front();
        if (data_pass_queue.pop_front()) issued[cycle] = ytone;
      end

      // Updater: takes the tone Y_DELAY cycles later if it passes the drop
      // check then, and puts out its record UPD_LAT cycles after that
      taken_at = cycle - Y_DELAY;
      if (issued.exists(taken_at)) begin
        next = issued[taken_at];
        issued.delete(taken_at);
        if (update_on(ctx, track, next.tag)) begin
          record = random_href();
          record.valid = 1'b1;
          record.skip = next.tag.last || $urandom_range(99) < gate_skip_percent;
          record.ppdu = next.tag.ppdu;
          record.dsym = next.tag.dsym;
          record.n_ss_m1 = ctx[next.tag.ppdu[0]].hdr.n_ss_m1;
          record.tone = next.tone;
          record_plan[cycle+UPD_LAT] = record;
          for (int c = 1; c <= UPD_LAT; c++) busy_plan[cycle+c] = 1'b1;
          n_taken++;
        end
      end
      if (record_plan.exists(cycle)) begin
        href = record_plan[cycle];
        record_plan.delete(cycle);
        updater_wptr = '{valid: 1'b1, ppdu: href.ppdu, dsym: href.dsym, tone: href.tone};
      end
      if (busy_plan.exists(cycle)) begin
        upd_busy = 1'b1;
        busy_plan.delete(cycle);
      end
    end
    wptr_in = updater_wptr;
    @(negedge clk);
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic drain();
    while (reader_queue.size() != 0 || issued.num() != 0 || record_plan.num() != 0) tick();
    ticks(WR_LAT + 4);
  endtask

  task automatic read_symbols(input logic [PPDU_W-1:0] ppdu, input int first_dsym, input int count,
                              input logic last_at_end);
    for (int d = first_dsym; d < first_dsym + count; d++) begin
      queue_symbol(ppdu, KIND_DATA, d, last_at_end && d == first_dsym + count - 1);
      while (reader_queue.size() != 0) tick();
    end
  endtask

  task automatic give_entry(input logic [PPDU_W-1:0] ppdu, input logic enable);
    int entry;
    entry = int'(ppdu[0]);
    ctx[entry] = '0;
    ctx[entry].valid = 1'b1;
    ctx[entry].ppdu = ppdu;
    ctx[entry].hdr_ok = 1'b1;
    ctx[entry].hdr.n_ss_m1 = 2'($urandom());
    ctx[entry].hdr.modulation = MOD_QAM64;
    ctx[entry].hdr.n_sym = NSYM_W'(8);
    track[entry].enable = enable;
    track[entry].mu = 4'($urandom());
  endtask

  task automatic reset_cycles(input int count);
    rst_n = 1'b0;
    ticks(count);
    rst_n = 1'b1;
  endtask

  // Random traffic, every input on its own, with context changes and
  // short resets
  task automatic random_traffic(input int cycles);
    href_t record;
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(199) == 0) begin
        int entry;
        entry = $urandom_range(1);
        case ($urandom_range(
            3
        ))
          0: ctx[entry].valid = !ctx[entry].valid;
          1: ctx[entry].ppdu = {PPDU_W'($urandom_range(3)), 1'(entry)};
          2: ctx[entry].aborted = !ctx[entry].aborted;
          default: track[entry].enable = !track[entry].enable;
        endcase
      end
      if ($urandom_range(2999) == 0) begin
        reset_cycles(1 + $urandom_range(3));
        continue;
      end
      ytone = random_ytone();
      ytone.valid = $urandom_range(2) == 0;
      ytone.tag.ppdu = PPDU_W'($urandom_range(7));
      ytone.tag.kind = $urandom_range(2) != 0 ? KIND_DATA : kind_e'($urandom_range(8));
      href = random_href();
      href.valid = $urandom_range(3) == 0;
      href.ppdu = PPDU_W'($urandom_range(7));
      if (href.valid)
        updater_wptr = '{valid: 1'b1, ppdu: href.ppdu, dsym: href.dsym, tone: href.tone};
      wptr_in  = updater_wptr;
      // The updater is busy in the cycle of each of its records
      upd_busy = href.valid || $urandom_range(9) == 0;
      @(negedge clk);
    end
  endtask

  initial begin
    ctx = '0;
    track = '0;
    ytone = '0;
    href = '0;
    wptr_in = '0;
    upd_busy = 1'b0;
    @(negedge clk);
    reset_cycles(5);

    // PPDU 4, update on: a header, four data symbols back to back, the
    // last one with tag.last, whose records are all skipped
    give_entry(8'd4, 1'b1);
    queue_symbol(8'd4, KIND_HDR, 0, 1'b0);
    while (reader_queue.size() != 0) tick();
    read_symbols(8'd4, 0, 4, 1'b1);
    drain();

    // PPDU 5, update off, in the other entry: no records, busy stays low
    give_entry(8'd5, 1'b0);
    read_symbols(8'd5, 0, 2, 1'b0);
    drain();

    // Entry 0 goes to PPDU 6 and then to a PPDU numbered 4 again: the old
    // pointer must stay invalid until a record of the new PPDU 4 moves it
    give_entry(8'd6, 1'b1);
    ticks(20);
    give_entry(8'd4, 1'b1);
    ticks(20);
    ctx[0].valid = 1'b0;
    ticks(20);
    give_entry(8'd4, 1'b1);
    read_symbols(8'd4, 0, 2, 1'b0);
    drain();

    // PPDU 7, update on, aborted in its second symbol while the records of
    // the first are in flight. Taken tones still leave as records.
    give_entry(8'd7, 1'b1);
    gate_skip_percent = 0;
    queue_symbol(8'd7, KIND_DATA, 0, 1'b0);
    while (reader_queue.size() != 0) tick();
    queue_symbol(8'd7, KIND_DATA, 1, 1'b0);
    ticks(150);
    ctx[1].aborted = 1'b1;
    drain();
    ctx[1].valid = 1'b0;
    ticks(10);
    gate_skip_percent = 20;

    // PPDU 8, update on, reset in its second symbol with records, tones in
    // the updater and lane records in flight; then PPDU 9 after the reset
    give_entry(8'd8, 1'b1);
    queue_symbol(8'd8, KIND_DATA, 0, 1'b0);
    while (reader_queue.size() != 0) tick();
    queue_symbol(8'd8, KIND_DATA, 1, 1'b0);
    ticks(200);
    reset_cycles(3);
    ctx   = '0;
    track = '0;
    ticks(3);
    give_entry(8'd9, 1'b1);
    read_symbols(8'd9, 0, 2, 1'b0);
    // A one-cycle reset just as records come out
    while (record_plan.num() == 0) tick();
    ticks(5);
    reset_cycles(1);
    give_entry(8'd9, 1'b1);
    read_symbols(8'd9, 2, 2, 1'b1);
    drain();

    if (n_after_abort < 10 || n_wrap_held < 10 || n_reset_masked < 10)
      fail($sformatf(
           "directed cases: %0d records after the abort, %0d cycles of a returning \
PPDU number held, %0d cycles of a pointer from before a reset masked",
           n_after_abort,
           n_wrap_held,
           n_reset_masked
           ));

    // Random traffic: the loop and the halves are checked above only, since
    // random records are not tied to reads
    loop_checks = 1'b0;
    give_entry(8'd10, 1'b1);
    give_entry(8'd11, 1'b1);
    random_traffic(RANDOM_CYCLES);
    ytone = '0;
    href = '0;
    upd_busy = 1'b0;
    ticks(Y_DELAY + WR_LAT + 4);

    $display("%0d tones taken by the updater model, %0d write-backs, %0d lane records", n_taken,
             n_hwrite, n_refresh);
    $display("%0d loops timed, %0d cycles with a read and a weight write, %0d after an abort",
             n_loop, n_meet_cycles, n_after_abort);
    $display("%0d cycles of valid pointer, %0d of a pointer held invalid, %0d busy", n_wptr_valid,
             n_wptr_stale, n_busy_high);
    $display("%0d cycles of a returning PPDU number held, %0d of a pointer from before a reset",
             n_wrap_held, n_reset_masked);
    $display("%0d resets with records in flight", n_inflight_at_reset);
    if (n_loop < 2000 || n_meet_cycles < 1000 || n_after_abort < 10 || n_wptr_stale < 100 ||
        n_inflight_at_reset < 2 || n_refresh < 3000)
      fail("the stimulus missed a case it was written for");
    if (n_checks == 0) begin
      $error("no checks ran");
    end else if (n_errors != 0) begin
      $error("FAIL tb_ane_refresh_loop: %0d errors in %0d checks", n_errors, n_checks);
    end else begin
      $display("PASS tb_ane_refresh_loop: %0d checks", n_checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $error("watchdog: no finish after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
