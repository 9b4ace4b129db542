// Aneto-OFDMRX top level.
// Samples enter the ingress buffer, the sync units find each PPDU and the
// feeder cuts its symbols into the FFT. From the symbol buffer on, training
// symbols feed the estimator and MMSE weight pipeline, while HDR and DATA
// symbols run through the detector, pilot tracker, demapper and framer.
module ane_ofdmrx
  import ane_pkg::*;
  import ane_mmse_pkg::*;
  import ane_track_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [INSTANCE_W-1:0] i_instance_id,

    // Samples
    input logic i_s_tvalid,
    input logic [N_ANT*2*SAMPLE_W-1:0] i_s_tdata,
    output logic o_s_tready,

    // Soft bits
    output logic o_llr_tvalid,
    output logic [BEAT_W-1:0] o_llr_tdata,
    output logic [BEAT_LLRS-1:0] o_llr_tkeep,
    output logic [LLR_USER_W-1:0] o_llr_tuser,
    output logic o_llr_tlast,
    input logic i_llr_tready,

    // Header request and response
    output logic o_hdr_req_tvalid,
    output logic [BEAT_W-1:0] o_hdr_req_tdata,
    output logic [BEAT_LLRS-1:0] o_hdr_req_tkeep,
    output logic o_hdr_req_tlast,
    output logic [PPDU_W-1:0] o_hdr_req_tuser,
    input logic i_hdr_req_tready,
    input logic i_hdr_rsp_valid,
    input logic [PPDU_W-1:0] i_hdr_rsp_ppdu,
    input logic i_hdr_rsp_crc_ok,
    input logic [HDR_INFO_W-1:0] i_hdr_rsp_info,
    output logic o_hdr_rsp_ready,

    // Reports
    output logic o_rpt_tvalid,
    output logic [RPT_W-1:0] o_rpt_tdata,
    input logic i_rpt_tready,

    // Debug tap
    output logic o_dbg_valid,
    output logic [DBG_W-1:0] o_dbg_data,

    // Registers
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [APB_DW-1:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [APB_DW-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq
);

  // Control
  cfg_t cfg;
  carrier_t carrier;
  ctx_table_t ctx;
  abort_t abort_ev;
  stat_ev_t stat;
  logic commit_req;
  logic commit_pending;
  logic commit_refused;
  logic busy;
  logic armed;

  // Front end
  live_t live;
  logic [SCNT_W-1:0] wr_cnt;
  logic rd_valid;
  logic [SCNT_W-1:0] rd_cnt;
  logic rd_ready;
  logic rd_data_valid;
  ant12_pair_t rd_data;
  logic keep_valid;
  logic [SCNT_W-1:0] keep_cnt;
  logic wait_valid;
  logic [SCNT_W-1:0] wait_cnt;
  logic overflow;
  logic overflow_wait;
  logic rssi_latch;
  logic rssi_valid;
  logic [RSSI_W-1:0] rssi;
  logic loss_arm;
  logic loss_check;
  logic [SCNT_W-1:0] loss_cnt;
  logic sig_loss;
  logic det_arm;
  logic det_restart;
  det_t det;
  logic [DET_POWER_W-1:0] det_power;
  logic run_end;
  logic [SCNT_W-1:0] run_end_cnt;
  sync_t sync;
  logic sync_busy;
  logic desc_valid;
  desc_t desc;
  logic desc_ready;
  logic feeder_idle;
  fft_in_t fft_in;
  fft_out_t fft_out;

  // Symbol buffer and estimation
  logic [SYMBUF_BANKS-1:0] bank_release;
  train_t train;
  ytone_t ytone;
  icfo_t icfo;
  hrec_lanes_t hrec;
  prior_t prior;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;
  sinr_rpt_t sinr_rpt;
  herm_lanes_t gram;
  herm_lanes_t pinv;
  wwr_lanes_t wwr;

  // Channel update settings per PPDU, updater and refresh loop
  track_table_t track;
  upd_tone_t upd;
  href_t href;
  refresh_ptr_t upd_wptr;
  refresh_ptr_t wptr;
  logic upd_busy;
  logic refresh_busy;
  hrec_t hwrite;
  hrec_t refresh;
  hrec_lanes_t lane_hrec;
  hrd_t hstore_rd;
  hwords_t hstore_words;
  // Only the count's lowest bit is needed for the hold statistic
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DW-1:0] hold_cycles;
  /* verilator lint_on UNUSEDSIGNAL */
  logic track_skip;

  // Back end
  eq_t eq_det;
  eq_t eq_trk;
  llr_rec_t llr;
  logic sat_valid;
  logic [PPDU_W-1:0] sat_ppdu;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic pause;
  llr_user_t llr_user;
  logic hdr_done;
  logic [PPDU_W-1:0] hdr_done_ppdu;
  logic ppdu_done;
  logic [PPDU_W-1:0] ppdu_done_ppdu;

  // Ingress buffer
  ane_ingress u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_carrier      (carrier),
      .i_s_tvalid     (i_s_tvalid),
      .i_s_tdata      (i_s_tdata),
      .o_s_tready     (o_s_tready),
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
      .i_loss_shift   (cfg.loss_shift),
      .o_loss_check   (loss_check),
      .o_loss_cnt     (loss_cnt),
      .o_sig_loss     (sig_loss)
  );

  // Sync
  ane_pkt_det u_pkt_det (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_carrier    (carrier),
      .i_live       (live),
      .i_arm        (det_arm && !sync_busy),
      .i_restart    (det_restart),
      .i_thresh     (cfg.det_thresh),
      .i_plateau    (cfg.det_plateau),
      .o_det        (det),
      .o_det_power  (det_power),
      .o_run_end    (run_end),
      .o_run_end_cnt(run_end_cnt)
  );

  ane_fine_timing u_fine_timing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_carrier    (carrier),
      .i_live       (live),
      .i_det        (det),
      .i_det_power  (det_power),
      .i_run_end    (run_end),
      .i_run_end_cnt(run_end_cnt),
      .i_window     (cfg.ft_window),
      .o_sync       (sync),
      .o_rssi_latch (rssi_latch),
      .o_busy       (sync_busy)
  );

  // Feeder and FFT
  ane_feeder u_feeder (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_carrier      (carrier),
      .i_desc_valid   (desc_valid),
      .i_desc         (desc),
      .o_desc_ready   (desc_ready),
      .i_wr_cnt       (wr_cnt),
      .o_rd_valid     (rd_valid),
      .o_rd_cnt       (rd_cnt),
      .i_rd_ready     (rd_ready),
      .i_rd_data_valid(rd_data_valid),
      .i_rd_data      (rd_data),
      .o_keep_valid   (keep_valid),
      .o_keep_cnt     (keep_cnt),
      .i_bank_release (bank_release),
      .i_ctx          (ctx),
      .o_fft          (fft_in),
      .o_idle         (feeder_idle)
  );

  ane_fft u_fft (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_carrier(carrier),
      .i_in     (fft_in),
      .o_out    (fft_out)
  );

  // Symbol buffer
  ane_symbuf u_symbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_carrier     (carrier),
      .i_fft         (fft_out),
      .o_bank_release(bank_release),
      .i_ctx         (ctx),
      .i_icfo        (icfo),
      .i_wflag       (wflag),
      .i_pause       (pause),
      .i_track       (track),
      .i_wptr        (wptr),
      .i_refresh_busy(refresh_busy),
      .o_train       (train),
      .o_ytone       (ytone),
      .o_hold_cycles (hold_cycles)
  );

  // Channel estimator
  ane_chest u_chest (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_carrier      (carrier),
      .i_train        (train),
      .i_ctx          (ctx),
      .i_smooth_thresh(cfg.smooth_thresh),
      .i_smooth_off   (cfg.smooth_off),
      .o_icfo         (icfo),
      .o_hrec         (hrec),
      .o_prior        (prior)
  );

  // MMSE weights, lane 0 for even tones and lane 1 for odd tones. Refresh
  // records of the channel update share the lanes with training passes.
  ane_lane_mux u_lane_mux (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_hrec   (hrec),
      .i_refresh(refresh),
      .o_hrec   (lane_hrec)
  );

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    ane_gram u_gram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hrec (lane_hrec[lane]),
        .o_p    (gram[lane])
    );

    ane_herm_inv u_herm_inv (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_p    (gram[lane]),
        .o_pinv (pinv[lane])
    );

    ane_wform u_wform (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hrec (lane_hrec[lane]),
        .i_pinv (pinv[lane]),
        .i_ctx  (ctx),
        .o_wwr  (wwr[lane])
    );
  end

  ane_wform_rpt u_wform_rpt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wwr     (wwr),
      .i_ctx     (ctx),
      .o_sinr_rpt(sinr_rpt)
  );

  // H store of the present PPDU, read and written back by the update
  ane_hstore u_hstore (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_hrec   (hrec),
      .i_refresh(hwrite),
      .i_hrd    (hstore_rd),
      .o_hwords (hstore_words)
  );

  ane_wstore u_wstore (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (ctx),
      .i_wwr  (wwr),
      .i_wrd  (wrd),
      .o_wrec (wrec),
      .o_wflag(wflag)
  );

  // Detector and pilot tracker
  ane_detector u_detector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ytone(ytone),
      .i_ctx  (ctx),
      .o_wrd  (wrd),
      .i_wrec (wrec),
      .o_eq   (eq_det)
  );

  ane_pilot_track u_pilot_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_carrier(carrier),
      .i_eq     (eq_det),
      .i_prior  (prior),
      .i_ctx    (ctx),
      .o_eq     (eq_trk),
      .o_upd    (upd)
  );

  // Decision-directed channel update
  ane_chan_update #(
      .Y_DELAY(TRACK_Y_DELAY)
  ) u_chan_update (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_carrier(carrier),
      .i_ctx    (ctx),
      .i_track  (track),
      .i_hrec   (hrec[0]),
      .i_ytone  (ytone),
      .i_upd    (upd),
      .o_hrd    (hstore_rd),
      .i_hwords (hstore_words),
      .o_href   (href),
      .o_wptr   (upd_wptr),
      .o_skip   (track_skip),
      .o_busy   (upd_busy)
  );

  ane_refresh_loop u_refresh_loop (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (ctx),
      .i_track   (track),
      .i_ytone   (ytone),
      .i_href    (href),
      .i_wptr    (upd_wptr),
      .i_upd_busy(upd_busy),
      .o_hwrite  (hwrite),
      .o_refresh (refresh),
      .o_wptr    (wptr),
      .o_busy    (refresh_busy)
  );

  // Demapper and framer
  ane_demapper u_demapper (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_eq       (eq_trk),
      .i_ctx      (ctx),
      .i_llr_shift(cfg.llr_shift),
      .o_llr      (llr),
      .o_sat_valid(sat_valid),
      .o_sat_ppdu (sat_ppdu),
      .o_sat_count(sat_count)
  );

  ane_llr_framer u_llr_framer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_carrier       (carrier),
      .i_llr           (llr),
      .i_ctx           (ctx),
      .i_abort         (abort_ev),
      .o_pause         (pause),
      .o_llr_tvalid    (o_llr_tvalid),
      .o_llr_tdata     (o_llr_tdata),
      .o_llr_tkeep     (o_llr_tkeep),
      .o_llr_tuser     (llr_user),
      .o_llr_tlast     (o_llr_tlast),
      .i_llr_tready    (i_llr_tready),
      .o_hdr_tvalid    (o_hdr_req_tvalid),
      .o_hdr_tdata     (o_hdr_req_tdata),
      .o_hdr_tkeep     (o_hdr_req_tkeep),
      .o_hdr_tlast     (o_hdr_req_tlast),
      .o_hdr_tuser     (o_hdr_req_tuser),
      .i_hdr_tready    (i_hdr_req_tready),
      .o_hdr_done      (hdr_done),
      .o_hdr_done_ppdu (hdr_done_ppdu),
      .o_ppdu_done     (ppdu_done),
      .o_ppdu_done_ppdu(ppdu_done_ppdu)
  );

  assign o_llr_tuser = llr_user;

  // Sequencer and registers
  ane_sequencer u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_commit_req    (commit_req),
      .o_commit_pending(commit_pending),
      .o_commit_refused(commit_refused),
      .o_carrier       (carrier),
      .o_det_arm       (det_arm),
      .o_det_restart   (det_restart),
      .i_det           (det),
      .i_sync          (sync),
      .i_wr_cnt        (wr_cnt),
      .i_rssi_valid    (rssi_valid),
      .i_rssi          (rssi),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .i_desc_ready    (desc_ready),
      .i_feeder_idle   (feeder_idle),
      .o_wait_valid    (wait_valid),
      .o_wait_cnt      (wait_cnt),
      .i_overflow      (overflow),
      .i_overflow_wait (overflow_wait),
      .i_loss_check    (loss_check),
      .i_loss_cnt      (loss_cnt),
      .i_sig_loss      (sig_loss),
      .o_loss_arm      (loss_arm),
      .i_hdr_done      (hdr_done),
      .i_hdr_done_ppdu (hdr_done_ppdu),
      .i_hdr_rsp_valid (i_hdr_rsp_valid),
      .i_hdr_rsp_ppdu  (i_hdr_rsp_ppdu),
      .i_hdr_rsp_crc_ok(i_hdr_rsp_crc_ok),
      .i_hdr_rsp_info  (i_hdr_rsp_info),
      .o_hdr_rsp_ready (o_hdr_rsp_ready),
      .i_icfo          (icfo),
      .i_sinr_rpt      (sinr_rpt),
      .i_sat_valid     (sat_valid),
      .i_sat_ppdu      (sat_ppdu),
      .i_sat_count     (sat_count),
      .i_ppdu_done     (ppdu_done),
      .i_ppdu_done_ppdu(ppdu_done_ppdu),
      .o_ctx           (ctx),
      .o_track         (track),
      .o_abort         (abort_ev),
      .o_rpt_tvalid    (o_rpt_tvalid),
      .o_rpt_tdata     (o_rpt_tdata),
      .i_rpt_tready    (i_rpt_tready),
      .o_stat          (stat),
      .o_busy          (busy),
      .o_armed         (armed)
  );

  ane_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_instance_id   (i_instance_id),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_cfg           (cfg),
      .o_commit_req    (commit_req),
      .i_commit_pending(commit_pending),
      .i_commit_refused(commit_refused),
      .i_carrier_live  (carrier),
      .i_busy          (busy),
      .i_armed         (armed),
      .i_stat          (stat),
      .i_track_skip    (track_skip),
      .i_hold_toggle   (hold_cycles[0]),
      .o_irq           (o_irq)
  );

  // Debug tap
  ane_dbg_tap u_dbg_tap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (cfg.dbg_en),
      .i_eq   (eq_trk),
      .o_valid(o_dbg_valid),
      .o_data (o_dbg_data)
  );

  // Assertions
  if (TRACK_WLOOP_LAT % 2 != 1) begin : g_wloop_check
    $error("ane_ofdmrx: weight loop latency %0d is not odd", TRACK_WLOOP_LAT);
  end

`ifndef SYNTHESIS
  // Each refresh write lands a fixed odd number of cycles after the weight
  // read of its tone, so it never meets a read of its half. The reads of the
  // last 512 cycles sit in a ring.
  localparam int unsigned RING_AW = 9;

  wrd_t wrd_ring[2**RING_AW];
  logic [RING_AW-1:0] ring_cnt_r;
  wrd_t wrd_then;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_cnt_r <= '0;
      for (int i = 0; i < 2 ** RING_AW; i++) begin
        wrd_ring[i].valid <= 1'b0;
      end
    end else begin
      ring_cnt_r <= ring_cnt_r + 1'b1;
      wrd_ring[ring_cnt_r] <= wrd;
    end
  end

  assign wrd_then = wrd_ring[ring_cnt_r-RING_AW'(TRACK_WLOOP_LAT)];

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_wloop
    a_weight_loop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wwr[lane].valid && wwr[lane].pass == PASS_REFRESH |-> wrd_then.valid
        && wrd_then.tone == wwr[lane].tone && wrd_then.bank == wwr[lane].bank)
    else
      $error(
          "ane_ofdmrx: refresh write of tone %0d out of step with its weight read", wwr[lane].tone
      );
  end

  // Refresh before read, per bank and tone. A refresh record that changes H
  // waits in refresh_sent until the weight write of its tone moves it to
  // refresh_done. A skipped record writes nothing and counts at once, and a
  // training write clears the tone. An update-on DATA read of symbol d must
  // then find the refresh of symbol d - 1, unless d is the first data
  // symbol after the preamble or a midamble, which follows a symbol with no
  // update.
  localparam int unsigned TONE_SLOTS = 2 ** TONE_W;

  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    logic [DSYM_W-1:0] dsym;
  } refresh_mark_t;

  refresh_mark_t refresh_sent[2][TONE_SLOTS];
  refresh_mark_t refresh_done[2][TONE_SLOTS];
  refresh_mark_t mark_read;
  refresh_mark_t mark_write[N_LANES];
  refresh_mark_t href_mark;
  logic [TONE_W-1:0] href_slot;
  logic [TONE_W-1:0] read_slot;
  logic [TONE_W-1:0] write_slot[N_LANES];

  // Tones are signed, and a negative index falls outside the arrays, where
  // a four-state run reads x and drops the write. Index by the tone's bits.
  assign read_slot = wrd.tone;
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_write_slot
    assign write_slot[lane] = wwr[lane].tone;
  end

  assign href_mark = '{valid: 1'b1, ppdu: href.ppdu, dsym: href.dsym};
  assign href_slot = href.tone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int t = 0; t < int'(TONE_SLOTS); t++) begin
          refresh_sent[b][t].valid <= 1'b0;
          refresh_done[b][t].valid <= 1'b0;
        end
      end
    end else begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        if (wwr[lane].valid && wwr[lane].pass == PASS_REFRESH) begin
          refresh_done[wwr[lane].bank][write_slot[lane]] <=
              refresh_sent[wwr[lane].bank][write_slot[lane]];
          refresh_sent[wwr[lane].bank][write_slot[lane]].valid <= 1'b0;
        end else if (wwr[lane].valid) begin
          refresh_done[wwr[lane].bank][write_slot[lane]].valid <= 1'b0;
        end
      end
      if (href.valid && href.skip) begin
        refresh_done[href.ppdu[0]][href_slot] <= href_mark;
      end else if (href.valid) begin
        refresh_sent[href.ppdu[0]][href_slot] <= href_mark;
      end
    end
  end

  // Tag of each weight read. The detector reads the weights one cycle after
  // the reader's tone.
  // Only the tone, tag and midamble period are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ytone_t ytone_r;
  ctx_t read_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TONE_W-1:0] read_tone;
  logic [DSYM_W-1:0] read_dsym;
  logic [DSYM_W-1:0] read_period_mask;
  logic read_update;
  logic read_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ytone_r.valid <= 1'b0;
    end else begin
      ytone_r <= ytone;
    end
  end

  always_comb begin
    read_ctx = ctx[ytone_r.tag.ppdu[0]];
    read_tone = wrd.tone;
    read_dsym = ytone_r.tag.dsym;
    read_period_mask = (DSYM_W'(1) << mid_log2(read_ctx.hdr.mid_period)) - 1'b1;
    read_update = wrd.valid && ytone_r.tag.kind == KIND_DATA && track[ytone_r.tag.ppdu[0]].enable;
    read_due = read_update && read_dsym != '0 && !(read_ctx.hdr.mid_period != MID_NONE
        && (read_dsym & read_period_mask) == '0);
    mark_read = refresh_done[wrd.bank][read_slot];
    for (int lane = 0; lane < N_LANES; lane++) begin
      mark_write[lane] = refresh_sent[wwr[lane].bank][write_slot[lane]];
    end
  end

  a_read_tag_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wrd.valid |-> ytone_r.valid && wrd.tone == ytone_r.tone && wrd.bank == ytone_r.tag.ppdu[0])
  else
    $error("ane_ofdmrx: weight read of tone %0d out of step with the reader", $sampled(wrd.tone));

  a_refresh_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_due |-> mark_read.valid && mark_read.ppdu == ytone_r.tag.ppdu
      && mark_read.dsym == read_dsym - 1'b1)
  else
    $error(
        "ane_ofdmrx: tone %0d of symbol %0d read early", $sampled(read_tone), $sampled(read_dsym)
    );

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_refresh_sent
    a_refresh_write_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wwr[lane].valid && wwr[lane].pass == PASS_REFRESH |-> mark_write[lane].valid
        && mark_write[lane].ppdu == wwr[lane].ppdu)
    else
      $error("ane_ofdmrx: refresh write of tone %0d without its record", $sampled(wwr[lane].tone));
  end

  // Bounded hold. A held tone waits for the refresh of its previous read,
  // which comes round in a fixed number of cycles, so the held cycles
  // between two tones out of the reader never pass that loop: the weight
  // loop, the three cycles from the reader's issue to the weight read, and
  // one each for the registered pointer and the parity slot.
  localparam int unsigned HOLD_LIMIT = TRACK_WLOOP_LAT + 5;
  localparam int unsigned HOLD_W = $clog2(HOLD_LIMIT + 2);

  logic [HOLD_W-1:0] held_r;
  logic hold_bit_r;
  logic track_hold;

  // One pulse per step of the reader's held-cycle count, as the register
  // block forms it for CNT_TRACK_HOLD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_bit_r <= 1'b0;
    end else begin
      hold_bit_r <= hold_cycles[0];
    end
  end

  assign track_hold = hold_cycles[0] ^ hold_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (ytone.valid || train.valid) begin
      held_r <= '0;
    end else if (track_hold && held_r <= HOLD_W'(HOLD_LIMIT)) begin
      held_r <= held_r + 1'b1;
    end
  end

  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= HOLD_W'(HOLD_LIMIT))
  else $error("ane_ofdmrx: reader held for more than %0d cycles", HOLD_LIMIT);

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_tready && !o_pready && !o_hdr_rsp_ready)
  else $error("ane_ofdmrx: a ready is high in the cycle after a reset cycle");

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_llr_tvalid && !o_hdr_req_tvalid && !o_rpt_tvalid && !o_irq)
  else $error("ane_ofdmrx: a valid or the interrupt is high during reset");

  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_llr_tvalid && !i_llr_tready |=> o_llr_tvalid && $stable(
      o_llr_tdata
  ) && $stable(
      o_llr_tkeep
  ) && $stable(
      o_llr_tuser
  ) && $stable(
      o_llr_tlast
  ))
  else $error("ane_ofdmrx: soft-bit beat changed or withdrawn while stalled");

  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hdr_req_tvalid && !i_hdr_req_tready |=> o_hdr_req_tvalid && $stable(
      o_hdr_req_tdata
  ) && $stable(
      o_hdr_req_tkeep
  ) && $stable(
      o_hdr_req_tlast
  ) && $stable(
      o_hdr_req_tuser
  ))
  else $error("ane_ofdmrx: header request beat changed or withdrawn while stalled");

  a_rpt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rpt_tvalid && !i_rpt_tready |=> o_rpt_tvalid && $stable(
      o_rpt_tdata
  ))
  else $error("ane_ofdmrx: report beat changed or withdrawn while stalled");

  a_s_tready_high :
  assert property (@(posedge i_clk) i_rst_n |=> o_s_tready)
  else $error("ane_ofdmrx: sample ready low after a cycle outside reset");
`endif

endmodule
