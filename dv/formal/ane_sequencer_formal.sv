// Formal harness of the sequencer. Inputs are free within the rules of the
// interface page, with the header timeout cut to at most 15 cycles.
// FORCED_DETECT lets the detector fire while MLTF4 is held as well.
module ane_sequencer_formal
  import ane_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input det_t                  i_det,
    input sync_t                 i_sync,
    input logic [SCNT_W-1:0]     i_wr_cnt,
    input logic                  i_rssi_valid,
    input logic [31:0]           i_rssi,
    input logic                  i_desc_ready,
    input logic                  i_feeder_idle,
    input logic                  i_overflow,
    input logic                  i_overflow_wait,
    input logic                  i_loss_check,
    input logic [SCNT_W-1:0]     i_loss_cnt,
    input logic                  i_sig_loss,
    input logic                  i_hdr_done,
    input logic [PPDU_W-1:0]     i_hdr_done_ppdu,
    input logic                  i_hdr_rsp_valid,
    input logic [PPDU_W-1:0]     i_hdr_rsp_ppdu,
    input logic                  i_hdr_rsp_crc_ok,
    input logic [HDR_INFO_W-1:0] i_hdr_rsp_info,
    input icfo_t                 i_icfo,
    input sinr_rpt_t             i_sinr_rpt,
    input logic                  i_sat_valid,
    input logic [PPDU_W-1:0]     i_sat_ppdu,
    input logic [5:0]            i_sat_count,
    input logic                  i_ppdu_done,
    input logic [PPDU_W-1:0]     i_ppdu_done_ppdu,
    input logic                  i_rpt_tready
);

  // Cycles from a served abort or a false alarm to the arm
  localparam int unsigned ARM_CYCLES = 2;
  localparam int unsigned EVENT_GAP = 16;

  logic commit_pending;
  logic commit_refused;
  carrier_t carrier;
  logic det_arm;
  logic det_restart;
  logic desc_valid;
  desc_t desc;
  logic wait_valid;
  logic [SCNT_W-1:0] wait_cnt;
  logic loss_arm;
  logic hdr_rsp_ready;
  ctx_table_t ctx;
  track_cfg_t [1:0] track;
  abort_t abort;
  logic rpt_tvalid;
  logic [RPT_W-1:0] rpt_tdata;
  stat_ev_t stat;
  logic busy;
  logic armed;

  ane_sequencer u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_commit_req    (1'b0),
      .o_commit_pending(commit_pending),
      .o_commit_refused(commit_refused),
      .o_carrier       (carrier),
      .o_det_arm       (det_arm),
      .o_det_restart   (det_restart),
      .i_det           (i_det),
      .i_sync          (i_sync),
      .i_wr_cnt        (i_wr_cnt),
      .i_rssi_valid    (i_rssi_valid),
      .i_rssi          (i_rssi),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .i_desc_ready    (i_desc_ready),
      .i_feeder_idle   (i_feeder_idle),
      .o_wait_valid    (wait_valid),
      .o_wait_cnt      (wait_cnt),
      .i_overflow      (i_overflow),
      .i_overflow_wait (i_overflow_wait),
      .i_loss_check    (i_loss_check),
      .i_loss_cnt      (i_loss_cnt),
      .i_sig_loss      (i_sig_loss),
      .o_loss_arm      (loss_arm),
      .i_hdr_done      (i_hdr_done),
      .i_hdr_done_ppdu (i_hdr_done_ppdu),
      .i_hdr_rsp_valid (i_hdr_rsp_valid),
      .i_hdr_rsp_ppdu  (i_hdr_rsp_ppdu),
      .i_hdr_rsp_crc_ok(i_hdr_rsp_crc_ok),
      .i_hdr_rsp_info  (i_hdr_rsp_info),
      .o_hdr_rsp_ready (hdr_rsp_ready),
      .i_icfo          (i_icfo),
      .i_sinr_rpt      (i_sinr_rpt),
      .i_sat_valid     (i_sat_valid),
      .i_sat_ppdu      (i_sat_ppdu),
      .i_sat_count     (i_sat_count),
      .i_ppdu_done     (i_ppdu_done),
      .i_ppdu_done_ppdu(i_ppdu_done_ppdu),
      .o_ctx           (ctx),
      .o_track         (track),
      .o_abort         (abort),
      .o_rpt_tvalid    (rpt_tvalid),
      .o_rpt_tdata     (rpt_tdata),
      .i_rpt_tready    (i_rpt_tready),
      .o_stat          (stat),
      .o_busy          (busy),
      .o_armed         (armed)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  logic check;

  assign check = i_rst_n && started_r;

  //--------------------------------------------------------------------------
  // Environment
  //--------------------------------------------------------------------------
  cfg_t cfg_fixed;
  cfg_t cfg_r;
  logic confirming_r;
  logic [PPDU_W-1:0] found_count_r;
  logic [4:0] gap_r[6];
  logic [5:0] pulse;

  assign pulse = {i_ppdu_done, i_overflow, i_overflow_wait, i_sig_loss, i_hdr_done,
                  u_dut.rsp_match};

  always_comb begin
    cfg_fixed = i_cfg;
    cfg_fixed.track = '0;
  end

  always_ff @(posedge i_clk) begin
    cfg_r <= cfg_fixed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirming_r <= 1'b0;
      found_count_r <= '0;
      for (int s = 0; s < 6; s++) begin
        gap_r[s] <= 5'(EVENT_GAP);
      end
    end else begin
      if (i_det.valid) begin
        confirming_r <= 1'b1;
      end else if (i_sync.valid) begin
        confirming_r <= 1'b0;
      end
      if (i_sync.valid && i_sync.found) begin
        found_count_r <= found_count_r + 1'b1;
      end
      for (int s = 0; s < 6; s++) begin
        if (pulse[s]) begin
          gap_r[s] <= '0;
        end else if (gap_r[s] != 5'(EVENT_GAP)) begin
          gap_r[s] <= gap_r[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!check) begin
      assume (i_cfg.enable);
    end
    if (check) begin
      // Settings are static, the carrier is never recommitted. The update
      // settings alone may change in any cycle.
      assume (i_cfg.enable);
      assume (i_cfg.hdr_timeout < 16'd16);
      assume (cfg_fixed == cfg_r);
      // The detector fires only while armed, and fine timing answers it once
`ifndef FORCED_DETECT
      assume (!i_det.valid || det_arm);
`else
      // Also while MLTF4 is held, so that a newer PPDU can wait meanwhile
      assume (!i_det.valid || det_arm || u_dut.issue_held);
`endif
      assume (!i_sync.valid || confirming_r);
      assume (!(i_det.valid && i_sync.valid));
      // Every event source pulses at most once in EVENT_GAP cycles
      for (int s = 0; s < 6; s++) begin
        assume (!pulse[s] || gap_r[s] == 5'(EVENT_GAP));
      end
      // The framer ends only PPDUs that hold an entry
      if (i_ppdu_done) begin
        assume (ctx[i_ppdu_done_ppdu[0]].valid && ctx[i_ppdu_done_ppdu[0]].ppdu == i_ppdu_done_ppdu);
      end
      // The framer requests each header once, so never after its verdict
      if (i_hdr_done && ctx[i_hdr_done_ppdu[0]].valid
          && ctx[i_hdr_done_ppdu[0]].ppdu == i_hdr_done_ppdu) begin
        assume (!ctx[i_hdr_done_ppdu[0]].hdr_ok);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Return to search. An abort event is queued in the cycle after its pulse
  // and served once the sources ahead of it are, at most one cycle each. A
  // served abort of the newest PPDU arms the detector two cycles later, and
  // so does a false alarm, unless a new detection has started.
  //--------------------------------------------------------------------------
  logic [PPDU_W-1:0] newest;
  logic [2:0] queue_age_r[6];
  logic newest_abort;
  logic false_alarm;
  logic [1:0] arm_wait_r;

  assign newest = found_count_r - 1'b1;
  assign newest_abort = u_dut.take_abort && u_dut.ev_ppdu == newest && found_count_r != '0;
  assign false_alarm = i_sync.valid && !i_sync.found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_wait_r <= '0;
      for (int e = 0; e < 6; e++) begin
        queue_age_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < 6; e++) begin
        if (u_dut.ev_set[e] || !u_dut.ev_r[e] || u_dut.ev_pick[e]) begin
          queue_age_r[e] <= '0;
        end else if (queue_age_r[e] != 3'd7) begin
          queue_age_r[e] <= queue_age_r[e] + 1'b1;
        end
      end
      if (det_arm || i_det.valid || (i_sync.valid && i_sync.found)) begin
        arm_wait_r <= '0;
      end else if ((newest_abort && !confirming_r) || false_alarm) begin
        arm_wait_r <= 2'd1;
      end else if (arm_wait_r != '0 && arm_wait_r != 2'd3) begin
        arm_wait_r <= arm_wait_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int e = 0; e < 6; e++) begin
        assert (queue_age_r[e] <= 3'(e));
      end
      // A forced detection keeps the detector disarmed by the last-sample rule
`ifndef FORCED_DETECT
      assert (arm_wait_r <= 2'(ARM_CYCLES));
`endif
    end
  end

  // Invariants that make the proof inductive
  logic [5:0] timeout_cycles;

  assign timeout_cycles = 6'(i_cfg.hdr_timeout);

  always_comb begin
    if (check) begin
      assert (u_dut.search_r == confirming_r);
      assert (!u_dut.commit_pending_r);
      assert (u_dut.ppdu_next_r == found_count_r);
`ifndef FORCED_DETECT
      if (confirming_r) begin
        assert (u_dut.newest_r == 2'd0 && !u_dut.acq_valid_r);
      end
      if (arm_wait_r != '0) begin
        assert (!confirming_r && u_dut.newest_r == 2'd0 && !u_dut.acq_valid_r);
      end
`endif
      assert (u_dut.newest_r != 2'd3);
      if (u_dut.acq_valid_r) begin
        assert (u_dut.acq_ppdu_r == newest);
      end
      if (u_dut.newest_r != 2'd0) begin
        assert (u_dut.newest_ppdu_r == newest);
      end
      for (int s = 0; s < 6; s++) begin
        assert (gap_r[s] <= 5'(EVENT_GAP));
      end
      if (u_dut.ev_r[0]) assert (gap_r[5] == 5'(queue_age_r[0]));
      if (u_dut.ev_r[1]) assert (gap_r[0] == 5'(queue_age_r[1]) + 5'd1);
      if (u_dut.ev_r[3]) assert (gap_r[4] == 5'(queue_age_r[3]));
      if (u_dut.ev_r[4]) assert (gap_r[3] == 5'(queue_age_r[4]));
      if (u_dut.ev_r[5]) assert (gap_r[2] == 5'(queue_age_r[5]));
      if (u_dut.verdict_r) assert (gap_r[0] == 5'd0);
      if (u_dut.hdr_wait_r) begin
        assert (u_dut.hdr_timer_r != '0 && u_dut.hdr_timer_r <= 17'(i_cfg.hdr_timeout) + 17'd1);
        assert (5'(u_dut.hdr_timer_r) == gap_r[1] + 5'd1);
      end
      if (u_dut.ev_r[2]) begin
        assert (6'(gap_r[1]) == ((6'(queue_age_r[2]) + timeout_cycles > 6'(EVENT_GAP)) ? 6'(EVENT_GAP)
            : 6'(queue_age_r[2]) + timeout_cycles));
      end
    end
  end

  //--------------------------------------------------------------------------
  // Context table: an entry is freed only after the framer's done for its
  // PPDU, numbers go in turn, and an abort sticks
  //--------------------------------------------------------------------------
  ctx_table_t ctx_d_r;
  logic [1:0] done_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_d_r <= '0;
      done_seen_r <= '0;
    end else begin
      ctx_d_r <= ctx;
      for (int e = 0; e < 2; e++) begin
        if (ctx[e].valid && !ctx_d_r[e].valid) begin
          done_seen_r[e] <= 1'b0;
        end
        if (i_ppdu_done && i_ppdu_done_ppdu[0] == 1'(e) && ctx[e].valid
            && ctx[e].ppdu == i_ppdu_done_ppdu) begin
          done_seen_r[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int e = 0; e < 2; e++) begin
        if (ctx_d_r[e].valid && !ctx[e].valid) begin
          assert (done_seen_r[e]);
        end
        if (ctx[e].valid) begin
          assert (ctx[e].ppdu[0] == 1'(e));
        end
        if (ctx[e].valid && ctx_d_r[e].valid) begin
          assert (ctx[e].ppdu == ctx_d_r[e].ppdu);
          assert (ctx[e].aborted || !ctx_d_r[e].aborted);
        end
        if (ctx[e].valid && !ctx_d_r[e].valid) begin
          assert (!ctx[e].aborted && !ctx[e].hdr_ok);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Update settings: an entry takes the settings of the cycle in which its
  // PPDU was found and keeps them until it is freed, whatever is written in
  // between. The harness keeps the found value per PPDU parity.
  //--------------------------------------------------------------------------
  track_cfg_t [1:0] found_track_r;
  track_cfg_t [1:0] track_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_track_r <= '0;
      track_d_r <= '0;
    end else begin
      if (i_sync.valid && i_sync.found) begin
        found_track_r[found_count_r[0]] <= i_cfg.track;
      end
      track_d_r <= track;
    end
  end

  always_comb begin
    if (check) begin
      for (int e = 0; e < 2; e++) begin
        if (ctx[e].valid && !ctx_d_r[e].valid) begin
          assert (track[e] == found_track_r[e]);
        end
        if (ctx[e].valid && ctx_d_r[e].valid) begin
          assert (track[e] == track_d_r[e]);
        end
      end
      if (u_dut.acq_valid_r) begin
        assert (u_dut.acq_track_r == found_track_r[u_dut.acq_ppdu_r[0]]);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Header gate: MLTF4 is due once the feeder has taken MLTF3, until the
  // feeder takes it or the PPDU is aborted or freed. It is held if its entry
  // has no header verdict while it is due, and from the next cycle on the
  // wait count names the held window for as long as it stays due.
  //--------------------------------------------------------------------------
  logic desc_take;
  logic due_r;
  logic [PPDU_W-1:0] due_ppdu_r;
  logic [SCNT_W-1:0] due_cnt_r;
  logic due_live;
  logic gate_held_r;
  logic held;
  logic held_r;
  logic [SCNT_W-1:0] held_cnt_r;
  logic [SCNT_W-1:0] n_samples;
  logic [OFFSET_W-1:0] field_offset;

  assign desc_take = desc_valid && i_desc_ready;
  assign n_samples = SCNT_W'(fft_size(carrier.bw));

  // Offset of the issuer's field up to MLTF4, from the field table
  always_comb begin
    logic [OFFSET_W-1:0] n;
    n = OFFSET_W'(fft_size(carrier.bw));
    case (u_dut.u_issue.kind_r)
      KIND_LTF1: field_offset = '0;
      KIND_LTF2: field_offset = n;
      default:
      field_offset = (n << 1) + (n >> 2)
          + OFFSET_W'($bits(kind_e)'(u_dut.u_issue.kind_r) - $bits(kind_e)'(2)) * (n + (n >> 2));
    endcase
  end
  assign due_live = ctx[due_ppdu_r[0]].valid && ctx[due_ppdu_r[0]].ppdu == due_ppdu_r
      && !ctx[due_ppdu_r[0]].aborted;
  assign held = due_r && due_live && (gate_held_r || !ctx[due_ppdu_r[0]].hdr_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= 1'b0;
      due_ppdu_r <= '0;
      due_cnt_r <= '0;
      gate_held_r <= 1'b0;
      held_r <= 1'b0;
      held_cnt_r <= '0;
    end else begin
      if (desc_take && desc.tag.kind == KIND_MLTF3) begin
        due_r <= 1'b1;
        due_ppdu_r <= desc.tag.ppdu;
        due_cnt_r <= desc.start_cnt + n_samples + (n_samples >> 2);
        gate_held_r <= 1'b0;
      end else if ((desc_take && desc.tag.kind == KIND_MLTF4) || !due_live) begin
        due_r <= 1'b0;
        gate_held_r <= 1'b0;
      end else begin
        gate_held_r <= held;
      end
      held_r <= held;
      held_cnt_r <= due_cnt_r;
    end
  end

  always_comb begin
    if (check) begin
      assert (!u_dut.issue_fresh || u_dut.u_issue.kind_r == KIND_LTF1);
      // The issuer's PPDU sits in its own slot, and only live entries wait
      if (u_dut.u_issue.state_r != 2'd0) begin
        assert (u_dut.u_issue.slot_r == u_dut.u_issue.ppdu_r[0]);
      end
      for (int e = 0; e < 2; e++) begin
        if (u_dut.pending_r[e]) begin
          assert (ctx[e].valid && !ctx[e].aborted);
        end
      end
      if (u_dut.u_issue.kind_r != KIND_DATA && u_dut.u_issue.kind_r != KIND_MID) begin
        assert (u_dut.u_issue.offset_r == field_offset);
      end
      // The offered descriptor is the issuer's present one
      if (desc_valid) begin
        assert (desc.tag.ppdu == u_dut.u_issue.ppdu_r && desc.tag.kind == u_dut.u_issue.kind_r);
        assert (desc.start_cnt == u_dut.issue_held_cnt);
      end
      // A due MLTF4 of a live PPDU is the issuer's
      if (due_r && due_live) begin
        assert (u_dut.u_issue.state_r != 2'd0);
        assert (u_dut.u_issue.ppdu_r == due_ppdu_r && u_dut.u_issue.kind_r == KIND_MLTF4);
        assert (u_dut.issue_held_cnt == due_cnt_r);
        assert (!gate_held_r || u_dut.issue_held);
      end
      if (held_r) begin
        assert (wait_valid && wait_cnt == held_cnt_r);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Midambles: from MLTF4 on, every descriptor of a live PPDU follows the
  // one the feeder took before it by the midamble rule of the air interface
  // page, with the offset step of the field table, and none follows the
  // last data symbol. The header in force is the one of the take, because
  // the issuer chooses its next field then.
  //--------------------------------------------------------------------------
  typedef struct packed {
    kind_e kind;
    logic [DSYM_W-1:0] dsym;
    logic [MID_IDX_W-1:0] mid;
    logic [OFFSET_W-1:0] offset;
  } field_t;

  logic taken_valid_r;
  logic [PPDU_W-1:0] taken_ppdu_r;
  field_t taken_r;
  hdr_fields_t taken_hdr_r;
  logic issue_stale_r;
  logic issue_live;
  logic issue_busy;
  logic issue_payload;
  field_t next_field;
  field_t issue_field;
  field_t offered_field;
  logic next_exists;

  // Next field after the one taken, from the header of the take
  always_comb begin
    logic [OFFSET_W-1:0] n;
    logic [OFFSET_W-1:0] data_step;
    logic [OFFSET_W-1:0] train_step;
    logic [NSYM_W-1:0] following;
    logic [NSYM_W-1:0] period;
    logic [MID_IDX_W:0] mids;
    n = OFFSET_W'(fft_size(carrier.bw));
    case (taken_hdr_r.cp)
      CP_1_16: data_step = n + (n >> 4);
      CP_1_8:  data_step = n + (n >> 3);
      default: data_step = n + (n >> 2);
    endcase
    train_step = n + (n >> 2);
    case (taken_hdr_r.mid_period)
      MID_16:  period = NSYM_W'(16);
      MID_32:  period = NSYM_W'(32);
      MID_64:  period = NSYM_W'(64);
      default: period = '0;
    endcase
    case (taken_hdr_r.n_ss_m1)
      2'd0:    mids = 3'd1;
      2'd1:    mids = 3'd2;
      default: mids = 3'd4;
    endcase
    following = NSYM_W'(taken_r.dsym) + 1'b1;
    next_field = '{kind: KIND_DATA, dsym: taken_r.dsym, mid: '0,
                   offset: taken_r.offset + data_step};
    next_exists = 1'b1;
    case (taken_r.kind)
      KIND_MLTF4: begin
        next_exists = (taken_hdr_r.n_sym != '0);
        next_field.dsym = '0;
      end
      KIND_DATA: begin
        next_exists = (following < taken_hdr_r.n_sym);
        next_field.dsym = DSYM_W'(following);
        if ((period != '0) && ((following & (period - 1'b1)) == '0)) begin
          next_field.kind = KIND_MID;
          next_field.offset = taken_r.offset + train_step;
        end
      end
      KIND_MID: begin
        next_exists = (NSYM_W'(taken_r.dsym) < taken_hdr_r.n_sym);
        if ((MID_IDX_W + 1)'(taken_r.mid) + 1'b1 < mids) begin
          next_field.kind = KIND_MID;
          next_field.mid = taken_r.mid + 1'b1;
          next_field.offset = taken_r.offset + train_step;
        end
      end
      default: next_exists = 1'b0;
    endcase
  end

  assign issue_busy = (u_dut.u_issue.state_r != 2'd0);
  assign issue_live = ctx[u_dut.u_issue.ppdu_r[0]].valid
      && ctx[u_dut.u_issue.ppdu_r[0]].ppdu == u_dut.u_issue.ppdu_r
      && !ctx[u_dut.u_issue.ppdu_r[0]].aborted;
  assign issue_payload = (u_dut.u_issue.kind_r == KIND_DATA) || (u_dut.u_issue.kind_r == KIND_MID);
  assign issue_field = '{
          kind: u_dut.u_issue.kind_r,
          dsym: u_dut.u_issue.dsym_r,
          mid: u_dut.u_issue.mid_r,
          offset: u_dut.u_issue.offset_r
      };
  assign offered_field = '{
          kind: desc.tag.kind,
          dsym: desc.tag.dsym,
          mid: desc.tag.mid,
          offset: desc.tag.offset
      };

  // The last take counts from the issuer's start of a PPDU. A PPDU that the
  // issuer has seen dead stays out of the check until the issuer is idle,
  // as an offered descriptor is kept until the feeder takes it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_valid_r <= 1'b0;
      taken_ppdu_r <= '0;
      taken_r <= '0;
      taken_hdr_r <= '0;
      issue_stale_r <= 1'b0;
    end else begin
      if (u_dut.issue_start) begin
        taken_valid_r <= 1'b0;
      end else if (desc_take) begin
        taken_valid_r <= 1'b1;
        taken_ppdu_r <= desc.tag.ppdu;
        taken_r <= offered_field;
        taken_hdr_r <= ctx[desc.tag.ppdu[0]].hdr;
      end
      issue_stale_r <= issue_busy && (issue_stale_r || !issue_live);
    end
  end

  always_comb begin
    if (check) begin
      // The descriptor offered is the issuer's present field
      if (desc_valid) begin
        assert (desc.tag.offset == u_dut.u_issue.offset_r);
        assert (desc.tag.dsym == (issue_payload ? u_dut.u_issue.dsym_r : '0));
        assert (desc.tag.mid == ((u_dut.u_issue.kind_r == KIND_MID) ? u_dut.u_issue.mid_r : '0));
      end
      // The issuer holds a defined kind
      assert ($bits(kind_e)'(u_dut.u_issue.kind_r) <= $bits(kind_e)'(KIND_MID));
      // The last take is the field before the issuer's own up to MLTF4
      if (issue_busy && u_dut.u_issue.kind_r == KIND_LTF1) begin
        assert (!taken_valid_r);
      end
      if (issue_busy && !issue_payload && u_dut.u_issue.kind_r != KIND_LTF1) begin
        assert (taken_valid_r && taken_ppdu_r == u_dut.u_issue.ppdu_r);
        assert ($bits(kind_e)'(taken_r.kind) + 1'b1 == $bits(kind_e)'(u_dut.u_issue.kind_r));
      end
      // A header is accepted with n_sym in range only
      for (int e = 0; e < 2; e++) begin
        if (ctx[e].valid && ctx[e].hdr_ok) begin
          assert (ctx[e].hdr.n_sym != '0);
        end
      end
      // A header is decoded once per PPDU, so it stays for the PPDU's data
      if (u_dut.hdr_wait_r && ctx[u_dut.hdr_ppdu_r[0]].valid
          && ctx[u_dut.hdr_ppdu_r[0]].ppdu == u_dut.hdr_ppdu_r) begin
        assert (!ctx[u_dut.hdr_ppdu_r[0]].hdr_ok);
      end
      if (u_dut.verdict_r && ctx[u_dut.verdict_ppdu_r[0]].valid
          && ctx[u_dut.verdict_ppdu_r[0]].ppdu == u_dut.verdict_ppdu_r) begin
        assert (!ctx[u_dut.verdict_ppdu_r[0]].hdr_ok);
      end
      if (issue_busy && issue_live && !issue_stale_r
          && (issue_payload || (desc_valid && u_dut.u_issue.kind_r == KIND_MLTF4))) begin
        assert (ctx[u_dut.u_issue.ppdu_r[0]].hdr_ok);
      end
      if (issue_busy && issue_payload && issue_live && !issue_stale_r && taken_valid_r) begin
        assert (ctx[u_dut.u_issue.ppdu_r[0]].hdr == taken_hdr_r);
      end
      // Symbol and MID indices are zero outside their fields
      if (issue_busy && !issue_payload) begin
        assert (u_dut.u_issue.dsym_r == '0);
      end
      if (issue_busy && u_dut.u_issue.kind_r != KIND_MID) begin
        assert (u_dut.u_issue.mid_r == '0);
      end
      // The issuer's DATA or MID field is the one due after the last take
      if (issue_busy && issue_payload && issue_live && !issue_stale_r) begin
        assert (taken_valid_r && taken_ppdu_r == u_dut.u_issue.ppdu_r);
        assert (next_exists && issue_field == next_field);
      end
      // So is the descriptor offered
      if (desc_valid && issue_live && !issue_stale_r && taken_valid_r
          && taken_ppdu_r == desc.tag.ppdu
          && (taken_r.kind == KIND_MLTF4 || taken_r.kind == KIND_DATA || taken_r.kind == KIND_MID)) begin
        assert (next_exists && offered_field == next_field);
      end
    end
  end

endmodule
