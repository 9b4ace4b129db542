// Testbench of the sequencer: the testbench plays fine timing, feeder,
// header decoder and framer, and checks descriptors, aborts and reports.
module tb_ane_sequencer;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 800_000;
  localparam int unsigned HDR_TIMEOUT = 100;
  localparam int unsigned MAX_PPDUS = 128;
  localparam int unsigned SAT_PULSES = 3;
  localparam int unsigned SAT_EACH = 40;
  localparam int unsigned MAX_WAIT_PHASES = 8;
  localparam int unsigned MAX_LOSS_RUNS = 32;
  localparam int unsigned MAX_LOSS_WINDOWS = 16;

  // Header outcomes, as in gen.py
  localparam int MODE_OK = 0;
  localparam int MODE_CRC = 1;
  localparam int MODE_RANGE = 2;
  localparam int MODE_TIMEOUT = 3;
  localparam int MODE_EXPIRY = 4;
  localparam int MODE_OVERFLOW = 5;
  localparam int MODE_SIG_LOSS = 6;
  localparam int MODE_HELD_OVERFLOW = 7;

  // Ingress overflow rule: lag of a covered sample behind the live count
  localparam longint OVERFLOW_LAG = longint'(INGRESS_DEPTH) - 16;
  localparam int unsigned HELD_TIMEOUT = 20_000;
  localparam int unsigned ABORT_LATENCY = 8;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic commit_req;
  logic commit_pending;
  logic commit_refused;
  carrier_t carrier;
  logic det_arm;
  logic det_restart;
  det_t det;
  sync_t sync;
  logic [SCNT_W-1:0] wr_cnt;
  logic rssi_valid;
  logic [31:0] rssi;
  logic desc_valid;
  desc_t desc;
  logic desc_ready;
  logic feeder_idle;
  logic wait_valid;
  logic [SCNT_W-1:0] wait_cnt;
  logic overflow;
  logic overflow_wait;
  logic model_overflow_wait;
  logic loss_check;
  logic [SCNT_W-1:0] loss_cnt;
  logic sig_loss;
  logic loss_arm;
  logic hdr_done;
  logic [PPDU_W-1:0] hdr_done_ppdu;
  logic hdr_rsp_valid;
  logic [PPDU_W-1:0] hdr_rsp_ppdu;
  logic hdr_rsp_crc_ok;
  logic [HDR_INFO_W-1:0] hdr_rsp_info;
  logic hdr_rsp_ready;
  icfo_t icfo;
  sinr_rpt_t sinr_rpt;
  logic sat_valid;
  logic [PPDU_W-1:0] sat_ppdu;
  logic [5:0] sat_count;
  logic ppdu_done;
  logic [PPDU_W-1:0] ppdu_done_ppdu;
  ctx_table_t ctx;
  track_cfg_t [1:0] track;
  abort_t abort_out;
  logic rpt_tvalid;
  logic [RPT_W-1:0] rpt_tdata;
  logic rpt_tready;
  stat_ev_t stat;
  logic busy;
  logic armed;

  ane_sequencer u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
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
      .i_overflow_wait (overflow_wait || model_overflow_wait),
      .i_loss_check    (loss_check),
      .i_loss_cnt      (loss_cnt),
      .i_sig_loss      (sig_loss),
      .o_loss_arm      (loss_arm),
      .i_hdr_done      (hdr_done),
      .i_hdr_done_ppdu (hdr_done_ppdu),
      .i_hdr_rsp_valid (hdr_rsp_valid),
      .i_hdr_rsp_ppdu  (hdr_rsp_ppdu),
      .i_hdr_rsp_crc_ok(hdr_rsp_crc_ok),
      .i_hdr_rsp_info  (hdr_rsp_info),
      .o_hdr_rsp_ready (hdr_rsp_ready),
      .i_icfo          (icfo),
      .i_sinr_rpt      (sinr_rpt),
      .i_sat_valid     (sat_valid),
      .i_sat_ppdu      (sat_ppdu),
      .i_sat_count     (sat_count),
      .i_ppdu_done     (ppdu_done),
      .i_ppdu_done_ppdu(ppdu_done_ppdu),
      .o_ctx           (ctx),
      .o_track         (track),
      .o_abort         (abort_out),
      .o_rpt_tvalid    (rpt_tvalid),
      .o_rpt_tdata     (rpt_tdata),
      .i_rpt_tready    (rpt_tready),
      .o_stat          (stat),
      .o_busy          (busy),
      .o_armed         (armed)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Scenarios and expected values
  typedef struct {
    int mode;
    longint t0;
    longint cfo;
    longint rssi;
    longint info;
    int icfo;
    int n_ss_m1;
    longint last;
    longint cfo_total;
    int rssi_qdb;
    int snr_qdb[4];
    int sinr_man[4];
    int sinr_exp[4];
    int bw;
    int mids;
    int n_desc;
    int desc_first;
  } scenario_t;

  typedef struct {
    int kind;
    int dsym;
    int mid;
    int last;
    longint start;
    longint offset;
  } desc_exp_t;

  // Held-and-waiting runs: roles A (other entry), B (held), C (newer)
  typedef struct {
    string name;
    int scen[3];
    longint t0_b;
    longint t0_c;
    longint ingress_start;
    string wait_phase[MAX_WAIT_PHASES];
    bit wait_valid[MAX_WAIT_PHASES];
    longint wait_cnt[MAX_WAIT_PHASES];
    int n_wait;
    int abort_role[2];
    int abort_reason[2];
    longint abort_low[2];
    longint abort_high[2];
    int n_abort;
    int report_role[3];
    int report_reason[3];
    int n_report;
  } held_run_t;

  scenario_t scen[32];
  int n_scen;
  held_run_t held_run[2];
  int n_held_run;
  int n_loss_run;
  int loss_scen[MAX_LOSS_RUNS];
  int loss_windows[MAX_LOSS_RUNS];
  longint loss_end[MAX_LOSS_RUNS][MAX_LOSS_WINDOWS];
  bit loss_counts[MAX_LOSS_RUNS][MAX_LOSS_WINDOWS];
  desc_exp_t desc_exp[$];
  desc_exp_t desc_got[MAX_PPDUS][$];
  int scen_of[MAX_PPDUS];
  longint t0_of[MAX_PPDUS];
  bit aborted[MAX_PPDUS];
  abort_e abort_reason[MAX_PPDUS];
  longint abort_wr_cnt[MAX_PPDUS];
  int abort_rank[MAX_PPDUS];
  int abort_count;
  report_t reports[$];
  int checks;
  int errors;
  int cycles;
  int stale_count;
  int timeout_values[5] = '{0, 1, 2, 20, 300};
  int drop_count;
  int restart_count;
  int restart_base;
  int refused_count;
  track_cfg_t track_found[MAX_PPDUS];
  int found_count;
  bit track_random;
  int track_checks;
  int track_writes_in_flight;
  int track_writes_waiting;
  int track_new_values;
  carrier_t carrier_d;
  int next_ppdu;
  string vec_dir;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_ane_sequencer: %s", what);
    end
  endtask

  task automatic load_vectors();
    int fd;
    int count;
    int index;
    desc_exp_t d;
    fd = $fopen({vec_dir, "/scenarios.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open scenarios");
    void'($fscanf(fd, "%d", n_scen));
    for (int i = 0; i < n_scen; i++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          index,
          scen[i].mode,
          scen[i].t0,
          scen[i].cfo,
          scen[i].rssi,
          scen[i].info,
          scen[i].icfo,
          scen[i].n_ss_m1,
          scen[i].last,
          scen[i].cfo_total,
          scen[i].rssi_qdb
      ));
      for (int s = 0; s < 4; s++) void'($fscanf(fd, "%d", scen[i].snr_qdb[s]));
      for (int s = 0; s < 4; s++)
      void'($fscanf(fd, "%d %d", scen[i].sinr_man[s], scen[i].sinr_exp[s]));
      void'($fscanf(fd, "%d %d %d", scen[i].bw, scen[i].mids, scen[i].n_desc));
    end
    $fclose(fd);
    fd = $fopen({vec_dir, "/descriptors.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open descriptors");
    void'($fscanf(fd, "%d", count));
    for (int i = 0; i < count; i++) begin
      void'($fscanf(
          fd, "%d %d %d %d %d %d %d", index, d.kind, d.dsym, d.mid, d.last, d.start, d.offset
      ));
      desc_exp.push_back(d);
    end
    $fclose(fd);
    begin
      int first;
      first = 0;
      for (int i = 0; i < n_scen; i++) begin
        scen[i].desc_first = first;
        first += scen[i].n_desc;
      end
    end

    fd = $fopen({vec_dir, "/held_wait.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open held_wait");
    void'($fscanf(fd, "%d", n_held_run));
    for (int v = 0; v < n_held_run; v++) begin
      string word;
      held_run[v].n_wait   = 0;
      held_run[v].n_abort  = 0;
      held_run[v].n_report = 0;
      void'($fscanf(
          fd,
          "%s %s %d %d %d %d %d %d",
          word,
          held_run[v].name,
          held_run[v].scen[0],
          held_run[v].scen[1],
          held_run[v].scen[2],
          held_run[v].t0_b,
          held_run[v].t0_c,
          held_run[v].ingress_start
      ));
      word = "";
      while (word != "end") begin
        void'($fscanf(fd, "%s", word));
        case (word)
          "wait": begin
            int k;
            k = held_run[v].n_wait++;
            if (k >= MAX_WAIT_PHASES) $fatal(1, "too many wait phases in held_wait");
            void'($fscanf(
                fd,
                "%s %d %d",
                held_run[v].wait_phase[k],
                held_run[v].wait_valid[k],
                held_run[v].wait_cnt[k]
            ));
          end
          "abort": begin
            int k;
            k = held_run[v].n_abort++;
            void'($fscanf(
                fd,
                "%d %d %d %d",
                held_run[v].abort_role[k],
                held_run[v].abort_reason[k],
                held_run[v].abort_low[k],
                held_run[v].abort_high[k]
            ));
          end
          "report": begin
            int k;
            k = held_run[v].n_report++;
            void'($fscanf(fd, "%d %d", held_run[v].report_role[k], held_run[v].report_reason[k]));
          end
          "end":   ;
          default: $fatal(1, "bad word %s in held_wait", word);
        endcase
      end
    end
    $fclose(fd);

    fd = $fopen({vec_dir, "/loss.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open loss");
    void'($fscanf(fd, "%d", n_loss_run));
    if (n_loss_run > MAX_LOSS_RUNS) $fatal(1, "too many signal-loss runs");
    for (int r = 0; r < n_loss_run; r++) begin
      void'($fscanf(fd, "%d %d", loss_scen[r], loss_windows[r]));
      if (loss_windows[r] > MAX_LOSS_WINDOWS) $fatal(1, "too many windows in a signal-loss run");
      for (int k = 0; k < loss_windows[r]; k++) begin
        void'($fscanf(fd, "%d %d", loss_end[r][k], loss_counts[r][k]));
      end
    end
    $fclose(fd);
  endtask

  // Feeder: takes descriptors with random backpressure and logs them
  bit feeder_hold;

  always @(posedge clk) begin
    desc_ready <= ($urandom_range(99) < 60) && !feeder_hold;
    if (rst_n && desc_valid && desc_ready) begin
      desc_exp_t d;
      check(!$isunknown({desc.tag, desc.start_cnt}), "unknown descriptor field");
      d.kind   = int'(desc.tag.kind);
      d.dsym   = int'(desc.tag.dsym);
      d.mid    = int'(desc.tag.mid);
      d.last   = int'(desc.tag.last);
      d.start  = longint'(desc.start_cnt);
      d.offset = longint'(desc.tag.offset);
      desc_got[desc.tag.ppdu].push_back(d);
      check(desc.cfo == NCO_W'(scen[scen_of[desc.tag.ppdu]].cfo), "descriptor CFO");
    end
  end

  // The midamble event pulses in the cycle after the feeder takes the last
  // MID descriptor of a midamble of a live PPDU, and in no other cycle. A
  // descriptor already offered when its PPDU is aborted is still taken, but
  // not counted.
  bit mid_pulse_due;
  int mid_pulses;
  int mid_pulse_errors;

  always @(posedge clk) begin
    int mid_size;
    bit mid_live;
    mid_size = int'(n_mid(2'(scen[scen_of[desc.tag.ppdu]].n_ss_m1)));
    mid_live = ctx[desc.tag.ppdu[0]].valid && ctx[desc.tag.ppdu[0]].ppdu == desc.tag.ppdu
        && !ctx[desc.tag.ppdu[0]].aborted;
    if (!rst_n) begin
      mid_pulse_due <= 1'b0;
    end else begin
      if (stat.midamble) mid_pulses++;
      if (stat.midamble !== mid_pulse_due) mid_pulse_errors++;
      mid_pulse_due <= desc_valid && desc_ready && desc.tag.kind == KIND_MID
          && int'(desc.tag.mid) == mid_size - 1 && mid_live;
    end
  end

  // Ingress model: while on, one sample a cycle and the overflow check on
  // the wait count, pulsing a cycle after the lag first reaches its limit
  bit ingress_on;
  bit lag_over_r;

  always @(posedge clk) begin
    bit lag_over;
    lag_over = wait_valid && (longint'(signed'(wr_cnt - wait_cnt)) >= OVERFLOW_LAG);
    if (!rst_n || !ingress_on) begin
      lag_over_r <= 1'b0;
      model_overflow_wait <= 1'b0;
    end else begin
      wr_cnt <= wr_cnt + 1'b1;
      lag_over_r <= lag_over;
      model_overflow_wait <= lag_over && !lag_over_r;
    end
  end

  // Observers
  always @(posedge clk) begin
    if (rst_n) begin
      // An unknown pulse counts, so that the count checks fail on it
      if (abort_out.valid !== 1'b0) begin
        check(!$isunknown({abort_out.ppdu, abort_out.reason}), "unknown abort PPDU or reason");
        check(!aborted[abort_out.ppdu], "PPDU aborted twice");
        aborted[abort_out.ppdu] = 1'b1;
        abort_reason[abort_out.ppdu] = abort_out.reason;
        abort_wr_cnt[abort_out.ppdu] = longint'(wr_cnt);
        abort_rank[abort_out.ppdu] = abort_count++;
        check(
            ctx[abort_out.ppdu[0]].ppdu != abort_out.ppdu || ctx[abort_out.ppdu[0]].aborted
              || !ctx[abort_out.ppdu[0]].valid,
            "abort broadcast without the entry marked");
      end
      if (rpt_tvalid && rpt_tready) reports.push_back(report_t'(rpt_tdata));
      if (stat.hdr_stale !== 1'b0) stale_count++;
      if (stat.rpt_drop !== 1'b0) drop_count++;
      if (det_restart !== 1'b0) restart_count++;
      if (stat.commit_refused !== 1'b0) begin
        refused_count++;
        check(commit_refused && carrier == carrier_d && !det_restart,
              "refused commit pulse without its status bit, or with a carrier change");
      end
      carrier_d = carrier;
    end
  end

  // Update settings: the value of cfg.track in the cycle fine timing
  // confirms a PPDU is its own from then on. The settings change at random
  // while track_random is set, so most PPDUs see writes in flight.
  always @(negedge clk) begin
    if (track_random && $urandom_range(149) == 0) cfg.track = track_cfg_t'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      found_count <= 0;
    end else begin
      if (sync.valid && sync.found) begin
        track_found[found_count] = cfg.track;
        if (found_count > 0 && cfg.track != track_found[found_count-1]) track_new_values++;
        found_count <= found_count + 1;
      end
      for (int k = 0; k < 2; k++) begin
        if (ctx[k].valid) begin
          track_checks++;
          if (track[k] !== track_found[ctx[k].ppdu]) begin
            check(1'b0, $sformatf(
                  "PPDU %0d: update settings %0d/%0d in entry %0d, latched at its detection %0d/%0d",
                  ctx[k].ppdu,
                  track[k].enable,
                  track[k].mu,
                  k,
                  track_found[ctx[k].ppdu].enable,
                  track_found[ctx[k].ppdu].mu
                  ));
          end
          if (cfg.track != track_found[ctx[k].ppdu]) track_writes_in_flight++;
        end
      end
      if (u_dut.acq_valid_r && int'(u_dut.acq_ppdu_r) < found_count
          && cfg.track != track_found[u_dut.acq_ppdu_r]) begin
        track_writes_waiting++;
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("tb_ane_sequencer: watchdog expired");
      $finish;
    end
  end

  // Wait count against the expected value of the present phase. The watch
  // ends by itself when the phase's PPDU has its given descriptor taken (or
  // offered, if so asked), or with its abort (kind -1), because the count may
  // then move at once.
  bit wait_watch;
  int wait_stop_ppdu;
  int wait_stop_kind;
  bit wait_stop_offer;
  bit wait_expect_valid;
  longint wait_expect_cnt;
  string wait_phase;
  int wait_mismatches;
  string wait_first_mismatch;

  always @(posedge clk) begin
    bit taken;
    bit stop_now;
    taken = desc_valid && (desc_ready || wait_stop_offer) && int'(desc.tag.ppdu) == wait_stop_ppdu
        && int'(desc.tag.kind) == wait_stop_kind;
    stop_now = (abort_out.valid && int'(abort_out.ppdu) == wait_stop_ppdu && wait_stop_kind < 0)
        || (taken && wait_stop_offer);
    if (stop_now || taken) wait_watch = 1'b0;
    if (stop_now) taken = 1'b0;
    if (rst_n && (wait_watch || taken)) begin
      if (wait_valid !== wait_expect_valid
          || (wait_expect_valid && wait_cnt !== SCNT_W'(wait_expect_cnt))) begin
        if (wait_mismatches == 0) begin
          wait_first_mismatch = $sformatf(
              "phase %s: wait %0d/%0d, expected %0d/%0d",
              wait_phase,
              wait_valid,
              wait_cnt,
              wait_expect_valid,
              SCNT_W'(wait_expect_cnt)
          );
        end
        wait_mismatches++;
      end
    end
  end

  // Stimulus helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // A forced detection comes while the detector is disarmed, which breaks
  // the arming rule on purpose. A negative t0 places T0 5000 samples ahead.
  task automatic detect_and_find(input int i, input longint t0, input bit forced, output int ppdu);
    if (forced) check(!armed, "forced detection while armed");
    else wait (armed);
    @(posedge clk);
    det.valid <= 1'b1;
    @(posedge clk);
    det.valid <= 1'b0;
    wait_cycles(8);
    check(!armed, "armed while fine timing runs");
    ppdu = next_ppdu++;
    scen_of[ppdu] = i;
    t0_of[ppdu] = (t0 < 0) ? longint'(wr_cnt) + 5000 : t0;

    // The RSSI comes with the confirmation, ahead of the verdict as in the top level
    rssi_valid <= 1'b1;
    rssi <= 32'(scen[i].rssi);
    @(posedge clk);
    rssi_valid <= 1'b0;
    wait_cycles(29);
    sync.valid <= 1'b1;
    sync.found <= 1'b1;
    sync.ltf_cnt <= SCNT_W'(t0_of[ppdu]);
    sync.cfo <= NCO_W'(scen[i].cfo);
    @(posedge clk);
    sync.valid <= 1'b0;
  endtask

  task automatic wait_desc(input int ppdu, input int kind);
    bit seen;
    seen = 0;
    while (!seen) begin
      @(posedge clk);
      for (int j = 0; j < desc_got[ppdu].size(); j++) if (desc_got[ppdu][j].kind == kind) seen = 1;
      if (aborted[ppdu]) seen = 1;
    end
  endtask

  // The ingress compares the window that ends on the last sample of a
  // received PPDU before the framer's done, as in the top level
  task automatic pulse_done(input int ppdu);
    scenario_t s;
    s = scen[scen_of[ppdu]];
    if (!aborted[ppdu] && ctx[ppdu%2].valid && ctx[ppdu%2].hdr_ok
        && ctx[ppdu%2].ppdu == PPDU_W'(ppdu)) begin
      send_window(s.last - s.t0 + t0_of[ppdu], 1'b0);
      wait_cycles(2);
    end
    @(posedge clk);
    ppdu_done <= 1'b1;
    ppdu_done_ppdu <= PPDU_W'(ppdu);
    @(posedge clk);
    ppdu_done <= 1'b0;
  endtask

  // One window compare of the ingress, below the loss limit or not
  task automatic send_window(input longint last, input bit low);
    loss_check <= 1'b1;
    loss_cnt   <= SCNT_W'(last);
    sig_loss   <= low;
    @(posedge clk);
    loss_check <= 1'b0;
    sig_loss   <= 1'b0;
  endtask

  task automatic send_icfo(input int i, input int ppdu);
    icfo.valid <= 1'b1;
    icfo.ppdu  <= PPDU_W'(ppdu);
    icfo.shift <= 2'(scen[i].icfo);
    @(posedge clk);
    icfo.valid <= 1'b0;
  endtask

  task automatic send_hdr_done(input int ppdu);
    hdr_done <= 1'b1;
    hdr_done_ppdu <= PPDU_W'(ppdu);
    @(posedge clk);
    hdr_done <= 1'b0;
  endtask

  // Mean SINR and saturation counts of a PPDU that reaches its data
  task automatic send_results(input int i, input int ppdu);
    sinr_rpt.valid <= 1'b1;
    sinr_rpt.ppdu  <= PPDU_W'(ppdu);
    for (int s = 0; s < 4; s++) begin
      sinr_rpt.mean_sinr[s].man <= MAN_W'(scen[i].sinr_man[s]);
      sinr_rpt.mean_sinr[s].exp <= EXP_W'(scen[i].sinr_exp[s]);
    end
    @(posedge clk);
    sinr_rpt.valid <= 1'b0;
    sat_valid <= 1'b1;
    sat_ppdu <= PPDU_W'(ppdu);
    sat_count <= 6'(SAT_EACH);
    wait_cycles(SAT_PULSES);
    sat_valid <= 1'b0;
  endtask

  // Commit a carrier while idle and wait until the detector is armed on it
  task automatic set_carrier(input bw_e bw, input logic [N_ANT-1:0] ant_mask);
    cfg.carrier.bw <= bw;
    cfg.carrier.ant_mask <= ant_mask;
    @(posedge clk);
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    wait_cycles(4);
    check(!commit_pending && carrier.bw == bw && carrier.ant_mask == ant_mask,
          "carrier commit while idle");
  endtask

  task automatic respond(input int ppdu, input bit crc_ok, input longint info);
    hdr_rsp_valid  <= 1'b1;
    hdr_rsp_ppdu   <= PPDU_W'(ppdu);
    hdr_rsp_crc_ok <= crc_ok;
    hdr_rsp_info   <= HDR_INFO_W'(info);
    @(posedge clk);
    hdr_rsp_valid <= 1'b0;
  endtask

  // Expected window start of a PPDU's first descriptor of the given kind
  function automatic longint field_start(input int ppdu, input int kind);
    scenario_t s;
    s = scen[scen_of[ppdu]];
    for (int j = 0; j < s.n_desc; j++) begin
      if (desc_exp[s.desc_first+j].kind == kind) begin
        return desc_exp[s.desc_first+j].start - s.t0 + t0_of[ppdu];
      end
    end
    return -1;
  endfunction

  // Verdict held back: the wait count must cover the held MLTF4 window, and
  // the ingress model's overflow must abort the PPDU before that window's
  // first sample is overwritten
  task automatic hold_until_overflow(input int ppdu);
    longint held_start;
    longint lag;
    int n;
    int uncovered;
    n = int'(fft_size(carrier.bw));
    held_start = field_start(ppdu, KIND_MLTF4);
    uncovered = 0;
    wr_cnt <= SCNT_W'(field_start(ppdu, KIND_HDR) + n / 64 + n - 1);
    @(posedge clk);
    ingress_on = 1'b1;
    while (!aborted[ppdu] && longint'(wr_cnt) < held_start + longint'(INGRESS_DEPTH) + 100) begin
      @(posedge clk);
      if (ctx[ppdu%2].aborted !== 1'b1 && !(wait_valid === 1'b1 && !$isunknown(
              wait_cnt
          ) && longint'(wait_cnt) == held_start))
        uncovered++;
    end
    lag = longint'(wr_cnt) - held_start;
    ingress_on = 1'b0;
    check(uncovered == 0, $sformatf("held MLTF4 window uncovered in %0d cycles", uncovered));
    check(aborted[ppdu] && abort_reason[ppdu] == ABORT_OVERFLOW, "held PPDU overflow abort");
    check(lag >= OVERFLOW_LAG && lag <= OVERFLOW_LAG + ABORT_LATENCY, $sformatf(
          "held PPDU aborted at lag %0d, expected %0d to %0d",
          lag,
          OVERFLOW_LAG,
          OVERFLOW_LAG + ABORT_LATENCY
          ));
    check(lag < longint'(INGRESS_DEPTH), "held window overwritten before the abort");
  endtask

  // One PPDU through the sequencer in the way its scenario says
  task automatic run_ppdu(input int i, input bit hold_done, output int ppdu);
    detect_and_find(i, -1, 1'b0, ppdu);
    follow_ppdu(i, hold_done, ppdu);
  endtask

  // A found PPDU from its sync verdict on
  task automatic follow_ppdu(input int i, input bit hold_done, input int ppdu);
    int mode;
    longint held_start;
    mode = scen[i].mode;

    if (mode == MODE_SIG_LOSS) begin
      wait_cycles(4);
      check(loss_arm, "signal-loss watch not armed during the PPDU");
      // A window over the LTF and the header
      send_window(t0_of[ppdu] + 2 * longint'(fft_size(carrier.bw)) + 100, 1'b1);
    end

    wait_desc(ppdu, KIND_LTF1);
    send_icfo(i, ppdu);

    wait_desc(ppdu, KIND_HDR);
    if (mode == MODE_OVERFLOW) begin
      wait_desc(ppdu, KIND_MLTF2);
      overflow <= 1'b1;
      @(posedge clk);
      overflow <= 1'b0;
    end

    if (!aborted[ppdu]) begin
      wait_desc(ppdu, KIND_MLTF3);
      wait_cycles(30);
      check(!desc_valid || desc.tag.kind != KIND_MLTF4, "MLTF4 offered before the verdict");
      held_start = field_start(ppdu, KIND_MLTF4);
      if (!aborted[ppdu]) begin
        check(wait_valid && !$isunknown(wait_cnt) && longint'(wait_cnt) == held_start, $sformatf(
              "PPDU %0d wait count %0d/%0d on the held MLTF4 window, expected %0d",
              ppdu,
              wait_valid,
              wait_cnt,
              held_start
              ));
      end
      send_hdr_done(ppdu);
      case (mode)
        MODE_OK: begin
          wait_cycles(40);
          respond(ppdu, 1'b1, scen[i].info);
        end
        MODE_CRC: begin
          wait_cycles(10);
          respond(ppdu, 1'b0, scen[i].info);
        end
        MODE_RANGE: begin
          wait_cycles(10);
          respond(ppdu, 1'b1, scen[i].info);
        end
        MODE_TIMEOUT: begin
          // One cycle late: dropped as stale, after the timeout abort
          wait_cycles(HDR_TIMEOUT);
          respond(ppdu, 1'b1, scen[i].info);
        end
        MODE_EXPIRY: begin
          // In the expiry cycle: accepted
          wait_cycles(HDR_TIMEOUT - 1);
          respond(ppdu, 1'b1, scen[i].info);
        end
        MODE_HELD_OVERFLOW: begin
          // A good verdict after the abort: stale, and MLTF4 stays unsent
          hold_until_overflow(ppdu);
          respond(ppdu, 1'b1, scen[i].info);
          wait_cycles(20);
          check(desc_got[ppdu].size() == int'(KIND_MLTF4),
                "descriptors of a PPDU aborted at the header gate");
          check(!desc_valid, "descriptor offered after the abort at the header gate");
        end
        default: ;
      endcase
    end

    if (mode == MODE_OK || mode == MODE_EXPIRY) begin
      send_results(i, ppdu);
      wait_cycles(5);
      check(ctx[ppdu%2].hdr_ok && ctx[ppdu%2].hdr.n_ss_m1 == 2'(scen[i].n_ss_m1),
            "header fields in the context entry");
      while (desc_got[ppdu].size() < scen[i].n_desc) @(posedge clk);
      wait_cycles(3);
      check(!desc_valid, "descriptor after the PPDU's last");
    end else begin
      while (!aborted[ppdu]) @(posedge clk);
      wait_cycles(3);
    end

    if (!hold_done) begin
      pulse_done(ppdu);
    end
    if (mode == MODE_OK || mode == MODE_EXPIRY) begin
      check(!armed, "armed before the PPDU's last sample");
      wr_cnt <= SCNT_W'(scen[i].last - scen[i].t0 + t0_of[ppdu]);
      wait_cycles(3);
      check(!armed, "armed on the PPDU's last sample");
      wr_cnt <= SCNT_W'(scen[i].last - scen[i].t0 + t0_of[ppdu] + 1);
      wait_cycles(3);
      check(armed, $sformatf("PPDU %0d: not armed two cycles after its last sample", ppdu));
    end else begin
      wr_cnt <= SCNT_W'(t0_of[ppdu] + 2000);
    end
  endtask

  // Within one quarter dB of the exact value, given in hundredths
  function automatic bit close_qdb(input int got, input int exact);
    int diff;
    diff = 100 * got - exact;
    return (diff <= 100) && (diff >= -100);
  endfunction

  // Report of one PPDU against its scenario
  task automatic check_report(input int ppdu, input abort_e reason);
    report_t r;
    scenario_t s;
    bit done_ok;
    bit has_hdr;
    int wait_count;
    int mids;
    s = scen[scen_of[ppdu]];
    wait_count = 0;
    while (reports.size() == 0 && wait_count < 200) begin
      @(posedge clk);
      wait_count++;
    end
    check(reports.size() != 0, $sformatf("no report for PPDU %0d", ppdu));
    if (reports.size() == 0) return;
    r = reports.pop_front();
    done_ok = (reason == ABORT_NONE);
    has_hdr = done_ok || reason == ABORT_HDR_CRC || reason == ABORT_HDR_RANGE;
    check(r.ppdu == PPDU_W'(ppdu), $sformatf("report PPDU %0d, expected %0d", r.ppdu, ppdu));
    check(r.kind == '0 && r.reserved == '0, "report kind and reserved bits");
    check(r.reason == reason, $sformatf(
          "PPDU %0d report reason %0d, expected %0d", ppdu, r.reason, reason));
    check(r.flags[0] == (done_ok || reason == ABORT_HDR_RANGE), "report flag CRC passed");
    check(r.flags[1] == done_ok, "report flag fields valid");
    check(r.flags[2] == !done_ok, "report flag aborted");
    check(r.hdr_info == (has_hdr ? HDR_INFO_W'(s.info) : '0), "report header info");
    check(r.ltf_cnt == SCNT_W'(t0_of[ppdu]), "report LTF count");
    mids = done_ok ? s.mids : 0;
    check(r.mid_count == 8'(mids), $sformatf(
          "PPDU %0d report midamble count %0d, expected %0d", ppdu, r.mid_count, mids));
    check(!$isunknown(r.rssi_qdb) && close_qdb(int'(r.rssi_qdb), s.rssi_qdb), $sformatf(
          "PPDU %0d RSSI %0d qdB, expected %0d/100", ppdu, r.rssi_qdb, s.rssi_qdb));
    if (done_ok) begin
      check(r.flags[3] == (s.icfo != 0), "report flag integer CFO");
      check(r.cfo == NCO_W'(s.cfo_total), "report total CFO");
      check(r.sat_count == 16'(SAT_PULSES * SAT_EACH), "report saturation count");
      for (int k = 0; k < 4; k++) begin
        check(!$isunknown(r.snr_qdb[k]) && close_qdb(int'(r.snr_qdb[k]), s.snr_qdb[k]), $sformatf(
              "PPDU %0d SNR %0d is %0d qdB, expected %0d/100", ppdu, k, r.snr_qdb[k], s.snr_qdb[k]
              ));
      end
    end
  endtask

  // Descriptors of one PPDU: all of them, or a prefix if it was aborted
  task automatic check_descriptors(input int ppdu);
    scenario_t s;
    s = scen[scen_of[ppdu]];
    if (!aborted[ppdu]) begin
      check(desc_got[ppdu].size() == s.n_desc, $sformatf(
            "PPDU %0d has %0d descriptors, expected %0d", ppdu, desc_got[ppdu].size(), s.n_desc));
    end else begin
      check(desc_got[ppdu].size() <= s.n_desc, "too many descriptors for an aborted PPDU");
    end
    for (int j = 0; j < desc_got[ppdu].size(); j++) begin
      desc_exp_t e;
      desc_exp_t g;
      if (j >= s.n_desc) break;
      e = desc_exp[s.desc_first+j];
      g = desc_got[ppdu][j];
      check(g.kind == e.kind && g.dsym == e.dsym && g.mid == e.mid && g.last == e.last, $sformatf(
            "PPDU %0d descriptor %0d tag %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
            ppdu,
            j,
            g.kind,
            g.dsym,
            g.mid,
            g.last,
            e.kind,
            e.dsym,
            e.mid,
            e.last
            ));
      check(SCNT_W'(g.start - t0_of[ppdu]) == SCNT_W'(e.start - s.t0) && g.offset == e.offset,
            $sformatf(
            "PPDU %0d descriptor %0d start %0d offset %0d, expected %0d %0d",
            ppdu,
            j,
            g.start - t0_of[ppdu],
            g.offset,
            e.start - s.t0,
            e.offset
            ));
    end
  endtask

  // Expected wait count of a held-and-waiting phase, counts relative to A's
  // T0. The monitor skips the given cycles first if the value changes.
  task automatic expect_wait(input int v, input longint base, input string phase, input int settle,
                             input int stop_ppdu, input int stop_kind, input bit stop_offer);
    int k;
    k = -1;
    for (int j = 0; j < held_run[v].n_wait; j++) if (held_run[v].wait_phase[j] == phase) k = j;
    if (k < 0) $fatal(1, "no expected wait count for phase %s", phase);
    if (!wait_watch || wait_expect_valid != held_run[v].wait_valid[k]
        || wait_expect_cnt != base + held_run[v].wait_cnt[k]) begin
      wait_watch = 1'b0;
      wait_cycles(settle);
    end
    wait_phase = phase;
    wait_stop_ppdu = stop_ppdu;
    wait_stop_kind = stop_kind;
    wait_stop_offer = stop_offer;
    wait_expect_valid = held_run[v].wait_valid[k];
    wait_expect_cnt = base + held_run[v].wait_cnt[k];
    wait_watch = 1'b1;
  endtask

  task automatic check_wait_phase(input string phase);
    check(wait_mismatches == 0, $sformatf(
          "%0d cycles with the wrong wait count up to phase %s, first %s",
          wait_mismatches,
          phase,
          wait_first_mismatch
          ));
    wait_mismatches = 0;
  endtask

  task automatic wait_entry(input int ppdu);
    int count;
    count = 0;
    while (!(ctx[ppdu%2].valid && ctx[ppdu%2].ppdu == PPDU_W'(ppdu)) && count < 100) begin
      @(posedge clk);
      count++;
    end
  endtask

  // A PPDU held at the header gate while a newer PPDU waits for its entry.
  // The newer PPDU is found while the detector is disarmed, which only the
  // testbench can do, so the order of the wait count between them is seen.
  task automatic held_and_waiting(input int v);
    int role[3];
    longint base;
    int a;
    int b;
    int c;
    int stale_before;
    int rank;

    stale_before = stale_count;
    run_ppdu(held_run[v].scen[0], 1'b1, role[0]);
    a = role[0];
    base = t0_of[a];

    // B up to the header gate, with its header request sent
    detect_and_find(held_run[v].scen[1], base + held_run[v].t0_b, 1'b0, role[1]);
    b = role[1];
    wait_desc(b, KIND_LTF1);
    send_icfo(held_run[v].scen[1], b);
    wait_desc(b, KIND_MLTF3);
    wait_cycles(30);
    check(!aborted[b] && desc_got[b].size() == int'(KIND_MLTF4), $sformatf(
          "%s: PPDU %0d not held at the header gate", held_run[v].name, b));
    send_hdr_done(b);

    // C found with both entries in use, so it waits in the acquisition register
    wr_cnt <= SCNT_W'(base + held_run[v].ingress_start);
    detect_and_find(held_run[v].scen[2], base + held_run[v].t0_c, 1'b1, role[2]);
    c = role[2];
    expect_wait(v, base, "acq", 2, b, (held_run[v].name == "release") ? int'(KIND_MLTF4) : -1,
                1'b1);
    wait_cycles(20);
    check(ctx[c%2].valid && ctx[c%2].ppdu == PPDU_W'(a) && desc_got[c].size() == 0, $sformatf(
          "%s: PPDU %0d not waiting behind PPDU %0d", held_run[v].name, c, a));

    if (held_run[v].name == "release") begin
      // A's done lets C into its entry, where it waits for the issuer
      pulse_done(a);
      wait_entry(c);
      check(ctx[c%2].valid && ctx[c%2].ppdu == PPDU_W'(c), "waiting PPDU not moved into its entry");
      expect_wait(v, base, "entry", 2, b, int'(KIND_MLTF4), 1'b0);
      wait_cycles(20);
      check(desc_got[c].size() == 0 && !aborted[b] && !aborted[c],
            "waiting PPDU issued while MLTF4 is held");
      check_wait_phase("entry");

      // The verdict opens the gate while the feeder stops, so MLTF4 is
      // offered but not taken, and its window must stay covered
      feeder_hold = 1'b1;
      respond(b, 1'b1, scen[held_run[v].scen[1]].info);
      wait (desc_valid && desc.tag.kind == KIND_MLTF4);
      expect_wait(v, base, "offered", 0, b, int'(KIND_MLTF4), 1'b0);
      wait_cycles(20);
      check(desc_valid && desc_got[b].size() == int'(KIND_MLTF4),
            "MLTF4 not offered, or taken while the feeder stopped");
      check_wait_phase("offered");

      // Once the feeder takes MLTF4 it stops again, so that B stays the
      // issuer's PPDU while the wait count moves to C
      feeder_hold = 1'b0;
      wait_desc(b, KIND_MLTF4);
      feeder_hold = 1'b1;
      expect_wait(v, base, "released", 3, c, int'(KIND_LTF1), 1'b0);
      wait_cycles(40);
      check(desc_got[c].size() == 0, "waiting PPDU issued before the held PPDU's data");
      check_wait_phase("released");
      wait_watch  = 1'b0;
      feeder_hold = 1'b0;

      // B's data, then C's LTF1
      send_results(held_run[v].scen[1], b);
      wait_desc(c, KIND_LTF1);
      check(desc_got[b].size() == scen[held_run[v].scen[1]].n_desc,
            "waiting PPDU issued before the held PPDU's last descriptor");
      expect_wait(v, base, "fed", 3, -1, 0, 1'b0);
      wait_desc(c, KIND_HDR);
      check_wait_phase("fed");
      wait_watch = 1'b0;
      pulse_done(b);
      follow_ppdu(held_run[v].scen[2], 1'b0, c);
      check(stale_count == stale_before, "response counted as stale");
    end else begin
      // No verdict: the ingress check aborts the PPDU that the wait count
      // names, first the held one, then the one in the acquisition register
      ingress_on = 1'b1;
      while (!aborted[b] && longint'(wr_cnt) < base + held_run[v].abort_high[0] + 100)
      @(posedge clk);
      check_wait_phase("acq");
      expect_wait(v, base, "abort1", 3, c, -1, 1'b0);
      while (!aborted[c] && longint'(wr_cnt) < base + held_run[v].abort_high[1] + 100)
      @(posedge clk);
      check_wait_phase("abort1");
      expect_wait(v, base, "abort2", 3, -1, 0, 1'b0);
      wait_cycles(20);
      check_wait_phase("abort2");
      wait_watch = 1'b0;
      ingress_on = 1'b0;
      check(armed, "detector not armed after the newest PPDU's abort");

      rank = -1;
      for (int k = 0; k < held_run[v].n_abort; k++) begin
        int ppdu;
        ppdu = role[held_run[v].abort_role[k]];
        check(
            aborted[ppdu] && int'(abort_reason[ppdu]) == held_run[v].abort_reason[k]
              && abort_wr_cnt[ppdu] >= base + held_run[v].abort_low[k]
              && abort_wr_cnt[ppdu] <= base + held_run[v].abort_high[k],
            $sformatf(
            "abort %0d: PPDU %0d aborted %0d reason %0d at %0d, expected reason %0d at %0d to %0d",
            k,
            ppdu,
            aborted[ppdu],
            abort_reason[ppdu],
            abort_wr_cnt[ppdu] - base,
            held_run[v].abort_reason[k],
            held_run[v].abort_low[k],
            held_run[v].abort_high[k]
            ));
        check(abort_rank[ppdu] > rank, $sformatf("abort %0d out of order", k));
        rank = abort_rank[ppdu];
      end

      // The late verdict is stale, then the framer ends A and B
      respond(b, 1'b1, scen[held_run[v].scen[1]].info);
      wait_cycles(4);
      check(stale_count == stale_before + 1, "verdict after the overflow abort not stale");
      check(desc_got[b].size() == int'(KIND_MLTF4) && desc_got[c].size() == 0,
            "descriptors after the overflow aborts");
      pulse_done(a);
      pulse_done(b);
    end

    for (int k = 0; k < held_run[v].n_report; k++) begin
      check_report(role[held_run[v].report_role[k]], abort_e'(held_run[v].report_reason[k]));
    end
    wait_cycles(10);
    check(!busy, $sformatf("%s: busy after the held-and-waiting case", held_run[v].name));
  endtask

  // Windows below the loss limit around the training of a PPDU with a good
  // header. The windows with more than N/4 samples in MLTF or MID symbols,
  // or that end after the last sample, must leave the PPDU alone, and the
  // window that counts at the end of the run must abort it for a signal
  // loss.
  task automatic loss_run(input int r);
    int i;
    int ppdu;
    longint base;
    report_t rpt;
    i = loss_scen[r];
    if (carrier.bw != bw_e'(scen[i].bw)) set_carrier(bw_e'(scen[i].bw), 4'hF);
    detect_and_find(i, -1, 1'b0, ppdu);
    wait_desc(ppdu, KIND_LTF1);
    send_icfo(i, ppdu);
    wait_desc(ppdu, KIND_MLTF3);
    send_hdr_done(ppdu);
    wait_cycles(10);
    respond(ppdu, 1'b1, scen[i].info);
    wait_cycles(6);
    check(ctx[ppdu%2].hdr_ok, $sformatf("loss run %0d: header not taken", r));
    base = t0_of[ppdu];
    for (int k = 0; k < loss_windows[r]; k++) begin
      wr_cnt <= SCNT_W'(base + loss_end[r][k] + 4);
      wait_cycles(4);
      if (loss_counts[r][k]) begin
        check(loss_arm, $sformatf(
              "loss run %0d: check not armed for the window ending at T0 + %0d", r, loss_end[r][k]
              ));
      end
      send_window(base + loss_end[r][k], 1'b1);
      wait_cycles(8);
      if (loss_counts[r][k]) begin
        check(aborted[ppdu] && abort_reason[ppdu] == ABORT_SIG_LOSS, $sformatf(
              "loss run %0d: window ending at T0 + %0d did not abort the PPDU", r, loss_end[r][k]));
      end else begin
        check(!aborted[ppdu], $sformatf(
              "loss run %0d: window ending at T0 + %0d aborted the PPDU", r, loss_end[r][k]));
      end
    end
    wait_cycles(4);
    check(reports.size() == 1, $sformatf("loss run %0d: %0d reports", r, reports.size()));
    if (reports.size() != 0) begin
      rpt = reports.pop_front();
      check(rpt.ppdu == PPDU_W'(ppdu) && rpt.reason == ABORT_SIG_LOSS && rpt.flags[2], $sformatf(
            "loss run %0d: report of PPDU %0d reason %0d", r, rpt.ppdu, rpt.reason));
    end
    pulse_done(ppdu);
    wait_cycles(10);
    check(!busy, "busy after a signal-loss run");
  endtask

  // Header timeout counted from the cycle in which the request's last beat
  // is accepted, one cycle before i_hdr_done. A response at most timeout
  // cycles after i_hdr_done is accepted (delay 0 is the i_hdr_done cycle
  // itself), a later one is stale. Without a response the detector is armed
  // timeout + 4 cycles after the beat.
  task automatic timeout_case(input int timeout, input int delay);
    int ppdu;
    int stale_start;
    bit accepted;
    scenario_t s;
    s = scen[0];
    cfg.hdr_timeout <= 16'(timeout);
    detect_and_find(0, -1, 1'b0, ppdu);
    wait_desc(ppdu, KIND_LTF1);
    send_icfo(0, ppdu);
    wait_desc(ppdu, KIND_MLTF3);
    wait_cycles(5);
    stale_start = stale_count;
    accepted = (delay >= 0) && (delay <= timeout);
    if (delay == 0) begin
      hdr_rsp_valid  <= 1'b1;
      hdr_rsp_ppdu   <= PPDU_W'(ppdu);
      hdr_rsp_crc_ok <= 1'b1;
      hdr_rsp_info   <= HDR_INFO_W'(s.info);
      send_hdr_done(ppdu);
      hdr_rsp_valid <= 1'b0;
    end else begin
      send_hdr_done(ppdu);
      if (delay > 0) begin
        wait_cycles(delay - 1);
        respond(ppdu, 1'b1, s.info);
      end else begin
        wait_cycles(timeout + 1);
        @(negedge clk);
        check(!armed, $sformatf("timeout %0d: armed %0d cycles after the beat", timeout, timeout + 3
              ));
        @(negedge clk);
        check(armed, $sformatf(
              "timeout %0d: not armed %0d cycles after the beat", timeout, timeout + 4));
      end
    end
    if (accepted) begin
      send_results(0, ppdu);
      while (desc_got[ppdu].size() < s.n_desc && !aborted[ppdu]) @(posedge clk);
      check(!aborted[ppdu], $sformatf(
            "timeout %0d: response %0d cycles after i_hdr_done not accepted", timeout, delay));
      pulse_done(ppdu);
      check_report(ppdu, ABORT_NONE);
      check(stale_count == stale_start, "response in time counted as stale");
      wr_cnt <= SCNT_W'(s.last - s.t0 + t0_of[ppdu] + 1);
    end else begin
      wait_cycles(4);
      check(aborted[ppdu] && abort_reason[ppdu] == ABORT_HDR_TIMEOUT, $sformatf(
            "timeout %0d: no timeout abort with the response %0d cycles after i_hdr_done",
            timeout,
            delay
            ));
      check_report(ppdu, ABORT_HDR_TIMEOUT);
      check(stale_count == stale_start + ((delay > 0) ? 1 : 0), $sformatf(
            "timeout %0d: late response not counted as stale", timeout));
      pulse_done(ppdu);
    end
    wait_cycles(10);
    check(!busy, "busy after a timeout case");
  endtask

  function automatic abort_e reason_of(input int mode);
    case (mode)
      MODE_CRC: return ABORT_HDR_CRC;
      MODE_RANGE: return ABORT_HDR_RANGE;
      MODE_TIMEOUT: return ABORT_HDR_TIMEOUT;
      MODE_OVERFLOW, MODE_HELD_OVERFLOW: return ABORT_OVERFLOW;
      MODE_SIG_LOSS: return ABORT_SIG_LOSS;
      default: return ABORT_NONE;
    endcase
  endfunction

  initial begin
    int ppdu;
    int first;
    int second;
    int third;
    int stale_before;

    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = "build/sequencer";
    checks = 0;
    errors = 0;
    cycles = 0;
    stale_count = 0;
    drop_count = 0;
    restart_count = 0;
    refused_count = 0;
    track_random = 1'b0;
    track_checks = 0;
    track_writes_in_flight = 0;
    track_writes_waiting = 0;
    track_new_values = 0;
    next_ppdu = 0;
    load_vectors();

    rst_n = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.carrier.bw = BW_80;
    cfg.carrier.ant_mask = 4'hF;
    cfg.hdr_timeout = 16'(HDR_TIMEOUT);
    commit_req = 1'b0;
    det = '0;
    sync = '0;
    wr_cnt = '0;
    rssi_valid = 1'b0;
    rssi = '0;
    feeder_idle = 1'b1;
    overflow = 1'b0;
    overflow_wait = 1'b0;
    ingress_on = 1'b0;
    feeder_hold = 1'b0;
    wait_watch = 1'b0;
    wait_stop_ppdu = -1;
    wait_stop_kind = 0;
    wait_stop_offer = 1'b0;
    wait_mismatches = 0;
    abort_count = 0;
    sig_loss = 1'b0;
    loss_check = 1'b0;
    loss_cnt = '0;
    hdr_done = 1'b0;
    hdr_done_ppdu = '0;
    hdr_rsp_valid = 1'b0;
    hdr_rsp_ppdu = '0;
    hdr_rsp_crc_ok = 1'b0;
    hdr_rsp_info = '0;
    icfo = '0;
    sinr_rpt = '0;
    sat_valid = 1'b0;
    sat_ppdu = '0;
    sat_count = '0;
    ppdu_done = 1'b0;
    ppdu_done_ppdu = '0;
    rpt_tready = 1'b1;
    repeat (4) @(posedge clk);
    #0.5;
    check(!hdr_rsp_ready && !desc_valid && !rpt_tvalid && !armed, "outputs in reset");
    check(track === '0, "update settings in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    track_random = 1'b1;

    // Every scenario once, one PPDU at a time, each at its own size
    for (int i = 0; i < n_scen; i++) begin
      int pulses_before;
      stale_before  = stale_count;
      pulses_before = mid_pulses;
      if (carrier.bw != bw_e'(scen[i].bw)) set_carrier(bw_e'(scen[i].bw), 4'hF);
      cfg.hdr_timeout <= 16'((scen[i].mode == MODE_HELD_OVERFLOW) ? HELD_TIMEOUT : HDR_TIMEOUT);
      run_ppdu(i, 1'b0, ppdu);
      check_report(ppdu, reason_of(scen[i].mode));
      check(mid_pulses - pulses_before == (aborted[ppdu] ? 0 : scen[i].mids), $sformatf(
            "PPDU %0d: %0d midamble events, expected %0d",
            ppdu,
            mid_pulses - pulses_before,
            aborted[ppdu] ? 0 : scen[i].mids
            ));
      if (scen[i].mode == MODE_TIMEOUT || scen[i].mode == MODE_HELD_OVERFLOW) begin
        check(stale_count == stale_before + 1, "late response not counted as stale");
      end else begin
        check(stale_count == stale_before, "response counted as stale");
      end
      if (aborted[ppdu]) begin
        check(abort_reason[ppdu] == reason_of(scen[i].mode), "abort broadcast reason");
      end
      wait_cycles(10);
      check(!busy, "busy after the PPDU ended");
    end
    cfg.hdr_timeout <= 16'(HDR_TIMEOUT);
    set_carrier(BW_80, 4'hF);

    // Header timeout at 0, 1, 2, 20 and 300 cycles
    foreach (timeout_values[t]) begin
      timeout_case(timeout_values[t], timeout_values[t]);
      timeout_case(timeout_values[t], timeout_values[t] + 1);
      timeout_case(timeout_values[t], -1);
    end
    cfg.hdr_timeout <= 16'(HDR_TIMEOUT);

    // Signal-loss windows around the training and at the PPDU's end
    for (int r = 0; r < n_loss_run; r++) loss_run(r);
    set_carrier(BW_80, 4'hF);
    check(mid_pulse_errors == 0, $sformatf(
          "%0d cycles with the midamble event out of step with the last MID descriptor",
          mid_pulse_errors
          ));

    // Acquisition register: two PPDUs held by the framer, a third waits
    run_ppdu(0, 1'b1, first);
    void'(reports.size());
    run_ppdu(7, 1'b1, second);
    check(busy && ctx[0].valid && ctx[1].valid, "both entries in use");
    detect_and_find(0, -1, 1'b0, third);
    wait_cycles(4);
    check(wait_valid && wait_cnt == SCNT_W'(t0_of[third] - 8), "waiting PPDU's oldest sample");
    check(!armed, "armed with the acquisition register full");
    check(desc_got[third].size() == 0, "descriptor for a waiting PPDU");
    overflow_wait <= 1'b1;
    @(posedge clk);
    overflow_wait <= 1'b0;
    wait_cycles(4);
    check(aborted[third] && abort_reason[third] == ABORT_OVERFLOW, "waiting PPDU overflow abort");
    check_report(third, ABORT_OVERFLOW);
    pulse_done(first);
    check_report(first, ABORT_NONE);
    pulse_done(second);
    check_report(second, ABORT_NONE);
    wait_cycles(4);
    check(!busy, "busy after the held PPDUs ended");

    // The waiting PPDU moves into its entry once that entry frees
    run_ppdu(0, 1'b1, first);
    run_ppdu(7, 1'b1, second);
    detect_and_find(7, -1, 1'b0, third);
    wait_cycles(4);
    check(wait_valid && wait_cnt == SCNT_W'(t0_of[third] - 8), "second waiting PPDU");
    pulse_done(first);
    check_report(first, ABORT_NONE);
    wait_desc(third, KIND_LTF1);
    wait_cycles(3);
    check(!wait_valid, "wait still valid after LTF1 was taken");
    pulse_done(second);
    check_report(second, ABORT_NONE);
    overflow <= 1'b1;
    @(posedge clk);
    overflow <= 1'b0;
    wait_cycles(4);
    check(aborted[third] && abort_reason[third] == ABORT_OVERFLOW, "fed PPDU overflow abort");
    check_report(third, ABORT_OVERFLOW);
    pulse_done(third);
    wait_cycles(4);

    // Update settings: a write after a PPDU's detection leaves its entry
    // alone, and the next PPDU takes the new value, also when it waits in
    // the acquisition register while the write lands
    track_random = 1'b0;
    @(negedge clk);
    cfg.track = track_cfg_t'{enable: 1'b1, mu: 4'd9};
    run_ppdu(0, 1'b1, first);
    @(negedge clk);
    cfg.track = track_cfg_t'{enable: 1'b0, mu: 4'd2};
    wait_cycles(20);
    check(ctx[first%2].valid && track[first%2] === track_cfg_t'{enable: 1'b1, mu: 4'd9},
          "first PPDU's update settings after a later write");
    run_ppdu(7, 1'b1, second);
    check(track[second%2] === track_cfg_t'{enable: 1'b0, mu: 4'd2},
          "second PPDU did not take the written update settings");
    check(track[first%2] === track_cfg_t'{enable: 1'b1, mu: 4'd9},
          "first PPDU's update settings changed by the second PPDU");
    @(negedge clk);
    cfg.track = track_cfg_t'{enable: 1'b1, mu: 4'd15};
    detect_and_find(0, -1, 1'b0, third);
    @(negedge clk);
    cfg.track = track_cfg_t'{enable: 1'b0, mu: 4'd0};
    wait_cycles(20);
    check(!ctx[third%2].valid || ctx[third%2].ppdu != PPDU_W'(third),
          "third PPDU in its entry while both were in use");
    pulse_done(first);
    check_report(first, ABORT_NONE);
    wait_desc(third, KIND_LTF1);
    check(
        ctx[third%2].valid && ctx[third%2].ppdu == PPDU_W'(third) && track[third%2] === track_cfg_t
'{enable: 1'b1, mu: 4'd15}, "waiting PPDU did not keep the update settings of its detection");
    check(track[second%2] === track_cfg_t'{enable: 1'b0, mu: 4'd2},
          "second PPDU's update settings changed by the third PPDU");
    pulse_done(second);
    check_report(second, ABORT_NONE);
    overflow <= 1'b1;
    @(posedge clk);
    overflow <= 1'b0;
    wait_cycles(4);
    check(aborted[third] && abort_reason[third] == ABORT_OVERFLOW, "third PPDU overflow abort");
    check_report(third, ABORT_OVERFLOW);
    check(track[third%2] === track_cfg_t'{enable: 1'b1, mu: 4'd15},
          "aborted PPDU's update settings changed");
    pulse_done(third);
    wait_cycles(4);
    check(!busy, "busy after the update settings case");
    track_random = 1'b1;

    // A PPDU held at the header gate while a newer one waits
    cfg.hdr_timeout <= 16'(HELD_TIMEOUT);
    for (int v = 0; v < n_held_run; v++) held_and_waiting(v);
    cfg.hdr_timeout <= 16'(HDR_TIMEOUT);

    // Report FIFO: four held, the fifth dropped and counted
    rpt_tready <= 1'b0;
    for (int k = 0; k < 5; k++) begin
      run_ppdu(6, 1'b0, ppdu);
      wait_cycles(4);
    end
    check(drop_count == 1, $sformatf("%0d reports dropped, expected 1", drop_count));
    rpt_tready <= 1'b1;
    for (int k = 0; k < 4; k++) check_report(next_ppdu - 5 + k, ABORT_SIG_LOSS);
    wait_cycles(4);
    check(reports.size() == 0, "more reports than PPDUs");

    // Commit while busy stays pending and keeps the detector disarmed
    restart_base = restart_count;
    run_ppdu(0, 1'b1, first);
    cfg.carrier.bw <= BW_160;
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    cfg.carrier.ant_mask <= 4'h3;
    wr_cnt <= wr_cnt + 1000;
    wait_cycles(10);
    check(commit_pending && !armed && carrier.bw == BW_80, "commit held while busy");
    pulse_done(first);
    check_report(first, ABORT_NONE);
    wait_cycles(5);
    check(!commit_pending && carrier.bw == BW_160 && carrier.ant_mask == 4'h3,
          "commit copied the latest shadow value once idle");
    check(restart_count - restart_base == 1, "one detector restart per commit");
    check(!commit_refused && refused_count == 0, "good commit flagged as refused");
    wait_cycles(3);
    check(armed, "armed again after the commit");

    // Commits of the reserved bandwidth and of no antenna are refused while
    // idle, and the next good commit clears the status
    cfg.carrier.bw <= BW_RSVD;
    cfg.carrier.ant_mask <= 4'hF;
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    wait_cycles(3);
    check(!commit_pending && commit_refused && refused_count == 1,
          "reserved bandwidth commit not refused");
    check(carrier.bw == BW_160 && carrier.ant_mask == 4'h3 && restart_count - restart_base == 1,
          "refused commit changed the live carrier or restarted the detector");
    wait_cycles(3);
    check(armed, "armed again after a refused commit");
    cfg.carrier.bw <= BW_320;
    cfg.carrier.ant_mask <= 4'h0;
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    wait_cycles(3);
    check(
        commit_refused && refused_count == 2 && restart_count - restart_base == 1
            && carrier.bw == BW_160 && carrier.ant_mask == 4'h3,
        "zero antenna mask commit not refused");
    cfg.carrier.bw <= BW_80;
    cfg.carrier.ant_mask <= 4'h7;
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    wait_cycles(3);
    check(
        !commit_refused && refused_count == 2 && restart_count - restart_base == 2
            && carrier.bw == BW_80 && carrier.ant_mask == 4'h7,
        "good commit after a refused one");

    // A commit pending while busy is judged on the shadow value at the copy
    run_ppdu(0, 1'b1, first);
    cfg.carrier.bw <= BW_160;
    cfg.carrier.ant_mask <= 4'hF;
    commit_req <= 1'b1;
    @(posedge clk);
    commit_req <= 1'b0;
    wait_cycles(5);
    cfg.carrier.ant_mask <= 4'h0;
    wait_cycles(5);
    check(commit_pending && !commit_refused && refused_count == 2, "commit refused while pending");
    pulse_done(first);
    check_report(first, ABORT_NONE);
    wait_cycles(5);
    check(
        !commit_pending && commit_refused && refused_count == 3 && restart_count - restart_base == 2
            && carrier.bw == BW_80 && carrier.ant_mask == 4'h7,
        "pending commit of a zero mask not refused at the copy");
    wait_cycles(3);
    check(armed, "armed again after a refused pending commit");
    cfg.enable <= 1'b0;
    wait_cycles(3);
    check(!armed, "armed with the block disabled");

    for (int p = 0; p < next_ppdu; p++) check_descriptors(p);

    // The latch rule must have met writes in flight and in the acquisition
    // register, and PPDUs with settings of their own
    $display(
        "update settings: %0d entry-cycles checked, %0d with a newer write, %0d waiting with one, %0d PPDUs with new settings",
        track_checks, track_writes_in_flight, track_writes_waiting, track_new_values);
    check(found_count == next_ppdu, "PPDUs found against the testbench's count");
    check(track_writes_in_flight > 0 && track_writes_waiting > 0 && track_new_values > 10,
          "update settings never changed in flight, in the acquisition register or between PPDUs");

    // One-cycle reset with both entries held by the framer
    cfg.enable <= 1'b1;
    wait_cycles(3);
    run_ppdu(0, 1'b1, first);
    run_ppdu(7, 1'b1, second);
    check(busy && ctx[0].valid && ctx[1].valid, "both entries in use before a one-cycle reset");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.5;
    check(!busy && !ctx[0].valid && !ctx[1].valid && !desc_valid && !rpt_tvalid,
          "entries or outputs still busy after a one-cycle reset");
    wait_cycles(4);
    check(armed && !busy, "detector not armed after a one-cycle reset");

    if (checks == 0) $error("tb_ane_sequencer: no checks ran");
    if (errors == 0) $display("PASS tb_ane_sequencer: %0d checks, %0d PPDUs", checks, next_ppdu);
    else $display("FAIL tb_ane_sequencer: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
