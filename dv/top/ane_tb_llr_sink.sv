// LDPC decoder model: backpressure, beat order rules and hard decisions per symbol
module ane_tb_llr_sink
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_tvalid,
  input  logic [BEAT_W-1:0] i_tdata,
  input  logic [BEAT_LLRS-1:0] i_tkeep,
  input  logic [LLR_USER_W-1:0] i_tuser,
  input  logic i_tlast,
  output logic o_tready,
  output bit o_idle
);

  localparam int RECOVERY_BLOCK = 256;

  int ready_percent;
  int stall_per_mille;
  int stall_cycles;
  int stall_left;
  longint hold_at;
  int hold_cycles;
  bit held;
  bit holding;

  // Recovery after the case's stall
  bit recovering;
  bit recovery_done;
  longint release_cycle;
  longint first_beat_cycle;
  longint last_idle_cycle;
  int recovery_beats;
  int recovery_idle;
  int block_beats[$];

  // Position expected for the next beat
  bit in_ppdu;
  int ppdu;
  int index;
  int n_ss;
  int n_sym;
  int n_bits;
  int n_beats;
  int dsym;
  int position;
  bit compare;

  soft_vec_t sign[N_SS_MAX];
  soft_vec_t zero[N_SS_MAX];
  soft_vec_t at_limit[N_SS_MAX];
  int beats_total;
  int saturated;
  longint last_beat_cycle;
  longint cycle;

  // Cycle of each case PPDU's TLAST in the first pass
  longint tlast_cycle[int];

  initial begin
    if (!$value$plusargs("LLR_READY_PCT=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("LLR_STALL_PER_MILLE=%d", stall_per_mille)) stall_per_mille = 0;
    if (!$value$plusargs("LLR_STALL_CYCLES=%d", stall_cycles)) stall_cycles = 2000;
    o_tready = 1'b0;
    stall_left = 0;
    held = 1'b0;
    holding = 1'b0;
    recovering = 1'b0;
    recovery_done = 1'b0;
    in_ppdu = 1'b0;
    cycle = 0;
    last_beat_cycle = 0;
  end

  // Random backpressure with occasional long stalls, and the case's one stall
  // that starts at a given sample
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      o_tready <= 1'b0;
      stall_left = 0;
      held = 1'b0;
      holding = 1'b0;
      recovering = 1'b0;
      hold_at = longint'(summary_int("llr_hold_at", -1));
      hold_cycles = summary_int("llr_hold_cycles", 0);
    end else begin
      if (!held && hold_at >= 0 && samples_played >= hold_at) begin
        held = 1'b1;
        holding = 1'b1;
        stall_left = hold_cycles;
        $display("decoder stall of %0d cycles from sample %0d, cycle %0d", hold_cycles,
                 samples_played, cycle);
      end
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0 && holding) begin
          holding = 1'b0;
          recovering = 1'b1;
          release_cycle = -1;
        end
      end else if (stall_per_mille > 0 && $urandom_range(999) < stall_per_mille)
        stall_left = stall_cycles;
      o_tready <= (stall_left == 0) && ($urandom_range(99) < ready_percent);
    end
  end

  assign o_idle = !in_ppdu && (cycle - last_beat_cycle > 64);

  function automatic void open_ppdu(llr_user_t user);
    ppdu_exp_t expected;
    ppdu = int'(user.ppdu);
    index = case_index(ppdu);
    expected = ppdu_table[index];
    n_ss = expected.n_ss;
    n_sym = expected.n_sym;
    n_bits = data_bits(ppdu_bw(index), expected.modulation);
    n_beats = beats_per_symbol(n_bits);
    dsym = 0;
    position = 0;
    compare = reason_allowed(index, REASON_OK) || expected.reason == REASON_OVERFLOW;
    in_ppdu = 1'b1;
    check(expected.reason != REASON_RANGE,
          $sformatf("soft bits for PPDU %0d, whose header is out of range", ppdu));
    check(user.first_sym && user.dsym == 0,
          $sformatf("PPDU %0d starts with symbol %0d, first_sym %0d", ppdu, user.dsym,
                    user.first_sym));
  endfunction

  function automatic void check_beat(llr_user_t user, logic [BEAT_LLRS-1:0] keep, logic last);
    int stream;
    int beat;
    int tail;
    logic [BEAT_LLRS-1:0] expected_keep;
    stream = position % n_ss;
    beat = position / n_ss;
    tail = n_bits % BEAT_LLRS;
    expected_keep = '1;
    if (beat == n_beats - 1 && tail != 0) expected_keep = (BEAT_LLRS'(1) << tail) - 1;

    check(int'(user.ppdu) == ppdu && int'(user.dsym) == dsym && int'(user.stream) == stream,
          $sformatf("beat of PPDU %0d symbol %0d stream %0d, expected PPDU %0d symbol %0d stream %0d beat %0d",
                    user.ppdu, user.dsym, user.stream, ppdu, dsym, stream, beat));
    check(user.first_beat == (beat == 0) && user.last_beat == (beat == n_beats - 1),
          $sformatf("PPDU %0d symbol %0d stream %0d beat %0d: first_beat %0d last_beat %0d",
                    ppdu, dsym, stream, beat, user.first_beat, user.last_beat));
    check(user.first_sym == (dsym == 0) && user.last_sym == (dsym == n_sym - 1),
          $sformatf("PPDU %0d symbol %0d: first_sym %0d last_sym %0d", ppdu, dsym,
                    user.first_sym, user.last_sym));
    check(keep == expected_keep,
          $sformatf("PPDU %0d symbol %0d stream %0d beat %0d: TKEEP %h, expected %h", ppdu,
                    dsym, stream, beat, keep, expected_keep));
    check(last == (dsym == n_sym - 1 && beat == n_beats - 1 && stream == n_ss - 1),
          $sformatf("PPDU %0d symbol %0d stream %0d beat %0d: TLAST %0d", ppdu, dsym, stream,
                    beat, last));
  endfunction

  function automatic void collect(logic [BEAT_W-1:0] data);
    int stream;
    int beat;
    logic signed [LLR_W-1:0] value;
    stream = position % n_ss;
    beat = position / n_ss;
    for (int j = 0; j < BEAT_LLRS; j++) begin
      if (beat * BEAT_LLRS + j < n_bits) begin
        value = data[LLR_W*j+:LLR_W];
        sign[stream][beat * BEAT_LLRS + j] = value < 0;
        zero[stream][beat * BEAT_LLRS + j] = value == 0;
        at_limit[stream][beat * BEAT_LLRS + j] = value == 127 || value == -127;
        if (value == 127 || value == -127) saturated++;
        if (value == -128)
          check(0, $sformatf("PPDU %0d symbol %0d stream %0d: soft bit %0d is -128", ppdu, dsym,
                             stream, beat * BEAT_LLRS + j));
      end
    end
    if (beat == n_beats - 1 && compare)
      compare_soft(index, int'(KIND_DATA), dsym, stream, sign[stream], zero[stream], n_bits,
                   at_limit[stream]);
  endfunction

  // A cycle counts as idle when the sink is ready and the block offers no beat.
  // The run ends with the TLAST or abort beat of the PPDU that was open or
  // next at the release, so the case must put the whole stall inside one PPDU.
  function automatic void measure_recovery();
    int offset;
    if (release_cycle < 0) begin
      release_cycle = cycle;
      first_beat_cycle = -1;
      last_idle_cycle = -1;
      recovery_beats = 0;
      recovery_idle = 0;
      block_beats.delete();
    end
    offset = int'(cycle - release_cycle);
    if (offset / RECOVERY_BLOCK >= block_beats.size()) block_beats.push_back(0);
    if (i_tvalid) begin
      recovery_beats++;
      block_beats[offset / RECOVERY_BLOCK]++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
    end else begin
      recovery_idle++;
      last_idle_cycle = cycle;
    end
  endfunction

  function automatic void report_recovery();
    string profile;
    profile = "";
    foreach (block_beats[i]) profile = {profile, $sformatf(" %0d", block_beats[i])};
    $display("stall recovery: first beat %0d cycles after the release, %0d beats in %0d cycles, %0d idle",
             first_beat_cycle - release_cycle, recovery_beats, cycle - release_cycle + 1,
             recovery_idle);
    $display("stall recovery: full rate from %0d cycles after the release", last_idle_cycle < 0 ? 0 :
             last_idle_cycle - release_cycle + 1);
    $display("stall recovery: beats per %0d cycles:%s", RECOVERY_BLOCK, profile);
    recovering = 1'b0;
    recovery_done = 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && recovering && o_tready) begin
      measure_recovery();
      if (i_tvalid && i_tlast) report_recovery();
    end
  end

  // Beat checks
  always @(posedge i_clk) begin
    llr_user_t user;
    if (!i_rst_n) begin
      in_ppdu = 1'b0;
    end else if (i_tvalid && o_tready) begin
      user = llr_user_t'(i_tuser);
      beats_total++;
      last_beat_cycle = cycle;
      if (user.abort) begin
        check(in_ppdu && int'(user.ppdu) == ppdu,
              $sformatf("abort beat for PPDU %0d, which has no beat open", user.ppdu));
        check(i_tkeep == '0 && i_tdata == '0 && user.stream == 0 && i_tlast,
              $sformatf("abort beat of PPDU %0d: TKEEP %h stream %0d TLAST %0d", user.ppdu,
                        i_tkeep, user.stream, i_tlast));
        check(may_abort(case_index(int'(user.ppdu))),
              $sformatf("PPDU %0d aborted, expected to be received", user.ppdu));
        if (summary.exists($sformatf("kept_symbols_%0d", index)))
          check(dsym == summary_int($sformatf("kept_symbols_%0d", index), 0) && position == 0,
                $sformatf("abort beat of PPDU %0d at beat %0d of symbol %0d, expected after the last beat of symbol %0d",
                          ppdu, position, dsym, summary_int($sformatf("kept_symbols_%0d", index), 0) - 1));
        in_ppdu = 1'b0;
        ppdus_aborted++;
      end else begin
        if (!in_ppdu) open_ppdu(user);
        check_beat(user, i_tkeep, i_tlast);
        if (user.first_beat && summary.exists($sformatf("kept_symbols_%0d", index)))
          check(int'(user.dsym) < summary_int($sformatf("kept_symbols_%0d", index), 0),
                $sformatf("beat of symbol %0d of PPDU %0d, whose transmitter stopped before it",
                          user.dsym, ppdu));
        collect(i_tdata);
        position++;
        if (position == n_beats * n_ss) begin
          position = 0;
          dsym++;
        end
        if (i_tlast) begin
          check(reason_allowed(index, REASON_OK),
                $sformatf("PPDU %0d closed by TLAST, expected an abort", ppdu));
          in_ppdu = 1'b0;
          ppdus_closed++;
          if (case_pass(ppdu) == 0) tlast_cycle[index] = cycle;
        end
      end
    end
  end

endmodule
