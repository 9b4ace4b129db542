// PPDU control. A PPDU found by fine timing lands in the acquisition register
// and moves into its context entry as soon as that entry is free, and the
// issuer then sends its descriptors in order. Aborts, header verdicts and the
// framer's done pulses are queued per source and served one a cycle, and each
// served event that ends a PPDU puts a report in the report FIFO. The detector
// is armed only while nothing newer than the live count is still owed.
module ane_sequencer
  import ane_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_t                           i_cfg,
    input  logic                           i_commit_req,
    output logic                           o_commit_pending,
    output logic                           o_commit_refused,
    output carrier_t                       o_carrier,
    output logic                           o_det_arm,
    output logic                           o_det_restart,
    input  det_t                           i_det,
    input  sync_t                          i_sync,
    input  logic         [     SCNT_W-1:0] i_wr_cnt,
    input  logic                           i_rssi_valid,
    input  logic         [     RSSI_W-1:0] i_rssi,
    output logic                           o_desc_valid,
    output desc_t                          o_desc,
    input  logic                           i_desc_ready,
    input  logic                           i_feeder_idle,
    output logic                           o_wait_valid,
    output logic         [     SCNT_W-1:0] o_wait_cnt,
    input  logic                           i_overflow,
    input  logic                           i_overflow_wait,
    input  logic                           i_loss_check,
    input  logic         [     SCNT_W-1:0] i_loss_cnt,
    input  logic                           i_sig_loss,
    output logic                           o_loss_arm,
    input  logic                           i_hdr_done,
    input  logic         [     PPDU_W-1:0] i_hdr_done_ppdu,
    input  logic                           i_hdr_rsp_valid,
    input  logic         [     PPDU_W-1:0] i_hdr_rsp_ppdu,
    input  logic                           i_hdr_rsp_crc_ok,
    input  logic         [ HDR_INFO_W-1:0] i_hdr_rsp_info,
    output logic                           o_hdr_rsp_ready,
    input  icfo_t                          i_icfo,
    input  sinr_rpt_t                      i_sinr_rpt,
    input  logic                           i_sat_valid,
    input  logic         [     PPDU_W-1:0] i_sat_ppdu,
    input  logic         [SAT_COUNT_W-1:0] i_sat_count,
    input  logic                           i_ppdu_done,
    input  logic         [     PPDU_W-1:0] i_ppdu_done_ppdu,
    output ctx_table_t                     o_ctx,
    output track_table_t                   o_track,
    output abort_t                         o_abort,
    output logic                           o_rpt_tvalid,
    output logic         [      RPT_W-1:0] o_rpt_tdata,
    input  logic                           i_rpt_tready,
    output stat_ev_t                       o_stat,
    output logic                           o_busy,
    output logic                           o_armed
);

  localparam int unsigned TIMER_W = 17;
  localparam int unsigned LOG2_N_W = 4;
  localparam int unsigned NSYM_MAX = 512;

  // Samples past the last sample of a training region or of the PPDU after
  // which the loss check leaves it. The ingress reports a window at most
  // eight cycles after its last sample, so no window up to that sample is
  // still on its way.
  localparam int unsigned LOSS_TAIL = 16;

  // Length rule of the header: the data and midamble samples must fit in
  // NSYM_MAX (N + C). In units of N/16 a data symbol takes 17, 18 or 20 and a
  // MID symbol 20 at every size, so the largest n_sym that fits depends only
  // on the CP, the midamble period and the stream count. The header check
  // therefore compares n_sym with a constant table of those three fields.
  typedef struct packed {
    cp_e cp;
    mid_period_e period;
    logic [1:0] n_ss_m1;
  } length_key_t;

  localparam int unsigned LENGTH_KEYS = 2 ** $bits(length_key_t);

  typedef logic [LENGTH_KEYS-1:0][NSYM_W-1:0] length_table_t;

  function automatic int unsigned length_limit(input length_key_t key);
    int unsigned symbol_units;
    int unsigned budget;
    int unsigned period;
    int unsigned midamble_units;
    int unsigned limit;
    symbol_units = 16 + (1 << key.cp);
    budget = NSYM_MAX * symbol_units;
    if (key.period == MID_NONE) begin
      return NSYM_MAX;
    end
    period = 1 << mid_log2(key.period);
    midamble_units = 20 * n_mid(key.n_ss_m1);
    limit = 0;
    // Each n_sym in (k M, (k + 1) M] carries k midambles
    for (int unsigned k = 0; k * period < NSYM_MAX; k++) begin
      int unsigned fit;
      int unsigned top;
      if (budget >= k * midamble_units) begin
        fit = (budget - k * midamble_units) / symbol_units;
        top = ((k + 1) * period < NSYM_MAX) ? (k + 1) * period : NSYM_MAX;
        if (fit > top) begin
          fit = top;
        end
        if (fit > k * period) begin
          limit = fit;
        end
      end
    end
    return limit;
  endfunction

  function automatic length_table_t length_table();
    length_table_t table_out;
    for (int unsigned index = 0; index < LENGTH_KEYS; index++) begin
      table_out[index] = NSYM_W'(length_limit(length_key_t'($bits(length_key_t)'(index))));
    end
    return table_out;
  endfunction

  localparam length_table_t LENGTH_LIMIT = length_table();

  // Event sources, lowest index served first
  localparam int unsigned EV_DONE = 0;
  localparam int unsigned EV_VERDICT = 1;
  localparam int unsigned EV_TIMEOUT = 2;
  localparam int unsigned EV_OVERFLOW = 3;
  localparam int unsigned EV_OVERFLOW_WAIT = 4;
  localparam int unsigned EV_SIG_LOSS = 5;
  localparam int unsigned N_EV = 6;

  typedef enum logic [1:0] {
    NEWEST_NONE,
    NEWEST_OPEN,
    NEWEST_KNOWN
  } newest_e;

  // Registers
  carrier_t carrier_r;
  logic commit_pending_r;
  logic commit_refused_r;
  logic restart_r;
  logic [PPDU_W-1:0] ppdu_next_r;
  logic search_r;
  logic armed_r;

  logic acq_valid_r;
  logic [PPDU_W-1:0] acq_ppdu_r;
  logic [SCNT_W-1:0] acq_ltf_r;
  logic [NCO_W-1:0] acq_cfo_r;
  track_cfg_t acq_track_r;

  ctx_table_t ctx_r;
  track_table_t track_r;
  logic [1:0] pending_r;

  newest_e newest_r;
  logic [PPDU_W-1:0] newest_ppdu_r;
  logic [SCNT_W-1:0] newest_last_r;

  logic loss_valid_r;
  logic loss_known_r;
  logic [PPDU_W-1:0] loss_ppdu_r;
  logic [SCNT_W-1:0] loss_last_r;
  logic loss_mid_r;
  logic [SCNT_W-1:0] loss_gap_r;
  logic [SCNT_W-1:0] loss_step_r;
  logic [SCNT_W-1:0] skip_first_r;
  logic [SCNT_W-1:0] skip_last_r;
  logic skip_passed_r;

  logic hdr_wait_r;
  logic [PPDU_W-1:0] hdr_ppdu_r;
  logic [TIMER_W-1:0] hdr_timer_r;

  logic verdict_r;
  logic [PPDU_W-1:0] verdict_ppdu_r;
  logic verdict_crc_r;
  logic [HDR_INFO_W-1:0] verdict_info_r;
  logic span_valid_r;
  logic [PPDU_W-1:0] span_ppdu_r;
  logic [SCNT_W-1:0] span_r;
  logic [NSYM_W-1:0] mid_syms_r;
  logic span_mid_r;
  logic [SCNT_W-1:0] span_gap_r;
  logic [SCNT_W-1:0] span_step_r;
  logic end_valid_r;
  logic [PPDU_W-1:0] end_ppdu_r;
  logic [SCNT_W-1:0] end_span_r;

  logic [N_EV-1:0] ev_r;
  logic [PPDU_W-1:0] ev_ppdu_r[N_EV];
  abort_e verdict_reason_r;

  logic [PPDU_W-1:0] fed_ppdu_r;
  logic wait_valid_r;
  logic [SCNT_W-1:0] wait_cnt_r;
  logic [PPDU_W-1:0] wait_ppdu_r;

  abort_t abort_r;
  stat_ev_t stat_r;

  // Numerology helpers
  logic [LOG2_N_W-1:0] log2_n;
  logic [SCNT_W-1:0] n_samples;
  logic [SCNT_W-1:0] backoff;
  logic [ANT_CNT_W-1:0] active_ants;

  assign log2_n = fft_log2(carrier_r.bw);
  assign n_samples = SCNT_W'(fft_size(carrier_r.bw));
  assign backoff = n_samples >> 6;
  assign active_ants = ANT_CNT_W'(unsigned'($countones(carrier_r.ant_mask)));

  function automatic logic ctx_hit(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu);
  endfunction

  function automatic logic ctx_live(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu) && !ctx[ppdu[0]].aborted;
  endfunction

  // Event flags per source
  logic [N_EV-1:0] ev_set;
  logic [PPDU_W-1:0] ev_set_ppdu[N_EV];
  logic [N_EV-1:0] ev_pick;
  logic ev_any;
  logic [PPDU_W-1:0] ev_ppdu;
  logic ev_acq;
  logic ev_ctx;
  logic ev_slot;
  logic take_done;
  logic take_abort;
  abort_e take_reason;
  logic loss_judged;

  always_comb begin
    ev_pick = '0;
    for (int unsigned e = 0; e < N_EV; e++) begin
      if (ev_r[e] && (ev_pick == '0)) begin
        ev_pick[e] = 1'b1;
      end
    end
  end

  assign ev_any = |ev_r;

  always_comb begin
    ev_ppdu = '0;
    take_reason = ABORT_NONE;
    for (int unsigned e = 0; e < N_EV; e++) begin
      if (ev_pick[e]) begin
        ev_ppdu = ev_ppdu_r[e];
      end
    end
    case (1'b1)
      ev_pick[EV_VERDICT]: take_reason = verdict_reason_r;
      ev_pick[EV_TIMEOUT]: take_reason = ABORT_HDR_TIMEOUT;
      ev_pick[EV_OVERFLOW], ev_pick[EV_OVERFLOW_WAIT]: take_reason = ABORT_OVERFLOW;
      ev_pick[EV_SIG_LOSS]: take_reason = ABORT_SIG_LOSS;
      default: take_reason = ABORT_NONE;
    endcase
  end

  assign ev_slot = ev_ppdu[0];
  assign ev_acq = acq_valid_r && (acq_ppdu_r == ev_ppdu);
  assign ev_ctx = ctx_hit(ctx_r, ev_ppdu);
  assign take_done = ev_pick[EV_DONE] && ev_ctx;
  assign take_abort = ev_any && !ev_pick[EV_DONE] && (ev_acq || (ev_ctx && !ctx_r[ev_slot].aborted));

  // Acquisition and context table
  logic found;
  logic alloc;
  logic alloc_slot;
  logic issue_idle;
  logic issue_fresh;
  logic issue_held;
  logic [SCNT_W-1:0] issue_held_cnt;
  logic [PPDU_W-1:0] issue_ppdu;
  logic issue_start;
  logic issue_slot;
  logic issue_midamble;
  logic desc_accept;

  assign found = i_sync.valid && i_sync.found;
  assign alloc_slot = acq_ppdu_r[0];
  assign alloc = acq_valid_r && !ctx_r[alloc_slot].valid && !ev_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r <= 1'b0;
      acq_ppdu_r  <= '0;
      acq_ltf_r   <= '0;
      acq_cfo_r   <= '0;
      acq_track_r <= '0;
      ppdu_next_r <= '0;
    end else begin
      if (found) begin
        acq_valid_r <= 1'b1;
        acq_ppdu_r  <= ppdu_next_r;
        acq_ltf_r   <= i_sync.ltf_cnt;
        acq_cfo_r   <= i_sync.cfo;
        acq_track_r <= i_cfg.track;
        ppdu_next_r <= ppdu_next_r + 1'b1;
      end else if (alloc || (take_abort && ev_acq)) begin
        acq_valid_r <= 1'b0;
      end
    end
  end

  // Header verdict decode
  hdr_fields_t verdict_fields;
  length_key_t verdict_key;
  logic verdict_range_ok;
  logic verdict_live;

  assign verdict_fields = hdr_fields_t'(verdict_info_r);
  assign verdict_key = '{
          cp: verdict_fields.cp,
          period: verdict_fields.mid_period,
          n_ss_m1: verdict_fields.n_ss_m1
      };
  assign verdict_range_ok = (ANT_CNT_W'(verdict_fields.n_ss_m1) < active_ants)
      && (verdict_fields.modulation != MOD_RSVD) && (verdict_fields.cp != CP_RSVD)
      && (verdict_fields.n_sym != '0) && (verdict_fields.n_sym <= LENGTH_LIMIT[verdict_key]);
  assign verdict_live = verdict_r && ctx_live(ctx_r, verdict_ppdu_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      pending_r <= '0;
    end else begin
      if (alloc) begin
        ctx_r[alloc_slot] <= '0;
        ctx_r[alloc_slot].valid <= 1'b1;
        ctx_r[alloc_slot].ppdu <= acq_ppdu_r;
        ctx_r[alloc_slot].ltf_cnt <= acq_ltf_r;
        ctx_r[alloc_slot].cfo <= acq_cfo_r;
        pending_r[alloc_slot] <= 1'b1;
      end
      if (issue_start) begin
        pending_r[issue_slot] <= 1'b0;
      end
      if (verdict_live && verdict_crc_r && verdict_range_ok) begin
        ctx_r[verdict_ppdu_r[0]].hdr_ok <= 1'b1;
        ctx_r[verdict_ppdu_r[0]].hdr <= verdict_fields;
      end
      if (take_done) begin
        ctx_r[ev_slot].valid <= 1'b0;
        pending_r[ev_slot]   <= 1'b0;
      end else if (take_abort && !ev_acq) begin
        ctx_r[ev_slot].aborted <= 1'b1;
        pending_r[ev_slot] <= 1'b0;
      end
    end
  end

  assign o_ctx = ctx_r;

  // Update settings go with the context entry but stay out of ctx_t
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
    end else if (alloc) begin
      track_r[alloc_slot] <= acq_track_r;
    end
  end

  assign o_track = track_r;

  // Descriptor issue
  logic [PPDU_W-1:0] pending_age;

  // Both entries can wait only if the older one was allocated while the
  // issuer was busy, so the older PPDU number goes first.
  assign pending_age = ctx_r[1].ppdu - ctx_r[0].ppdu;
  assign issue_slot  = (pending_r == 2'b11) ? pending_age[PPDU_W-1] : pending_r[1];
  assign issue_start = issue_idle && (pending_r != '0) && !take_abort && !take_done;

  ane_seq_issue u_issue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_carrier   (carrier_r),
      .i_ctx       (ctx_r),
      .i_start     (issue_start),
      .i_start_slot(issue_slot),
      .o_idle      (issue_idle),
      .o_fresh     (issue_fresh),
      .o_held      (issue_held),
      .o_held_cnt  (issue_held_cnt),
      .o_ppdu      (issue_ppdu),
      .o_desc_valid(o_desc_valid),
      .o_desc      (o_desc),
      .i_desc_ready(i_desc_ready),
      .o_midamble  (issue_midamble)
  );

  assign desc_accept = o_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fed_ppdu_r <= '0;
    end else if (desc_accept) begin
      fed_ppdu_r <= o_desc.tag.ppdu;
    end
  end

  // Oldest sample that the feeder's keep count does not cover: the first
  // window of the oldest PPDU the feeder has not taken, or the MLTF4 window
  // held at the header gate until the feeder takes it. No later PPDU can wait
  // beside a held one, as the detector stays disarmed until that header is
  // decoded, and if one did the held window would still be the older one.
  logic wait_valid;
  logic wait_held;
  logic [SCNT_W-1:0] wait_ltf;
  logic [PPDU_W-1:0] wait_ppdu;

  always_comb begin
    wait_valid = 1'b1;
    wait_held  = 1'b0;
    wait_ltf   = acq_ltf_r;
    wait_ppdu  = acq_ppdu_r;
    if (issue_fresh && ctx_live(ctx_r, issue_ppdu)) begin
      wait_ltf  = ctx_r[issue_ppdu[0]].ltf_cnt;
      wait_ppdu = issue_ppdu;
    end else if (issue_held) begin
      wait_held = 1'b1;
      wait_ppdu = issue_ppdu;
    end else if (pending_r != '0) begin
      wait_ltf  = ctx_r[issue_slot].ltf_cnt;
      wait_ppdu = ctx_r[issue_slot].ppdu;
    end else if (!acq_valid_r) begin
      wait_valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= 1'b0;
      wait_cnt_r   <= '0;
      wait_ppdu_r  <= '0;
    end else begin
      wait_valid_r <= wait_valid;
      wait_cnt_r   <= wait_held ? issue_held_cnt : wait_ltf - backoff;
      wait_ppdu_r  <= wait_ppdu;
    end
  end

  assign o_wait_valid = wait_valid_r;
  assign o_wait_cnt   = wait_cnt_r;

  // Header request and response
  logic hdr_rsp_ready_r;
  logic rsp_accept;
  logic rsp_match;
  logic done_live;
  logic timeout;

  // Ready comes from a flop so that no path runs from the reset pin to the
  // port. It falls one cycle into reset and rises one cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_rsp_ready_r <= 1'b0;
    end else begin
      hdr_rsp_ready_r <= 1'b1;
    end
  end

  assign o_hdr_rsp_ready = hdr_rsp_ready_r;
  assign rsp_accept = i_hdr_rsp_valid && hdr_rsp_ready_r;
  assign done_live = i_hdr_done && ctx_live(ctx_r, i_hdr_done_ppdu);
  assign rsp_match = rsp_accept && ((hdr_wait_r && (i_hdr_rsp_ppdu == hdr_ppdu_r))
      || (done_live && (i_hdr_rsp_ppdu == i_hdr_done_ppdu)));

  // The timer counts the cycles since the i_hdr_done cycle, so a timeout of
  // 0 expires in that cycle itself. A response in the expiry cycle wins over
  // the timeout.
  logic timeout_wait;
  logic timeout_now;

  assign timeout_wait = hdr_wait_r && (hdr_timer_r >= TIMER_W'(i_cfg.hdr_timeout));
  assign timeout_now = done_live && (i_cfg.hdr_timeout == '0);
  assign timeout = (timeout_wait || timeout_now) && !rsp_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_wait_r  <= 1'b0;
      hdr_ppdu_r  <= '0;
      hdr_timer_r <= '0;
    end else begin
      if (rsp_match || timeout || (take_abort && !ev_acq && (ev_ppdu == hdr_ppdu_r))) begin
        hdr_wait_r <= 1'b0;
      end else if (done_live) begin
        hdr_wait_r  <= 1'b1;
        hdr_ppdu_r  <= i_hdr_done_ppdu;
        hdr_timer_r <= TIMER_W'(1);
      end else if (hdr_wait_r && !(&hdr_timer_r)) begin
        hdr_timer_r <= hdr_timer_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_r <= 1'b0;
      verdict_ppdu_r <= '0;
      verdict_crc_r <= 1'b0;
      verdict_info_r <= '0;
    end else begin
      verdict_r <= rsp_match;
      if (rsp_match) begin
        verdict_ppdu_r <= i_hdr_rsp_ppdu;
        verdict_crc_r  <= i_hdr_rsp_crc_ok;
        verdict_info_r <= i_hdr_rsp_info;
      end
    end
  end

  // Event capture
  assign ev_set[EV_DONE] = i_ppdu_done;
  assign ev_set_ppdu[EV_DONE] = i_ppdu_done_ppdu;
  assign ev_set[EV_VERDICT] = verdict_live && !(verdict_crc_r && verdict_range_ok);
  assign ev_set_ppdu[EV_VERDICT] = verdict_ppdu_r;
  assign ev_set[EV_TIMEOUT] = timeout;
  assign ev_set_ppdu[EV_TIMEOUT] = timeout_wait ? hdr_ppdu_r : i_hdr_done_ppdu;
  assign ev_set[EV_OVERFLOW] = i_overflow;
  assign ev_set_ppdu[EV_OVERFLOW] = fed_ppdu_r;
  assign ev_set[EV_OVERFLOW_WAIT] = i_overflow_wait;
  assign ev_set_ppdu[EV_OVERFLOW_WAIT] = wait_ppdu_r;
  assign ev_set[EV_SIG_LOSS] = i_loss_check && i_sig_loss && loss_judged;
  assign ev_set_ppdu[EV_SIG_LOSS] = loss_ppdu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
      verdict_reason_r <= ABORT_NONE;
      for (int unsigned e = 0; e < N_EV; e++) begin
        ev_ppdu_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < N_EV; e++) begin
        if (ev_set[e]) begin
          ev_r[e] <= 1'b1;
          ev_ppdu_r[e] <= ev_set_ppdu[e];
        end else if (ev_pick[e]) begin
          ev_r[e] <= 1'b0;
        end
      end
      if (ev_set[EV_VERDICT]) begin
        verdict_reason_r <= verdict_crc_r ? ABORT_HDR_RANGE : ABORT_HDR_CRC;
      end
    end
  end

  // Newest PPDU end, in three stages: the data span and the count of MID
  // symbols, then the midamble samples added, then the last sample
  logic [SCNT_W-1:0] span;
  logic [NSYM_W-1:0] mid_syms;
  logic [NSYM_W-1:0] midambles;
  logic [SCNT_W-1:0] mid_span;
  logic [SCNT_W-1:0] wr_past_last;

  // n_sym (N + C) + 2N + 25N/4 - 1 with C = N/16, N/8 or N/4
  always_comb begin
    logic [SCNT_W-1:0] n_sym;
    n_sym = SCNT_W'(verdict_fields.n_sym);
    span = (n_sym << log2_n) + ((n_sym << log2_n) >> (LOG2_N_W'(4) - LOG2_N_W'(verdict_fields.cp)))
        + (n_samples << 3) + (n_samples >> 2) - 1'b1;
  end

  // floor((n_sym - 1) / M) midambles of n_mid symbols
  assign midambles = (verdict_fields.n_sym - 1'b1) >> mid_log2(verdict_fields.mid_period);

  always_comb begin
    if (verdict_fields.mid_period == MID_NONE) begin
      mid_syms = '0;
    end else begin
      case (verdict_fields.n_ss_m1)
        2'd0: mid_syms = midambles;
        2'd1: mid_syms = midambles << 1;
        default: mid_syms = midambles << 2;
      endcase
    end
  end

  // Training regions of the loss check. From the end of one region the next
  // midamble starts M (N + C) samples later and lasts n_mid 5N/4 samples. A
  // window holds more than N/4 training samples when it ends from N/4
  // samples past the region's first sample to 3N/4 - 1 past its last, so the
  // skip bounds move by gap and step.
  logic [SCNT_W-1:0] period_span;
  logic [SCNT_W-1:0] midamble_span;

  assign period_span = ((n_samples + (n_samples >> (LOG2_N_W'(4) - LOG2_N_W'(verdict_fields.cp))))
      << mid_log2(
      verdict_fields.mid_period
  ));

  always_comb begin
    case (verdict_fields.n_ss_m1)
      2'd0: midamble_span = n_samples + (n_samples >> 2);
      2'd1: midamble_span = (n_samples << 1) + (n_samples >> 1);
      default: midamble_span = (n_samples << 2) + n_samples;
    endcase
  end

  // 5N/4 samples per MID symbol
  assign mid_span = (SCNT_W'(mid_syms_r) << log2_n) + (SCNT_W'(mid_syms_r) << (log2_n - LOG2_N_W'(2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= 1'b0;
      span_ppdu_r <= '0;
      span_r <= '0;
      mid_syms_r <= '0;
      span_mid_r <= 1'b0;
      span_gap_r <= '0;
      span_step_r <= '0;
      end_valid_r <= 1'b0;
      end_ppdu_r <= '0;
      end_span_r <= '0;
    end else begin
      span_valid_r <= verdict_live && verdict_crc_r && verdict_range_ok;
      span_ppdu_r <= verdict_ppdu_r;
      span_r <= span;
      mid_syms_r <= mid_syms;
      span_mid_r <= (verdict_fields.mid_period != MID_NONE);
      span_gap_r <= period_span - (n_samples >> 1) + SCNT_W'(2);
      span_step_r <= period_span + midamble_span;
      end_valid_r <= span_valid_r;
      end_ppdu_r <= span_ppdu_r;
      end_span_r <= span_r + mid_span;
    end
  end

  assign wr_past_last = i_wr_cnt - newest_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_r <= NEWEST_NONE;
      newest_ppdu_r <= '0;
      newest_last_r <= '0;
    end else begin
      if (found) begin
        newest_r <= NEWEST_OPEN;
        newest_ppdu_r <= ppdu_next_r;
      end else if (take_abort && (ev_ppdu == newest_ppdu_r)) begin
        newest_r <= NEWEST_NONE;
      end else if (end_valid_r && (end_ppdu_r == newest_ppdu_r) && (newest_r == NEWEST_OPEN)) begin
        newest_r <= NEWEST_KNOWN;
        newest_last_r <= ctx_r[end_ppdu_r[0]].ltf_cnt + end_span_r;
      end else if ((newest_r == NEWEST_KNOWN) && !wr_past_last[SCNT_W-1] && (wr_past_last != '0)) begin
        newest_r <= NEWEST_NONE;
      end
    end
  end

  // Signal-loss check of the newest PPDU. The ingress compares every window
  // of N samples that ends on a sub-block boundary and names its last
  // sample. A window below the limit counts unless more than N/4 of its
  // samples lie in a training region (MLTF1 to MLTF4, or a midamble) or it
  // ends after the PPDU's last sample. The MLTF region is known from T0, and
  // the skip bounds step from one midamble to the next once the live count
  // is LOSS_TAIL samples past the current one, which is at least 16 symbols
  // before the next.
  logic [SCNT_W-1:0] loss_from_first;
  logic [SCNT_W-1:0] loss_to_last;
  logic [SCNT_W-1:0] loss_to_end;
  logic [SCNT_W-1:0] wr_past_skip;
  logic [SCNT_W-1:0] wr_past_loss;
  logic loss_in_skip;
  logic [SCNT_W-1:0] loss_found_first;
  logic [SCNT_W-1:0] loss_found_last;
  logic loss_end;
  logic loss_stop;

  assign loss_from_first = i_loss_cnt - skip_first_r;
  assign loss_to_last = skip_last_r - i_loss_cnt;
  assign loss_to_end = loss_last_r - i_loss_cnt;
  assign loss_in_skip = !loss_from_first[SCNT_W-1] && !loss_to_last[SCNT_W-1];
  assign loss_judged = loss_valid_r && !loss_in_skip && !(loss_known_r && loss_to_end[SCNT_W-1]);

  assign wr_past_skip = i_wr_cnt - skip_last_r - SCNT_W'(LOSS_TAIL);
  assign wr_past_loss = i_wr_cnt - loss_last_r - SCNT_W'(LOSS_TAIL);
  assign loss_end = loss_known_r && !wr_past_loss[SCNT_W-1] && (wr_past_loss != '0);
  assign loss_stop = take_abort && (ev_ppdu == loss_ppdu_r);

  // MLTF1 starts at T0 + 13N/4 and MLTF4 ends at T0 + 33N/4 - 1, so the
  // skip runs from T0 + 7N/2 to T0 + 9N - 2
  assign loss_found_first = i_sync.ltf_cnt + (n_samples << 1) + n_samples + (n_samples >> 1);
  assign loss_found_last = i_sync.ltf_cnt + (n_samples << 3) + n_samples - SCNT_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_valid_r <= 1'b0;
      loss_known_r <= 1'b0;
      loss_ppdu_r <= '0;
      loss_last_r <= '0;
      loss_mid_r <= 1'b0;
      loss_gap_r <= '0;
      loss_step_r <= '0;
      skip_first_r <= '0;
      skip_last_r <= '0;
      skip_passed_r <= 1'b0;
    end else begin
      skip_passed_r <= 1'b0;
      if (found) begin
        loss_valid_r <= 1'b1;
        loss_known_r <= 1'b0;
        loss_ppdu_r  <= ppdu_next_r;
        skip_first_r <= loss_found_first;
        skip_last_r  <= loss_found_last;
      end else if (loss_stop || loss_end) begin
        loss_valid_r <= 1'b0;
        loss_known_r <= 1'b0;
      end else if (end_valid_r && loss_valid_r && (end_ppdu_r == loss_ppdu_r)) begin
        loss_known_r <= 1'b1;
        loss_last_r  <= ctx_r[end_ppdu_r[0]].ltf_cnt + end_span_r;
        loss_mid_r   <= span_mid_r;
        loss_gap_r   <= span_gap_r;
        loss_step_r  <= span_step_r;
      end else if (skip_passed_r) begin
        skip_first_r <= skip_last_r + loss_gap_r;
        skip_last_r  <= skip_last_r + loss_step_r;
      end else begin
        skip_passed_r <= loss_known_r && loss_mid_r && !wr_past_skip[SCNT_W-1]
            && (wr_past_skip != '0);
      end
    end
  end

  assign o_loss_arm = loss_valid_r;

  // Arming and commit
  logic idle_all;
  logic commit_now;
  logic carrier_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= 1'b0;
    end else if (i_det.valid) begin
      search_r <= 1'b1;
    end else if (i_sync.valid) begin
      search_r <= 1'b0;
    end
  end

  assign idle_all = !acq_valid_r && !ctx_r[0].valid && !ctx_r[1].valid && !search_r
      && !i_det.valid && !i_sync.valid && i_feeder_idle;
  assign commit_now = (commit_pending_r || i_commit_req) && idle_all;

  // A commit of the reserved bandwidth or of no antenna is refused in place
  // of the copy, and the live settings stay.
  assign carrier_ok = (i_cfg.carrier.bw != BW_RSVD) && (i_cfg.carrier.ant_mask != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carrier_r.bw <= BW_80;
      carrier_r.ant_mask <= '1;
      commit_pending_r <= 1'b0;
      commit_refused_r <= 1'b0;
      restart_r <= 1'b0;
      armed_r <= 1'b0;
    end else begin
      restart_r <= commit_now && carrier_ok;
      if (commit_now) begin
        if (carrier_ok) begin
          carrier_r <= i_cfg.carrier;
        end
        commit_refused_r <= !carrier_ok;
        commit_pending_r <= 1'b0;
      end else if (i_commit_req) begin
        commit_pending_r <= 1'b1;
      end
      armed_r <= i_cfg.enable && !commit_pending_r && !i_commit_req && !acq_valid_r && !found
          && (newest_r == NEWEST_NONE) && !search_r && !i_det.valid;
    end
  end

  assign o_carrier = carrier_r;
  assign o_commit_pending = commit_pending_r;
  assign o_commit_refused = commit_refused_r;
  assign o_det_restart = restart_r;
  assign o_det_arm = armed_r;
  assign o_armed = armed_r;
  assign o_busy = acq_valid_r || ctx_r[0].valid || ctx_r[1].valid;

  // Reports, aborts and events
  logic report;
  logic report_drop;

  assign report = (take_done && !ctx_r[ev_slot].aborted) || take_abort;

  ane_seq_report u_report (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_carrier          (carrier_r),
      .i_ctx              (ctx_r),
      .i_found            (found),
      .i_acq_valid        (acq_valid_r),
      .i_acq_ppdu         (acq_ppdu_r),
      .i_acq_ltf          (acq_ltf_r),
      .i_acq_cfo          (acq_cfo_r),
      .i_alloc            (alloc),
      .i_rssi_valid       (i_rssi_valid),
      .i_rssi             (i_rssi),
      .i_verdict          (verdict_live),
      .i_verdict_slot     (verdict_ppdu_r[0]),
      .i_verdict_crc      (verdict_crc_r),
      .i_verdict_fields_ok(verdict_crc_r && verdict_range_ok),
      .i_verdict_info     (verdict_info_r),
      .i_icfo             (i_icfo),
      .i_sinr_rpt         (i_sinr_rpt),
      .i_sat_valid        (i_sat_valid),
      .i_sat_ppdu         (i_sat_ppdu),
      .i_sat_count        (i_sat_count),
      .i_report           (report),
      .i_report_ppdu      (ev_ppdu),
      .i_report_acq       (take_abort && ev_acq),
      .i_report_reason    (take_done ? ABORT_NONE : take_reason),
      .i_midamble         (issue_midamble),
      .i_midamble_ppdu    (issue_ppdu),
      .o_rpt_tvalid       (o_rpt_tvalid),
      .o_rpt_tdata        (o_rpt_tdata),
      .i_rpt_tready       (i_rpt_tready),
      .o_drop             (report_drop)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= '0;
      stat_r  <= '0;
    end else begin
      abort_r.valid <= take_abort;
      abort_r.ppdu <= ev_ppdu;
      abort_r.reason <= take_reason;
      stat_r <= '0;
      stat_r.detect <= i_det.valid;
      stat_r.false_alarm <= i_sync.valid && !i_sync.found;
      stat_r.ppdu_ok <= take_done && !ctx_r[ev_slot].aborted;
      stat_r.hdr_crc <= take_abort && (take_reason == ABORT_HDR_CRC);
      stat_r.hdr_range <= take_abort && (take_reason == ABORT_HDR_RANGE);
      stat_r.hdr_timeout <= take_abort && (take_reason == ABORT_HDR_TIMEOUT);
      stat_r.overflow <= take_abort && (take_reason == ABORT_OVERFLOW);
      stat_r.sig_loss <= take_abort && (take_reason == ABORT_SIG_LOSS);
      stat_r.rpt_drop <= report_drop;
      stat_r.hdr_stale <= rsp_accept && !rsp_match;
      stat_r.commit_refused <= commit_now && !carrier_ok;
      stat_r.midamble <= issue_midamble;
    end
  end

  assign o_abort = abort_r;
  assign o_stat  = stat_r;

  wire unused_inputs;

  assign unused_inputs = ^{i_det.cnt, i_det.coarse_cfo,
                           i_cfg.det_thresh, i_cfg.det_plateau, i_cfg.ft_window, i_cfg.loss_shift,
                           i_cfg.smooth_thresh, i_cfg.smooth_off, i_cfg.llr_shift, i_cfg.dbg_en};

  // Assertions
`ifndef SYNTHESIS
  // The disable condition reads current values, so a check that compares
  // cycles also needs the reset high on its earlier edge: i_rst_n where it
  // starts, and this flop where it looks back.
  logic sva_past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_past_valid_r <= 1'b0;
    end else begin
      sva_past_valid_r <= 1'b1;
    end
  end

  initial begin
    assert ($bits(hdr_fields_t) == HDR_INFO_W)
    else $error("ane_sequencer: header info and decoded fields differ in width");
  end

  for (genvar e = 0; e < N_EV; e++) begin : g_ev_check
    a_event_not_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (ev_set[e] && ev_r[e]) |-> ev_pick[e])
    else $error("ane_sequencer: event %0d overwritten before it was served", e);
  end

  a_found_with_register_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found |-> !acq_valid_r)
  else $error("ane_sequencer: PPDU found while the acquisition register is full");

  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort.valid |-> (o_abort.reason != ABORT_NONE))
  else $error("ane_sequencer: abort without a reason");

  logic desc_stalled;

  assign desc_stalled = o_desc_valid && !i_desc_ready;

  a_desc_stable_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && desc_stalled |=> o_desc_valid)
  else $error("ane_sequencer: descriptor changed before it was taken");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && desc_stalled |=> $stable(
      o_desc
  ))
  else $error("ane_sequencer: descriptor changed before it was taken");

  a_entries_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ctx_r[0].valid && ctx_r[1].valid) |-> (ctx_r[0].ppdu[0] == 1'b0 && ctx_r[1].ppdu[0] == 1'b1))
  else $error("ane_sequencer: context entry holds a PPDU of the other slot");

  // A window held at the header gate is covered from the next cycle on
  logic sva_held_r;
  logic [SCNT_W-1:0] sva_held_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_held_r <= 1'b0;
      sva_held_cnt_r <= '0;
    end else begin
      sva_held_r <= issue_held;
      sva_held_cnt_r <= issue_held_cnt;
    end
  end

  a_held_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_held_r |-> o_wait_valid && (o_wait_cnt == sva_held_cnt_r))
  else $error("ane_sequencer: MLTF4 held at the header gate without overflow cover");

  // MLTF4 is due from the feeder's take of MLTF3 until its own take. Once its
  // gate has been seen shut, and up to the cycle the feeder takes it, the wait
  // count must not pass the window start on the descriptor port.
  logic sva_due_r;
  logic [PPDU_W-1:0] sva_due_ppdu_r;
  logic sva_due_live;
  logic sva_shut;
  logic sva_shut_r;
  logic sva_shut_d_r;
  logic [SCNT_W-1:0] sva_wait_lead;

  assign sva_due_live = sva_due_r && ctx_live(ctx_r, sva_due_ppdu_r);
  assign sva_shut = sva_due_live && (sva_shut_r || !ctx_r[sva_due_ppdu_r[0]].hdr_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_due_r <= 1'b0;
      sva_due_ppdu_r <= '0;
      sva_shut_r <= 1'b0;
      sva_shut_d_r <= 1'b0;
    end else begin
      if (desc_accept && o_desc.tag.kind == KIND_MLTF3) begin
        sva_due_r <= 1'b1;
        sva_due_ppdu_r <= o_desc.tag.ppdu;
      end else if ((desc_accept && o_desc.tag.kind == KIND_MLTF4) || !sva_due_live) begin
        sva_due_r <= 1'b0;
      end
      sva_shut_r   <= sva_shut && !desc_accept;
      sva_shut_d_r <= sva_shut;
    end
  end

  assign sva_wait_lead = o_desc.start_cnt - o_wait_cnt;

  a_held_window_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_shut_d_r |-> o_wait_valid && (o_desc.tag.kind == KIND_MLTF4) && !sva_wait_lead[SCNT_W-1])
  else $error("ane_sequencer: wait count passed the held MLTF4 window");

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_det_restart |-> !o_busy)
  else $error("ane_sequencer: carrier changed with a PPDU in flight");

  a_carrier_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_carrier.bw != BW_RSVD) && (o_carrier.ant_mask != '0))
  else $error("ane_sequencer: live carrier holds the reserved bandwidth or no antenna");

  carrier_t sva_carrier_r;

  always_ff @(posedge i_clk) begin
    sva_carrier_r <= carrier_r;
  end

  a_refused_keeps_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_past_valid_r && o_stat.commit_refused |-> (o_carrier == sva_carrier_r))
  else $error("ane_sequencer: refused commit changed the live carrier");

  a_refused_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat.commit_refused |-> o_commit_refused && !o_det_restart)
  else $error("ane_sequencer: refused commit without its status, or with a restart");

  // Return to search: each queued event is served within N_EV cycles, and a
  // served abort of the newest PPDU or a false alarm arms the detector two
  // cycles later unless a detection, a commit or ENABLE intervenes
  for (genvar e = 0; e < N_EV; e++) begin : g_ev_served
    a_event_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && sva_past_valid_r && $rose(
        ev_r[e]
    ) |-> ##[0:N_EV-1] ev_pick[e])
    else $error("ane_sequencer: event %0d waited more than %0d cycles", e, N_EV);
  end

  logic sva_rearm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_rearm_r <= 1'b0;
    end else begin
      sva_rearm_r <= (take_abort && ev_ppdu == newest_ppdu_r && !found && !search_r)
          || (i_sync.valid && !i_sync.found && newest_r == NEWEST_NONE);
    end
  end

  a_rearm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && sva_rearm_r && i_cfg.enable && !commit_pending_r && !i_commit_req && !acq_valid_r
      && !search_r && !i_det.valid && !found |=> o_det_arm)
  else $error("ane_sequencer: detector not armed after an abort or a false alarm");

  // An entry is freed only after the framer's done for its PPDU
  logic [1:0] sva_done_seen_r;
  logic sva_done_hit;

  assign sva_done_hit = i_ppdu_done && ctx_hit(ctx_r, i_ppdu_done_ppdu);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_done_seen_r <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (alloc && alloc_slot == 1'(k)) begin
          sva_done_seen_r[k] <= 1'b0;
        end else if (sva_done_hit && i_ppdu_done_ppdu[0] == 1'(k)) begin
          sva_done_seen_r[k] <= 1'b1;
        end
      end
    end
  end

  // A write to the tracking register never reaches a PPDU in flight
  for (genvar k = 0; k < 2; k++) begin : g_track_check
    a_track_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && ctx_r[k].valid |=> $stable(
        track_r[k]
    ))
    else $error("ane_sequencer: update settings of entry %0d changed while it was valid", k);
  end

  for (genvar k = 0; k < 2; k++) begin : g_free_check
    a_free_after_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_past_valid_r && $fell(
        ctx_r[k].valid
    ) |-> sva_done_seen_r[k])
    else $error("ane_sequencer: entry %0d freed before its last beat was accepted", k);
  end

  // The loss verdict on the last window of N samples that ends at or before
  // the PPDU's last sample is served before the framer's done of the PPDU
  logic sva_loss_known_r;
  logic sva_loss_final_r;
  logic [PPDU_W-1:0] sva_loss_ppdu_r;
  logic [SCNT_W-1:0] sva_loss_after_r;
  logic [SCNT_W-1:0] sva_loss_lead;

  assign sva_loss_lead = i_loss_cnt - sva_loss_after_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_loss_known_r <= 1'b0;
      sva_loss_final_r <= 1'b0;
      sva_loss_ppdu_r  <= '0;
      sva_loss_after_r <= '0;
    end else if (found) begin
      sva_loss_known_r <= 1'b0;
      sva_loss_final_r <= 1'b0;
      sva_loss_ppdu_r  <= ppdu_next_r;
    end else if (loss_valid_r && loss_known_r && !sva_loss_known_r) begin
      sva_loss_known_r <= 1'b1;
      sva_loss_after_r <= loss_last_r - (n_samples >> 3);
    end else if (sva_loss_known_r && i_loss_check && !sva_loss_lead[SCNT_W-1]
                 && (sva_loss_lead != '0)) begin
      sva_loss_final_r <= 1'b1;
    end
  end

  a_loss_verdict_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ppdu_done && (i_ppdu_done_ppdu == sva_loss_ppdu_r) && sva_loss_known_r
      && ctx_live(
      ctx_r, i_ppdu_done_ppdu
  ) |-> sva_loss_final_r && !ev_r[EV_SIG_LOSS])
  else
    $error(
        "ane_sequencer: PPDU %0d done before the loss verdict on its last window", i_ppdu_done_ppdu
    );
`endif

endmodule
