// Top-level testbench: plays one case through the receiver and checks every port
module tb_ane_ofdmrx;
  import ane_pkg::*;
  import ane_tb_pkg::*;

  localparam logic [3:0] INSTANCE_ID = 4'h9;
  localparam int unsigned DRAIN_CYCLES = 150000;

  // Register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;

  // Identity values of the interface page
  localparam logic [31:0] EXPECTED_ID = 32'h414E_4558;
  localparam logic [31:0] EXPECTED_VERSION = 32'h0001_0005;
  localparam logic [11:0] ADDR_INSTANCE = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_COMMIT = 12'h014;
  localparam logic [11:0] ADDR_CARRIER = 12'h018;
  localparam logic [11:0] ADDR_CARRIER_LIVE = 12'h01C;
  localparam logic [11:0] ADDR_DET_THRESH = 12'h020;
  localparam logic [11:0] ADDR_DET_PLATEAU = 12'h024;
  localparam logic [11:0] ADDR_FT_WINDOW = 12'h028;
  localparam logic [11:0] ADDR_HDR_TIMEOUT = 12'h02C;
  localparam logic [11:0] ADDR_LOSS_SHIFT = 12'h030;
  localparam logic [11:0] ADDR_SMOOTH_THRESH = 12'h034;
  localparam logic [11:0] ADDR_LLR_SHIFT = 12'h038;
  localparam logic [11:0] ADDR_TRACK = 12'h03C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] ADDR_CNT_DETECT = 12'h080;
  localparam logic [11:0] ADDR_CNT_PPDU_OK = 12'h084;
  localparam logic [11:0] ADDR_CNT_FALSE_ALARM = 12'h088;
  localparam logic [11:0] ADDR_CNT_HDR_CRC = 12'h08C;
  localparam logic [11:0] ADDR_CNT_HDR_RANGE = 12'h090;
  localparam logic [11:0] ADDR_CNT_HDR_TIMEOUT = 12'h094;
  localparam logic [11:0] ADDR_CNT_OVERFLOW = 12'h098;
  localparam logic [11:0] ADDR_CNT_SIG_LOSS = 12'h09C;
  localparam logic [11:0] ADDR_CNT_RPT_DROP = 12'h0A0;
  localparam logic [11:0] ADDR_CNT_HDR_STALE = 12'h0A4;
  localparam logic [11:0] ADDR_CNT_MIDAMBLE = 12'h0A8;
  localparam logic [11:0] ADDR_CNT_TRACK_SKIP = 12'h0AC;
  localparam logic [11:0] ADDR_CNT_TRACK_HOLD = 12'h0B0;

  // TRACK: UPDATE_EN in bit 0, MU in bits 7:4
  localparam logic [31:0] TRACK_RESET = 32'h40;
  localparam logic [31:0] TRACK_MASK = 32'hF1;
  localparam logic [3:0] TRACK_MU_MIN = 4'd2;

  // Reset values of the sync thresholds (sync unit page)
  localparam logic [31:0] DET_THRESH_RESET = 32'h0000_8000;
  localparam logic [31:0] DET_PLATEAU_RESET = 32'd24;
  localparam logic [31:0] FT_WINDOW_RESET = 32'd77;

  // Interrupt bits
  localparam int unsigned IRQ_PPDU_DONE = 0;
  localparam int unsigned IRQ_ABORT = 1;
  localparam int unsigned IRQ_FALSE_ALARM = 2;
  localparam int unsigned IRQ_RPT_DROP = 3;
  localparam int unsigned IRQ_OVERFLOW = 4;
  localparam int unsigned IRQ_COMMIT_REFUSED = 5;

  // Status bits
  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_COMMIT_PENDING = 32'h2;
  localparam logic [31:0] STATUS_ARMED = 32'h4;
  localparam logic [31:0] STATUS_COMMIT_REFUSED = 32'h8;

  localparam int unsigned COMMIT_POLL_CYCLES = 32;

  logic clk;
  logic rst_n;

  // Device ports
  logic s_tvalid;
  logic [N_ANT*2*SAMPLE_W-1:0] s_tdata;
  logic s_tready;
  logic llr_tvalid;
  logic [BEAT_W-1:0] llr_tdata;
  logic [BEAT_LLRS-1:0] llr_tkeep;
  logic [LLR_USER_W-1:0] llr_tuser;
  logic llr_tlast;
  logic llr_tready;
  logic hdr_req_tvalid;
  logic [BEAT_W-1:0] hdr_req_tdata;
  logic [BEAT_LLRS-1:0] hdr_req_tkeep;
  logic hdr_req_tlast;
  logic [PPDU_W-1:0] hdr_req_tuser;
  logic hdr_req_tready;
  logic hdr_rsp_valid;
  logic [PPDU_W-1:0] hdr_rsp_ppdu;
  logic hdr_rsp_crc_ok;
  logic [HDR_INFO_W-1:0] hdr_rsp_info;
  logic hdr_rsp_ready;
  logic rpt_tvalid;
  logic [RPT_W-1:0] rpt_tdata;
  logic rpt_tready;
  logic dbg_valid;
  logic [DBG_W-1:0] dbg_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Run settings
  string test;
  string run_dir;
  longint reset_at;
  int reset_cycles;
  longint max_cycles;
  longint cycle;
  longint wall_start_ns;
  longint sample_count;
  bit play_done;
  bit llr_idle;
  logic rpt_hold;
  bit commit_done;
  longint irq_rise_cycle;
  longint stf_cycle[int];

  ane_ofdmrx u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_instance_id    (INSTANCE_ID),
    .i_s_tvalid       (s_tvalid),
    .i_s_tdata        (s_tdata),
    .o_s_tready       (s_tready),
    .o_llr_tvalid     (llr_tvalid),
    .o_llr_tdata      (llr_tdata),
    .o_llr_tkeep      (llr_tkeep),
    .o_llr_tuser      (llr_tuser),
    .o_llr_tlast      (llr_tlast),
    .i_llr_tready     (llr_tready),
    .o_hdr_req_tvalid (hdr_req_tvalid),
    .o_hdr_req_tdata  (hdr_req_tdata),
    .o_hdr_req_tkeep  (hdr_req_tkeep),
    .o_hdr_req_tlast  (hdr_req_tlast),
    .o_hdr_req_tuser  (hdr_req_tuser),
    .i_hdr_req_tready (hdr_req_tready),
    .i_hdr_rsp_valid  (hdr_rsp_valid),
    .i_hdr_rsp_ppdu   (hdr_rsp_ppdu),
    .i_hdr_rsp_crc_ok (hdr_rsp_crc_ok),
    .i_hdr_rsp_info   (hdr_rsp_info),
    .o_hdr_rsp_ready  (hdr_rsp_ready),
    .o_rpt_tvalid     (rpt_tvalid),
    .o_rpt_tdata      (rpt_tdata),
    .i_rpt_tready     (rpt_tready),
    .o_dbg_valid      (dbg_valid),
    .o_dbg_data       (dbg_data),
    .i_psel           (psel),
    .i_penable        (penable),
    .i_pwrite         (pwrite),
    .i_paddr          (paddr),
    .i_pwdata         (pwdata),
    .i_pstrb          (pstrb),
    .i_pprot          (pprot),
    .o_prdata         (prdata),
    .o_pready         (pready),
    .o_pslverr        (pslverr),
    .o_irq            (irq)
  );

  // Models
  ane_tb_frontend u_frontend (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .o_tvalid       (s_tvalid),
    .o_tdata        (s_tdata),
    .i_tready       (s_tready),
    .o_sample_count (sample_count),
    .o_done         (play_done)
  );

  ane_tb_hdr_decoder u_hdr_decoder (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_req_tvalid  (hdr_req_tvalid),
    .i_req_tdata   (hdr_req_tdata),
    .i_req_tkeep   (hdr_req_tkeep),
    .i_req_tlast   (hdr_req_tlast),
    .i_req_tuser   (hdr_req_tuser),
    .o_req_tready  (hdr_req_tready),
    .o_rsp_valid   (hdr_rsp_valid),
    .o_rsp_ppdu    (hdr_rsp_ppdu),
    .o_rsp_crc_ok  (hdr_rsp_crc_ok),
    .o_rsp_info    (hdr_rsp_info),
    .i_rsp_ready   (hdr_rsp_ready)
  );

  ane_tb_llr_sink u_llr_sink (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_tvalid (llr_tvalid),
    .i_tdata  (llr_tdata),
    .i_tkeep  (llr_tkeep),
    .i_tuser  (llr_tuser),
    .i_tlast  (llr_tlast),
    .o_tready (llr_tready),
    .o_idle   (llr_idle)
  );

  ane_tb_rpt_sink u_rpt_sink (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_tvalid (rpt_tvalid),
    .i_tdata  (rpt_tdata),
    .o_tready (rpt_tready),
    .i_hold   (rpt_hold)
  );

  ane_tb_dbg_tap u_dbg_tap (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (dbg_valid),
    .i_data  (dbg_data)
  );

  // Requirement targets, under +TARGETS. The two weight-pass flags are the
  // only probes inside the block, since no port shows the end of a pass.
  ane_tb_targets u_targets (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_s_tvalid       (s_tvalid),
    .i_s_tready       (s_tready),
    .i_llr_tvalid     (llr_tvalid),
    .i_llr_tready     (llr_tready),
    .i_llr_tuser      (llr_tuser),
    .i_hdr_req_tvalid (hdr_req_tvalid),
    .i_hdr_req_tready (hdr_req_tready),
    .i_hdr_req_tlast  (hdr_req_tlast),
    .i_hdr_done       (u_dut.wflag.hdr_done),
    .i_mimo_done      (u_dut.wflag.mimo_done)
  );

  // Midamble passes under +TARGETS, midamble counts and EVM per block. The
  // banks' midamble-pass counts are the third probe inside the block.
  ane_tb_midamble u_midamble (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_s_tvalid   (s_tvalid),
    .i_s_tready   (s_tready),
    .i_mid_done   (u_dut.wflag.mid_done),
    .i_rpt_tvalid (rpt_tvalid),
    .i_rpt_tready (rpt_tready),
    .i_rpt_tdata  (rpt_tdata),
    .i_dbg_valid  (dbg_valid),
    .i_dbg_data   (dbg_data)
  );

  ane_tb_cover u_cover (.*);

`ifndef ANE_GATE_NETLIST
  // Training-read starts under +TRAIN_START_CHECK or +TRACK_TRAIN_WAIT_PPDU.
  // The reader's outputs, its busy input and the updater's record are probes
  // inside the block, by their names in the specification, so the netlist
  // runs leave the monitor out.
  ane_tb_train_start u_train_start (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_train        (u_dut.u_symbuf.o_train),
    .i_ytone        (u_dut.u_symbuf.o_ytone),
    .i_track        (u_dut.u_symbuf.i_track),
    .i_fft          (u_dut.u_symbuf.i_fft),
    .i_refresh_busy (u_dut.u_symbuf.i_refresh_busy),
    .i_upd_busy     (u_dut.u_chan_update.o_busy),
    .i_href_valid   (u_dut.u_chan_update.o_href.valid),
    .i_href_skip    (u_dut.u_chan_update.o_href.skip)
  );
`endif

  // The report reader is held, where the case asks for it, until every PPDU
  // has ended, so that the report FIFO overflows
  always @(posedge clk) begin
    if (!rst_n) rpt_hold <= 1'(summary_int("rpt_hold", 0));
    else if (play_done && llr_idle) rpt_hold <= 1'b0;
  end

  // First rise of the interrupt, and the cycle in which the first sample of
  // each PPDU's STF enters, for the cases that must overlap PPDUs
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_rise_cycle <= -1;
    end else begin
      if (irq === 1'b1 && irq_rise_cycle < 0) irq_rise_cycle <= cycle;
      if (s_tvalid && s_tready && summary_int("overlap", 0) != 0)
        foreach (ppdu_table[i])
          if (sample_count == ppdu_table[i].t0 - 5 * longint'(fft_size(ppdu_bw(i))) / 4)
            stf_cycle[i] = cycle;
    end
  end

  // Clock and watchdog. The clock period is two time units, since the design
  // and the models carry no time scale.
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      $error("watchdog: no end after %0d cycles", max_cycles);
      errors++;
      finish_run();
    end
  end

  // Wall clock through the shell, for the speed line only
  function automatic longint wall_ns();
    int fd;
    longint value;
    string path;
    path = {run_dir, "/wall_clock.txt"};
    void'($system({"date +%s%N > ", path}));
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    if ($fscanf(fd, "%d", value) != 1) value = 0;
    $fclose(fd);
    return value;
  endfunction

  // APB host
  bit apb_release;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output logic error);
    apb_release = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    check(pready === 1'b1, $sformatf("APB %s of %h: wait state", write ? "write" : "read", addr));
    rdata = prdata;
    error = pslverr;
    apb_release = 1'b1;
  endtask

  // Bus release on the falling edge. Verilator 5.052 can keep the first of two
  // non-blocking writes to PSEL in one time step when a loop runs back-to-back
  // accesses, so the release must not share the rising edge with the next setup.
  always @(negedge clk) begin
    if (apb_release) begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_release = 1'b0;
    end
  end

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, strb, unused, error);
    check(error === expect_error,
          $sformatf("APB write of %h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb_access(1'b0, addr, '0, 4'h0, data, error);
    check(error === expect_error,
          $sformatf("APB read of %h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    check((data & mask) === (expected & mask),
          $sformatf("register %h reads %h, expected %h (mask %h)", addr, data, expected, mask));
  endtask

  // Value that a register holds after a write. TRACK.MU takes no value below
  // TRACK_MU_MIN, so a write of a smaller MU stores TRACK_MU_MIN.
  function automatic logic [31:0] stored_value(logic [11:0] addr, logic [31:0] written);
    logic [31:0] stored;
    stored = written;
    if (addr == ADDR_TRACK && stored[7:4] < TRACK_MU_MIN) stored[7:4] = TRACK_MU_MIN;
    return stored;
  endfunction

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    restart_run();
  endtask

  // Settings of the case, starting in the first cycle after reset
  task automatic configure();
    logic [31:0] data;
    int polls;
    int timeout;
    apb_expect(ADDR_ID, ANE_ID);
    apb_write(ADDR_CARRIER, {24'h0, 4'(summary_int("ant_mask", 15)), 2'b00,
                             2'(summary_int("bw", 0))});
    apb_write(ADDR_COMMIT, 32'h1);
    polls = 0;
    do begin
      apb_read(ADDR_COMMIT, data);
      polls++;
    end while (data[0] && polls < 100);
    check(!data[0], "commit still pending while idle");
    apb_expect(ADDR_CARRIER_LIVE, {24'h0, 4'(summary_int("ant_mask", 15)), 2'b00,
                                   2'(summary_int("bw", 0))});
    if ($value$plusargs("HDR_TIMEOUT=%d", timeout)) apb_write(ADDR_HDR_TIMEOUT, timeout);
    apb_write(ADDR_LLR_SHIFT, summary_int("llr_shift", 4));
    apb_write(ADDR_IRQ_ENABLE, summary_int("irq_enable", 1 << IRQ_PPDU_DONE));
    if (track_table.size() > 0) begin
      apb_write(ADDR_TRACK, 32'(track_table[0].word));
      apb_expect(ADDR_TRACK, stored_value(ADDR_TRACK, 32'(track_table[0].word)));
    end
    apb_write(ADDR_CTRL, {29'h0, 1'b1, 1'(summary_int("smooth_off", 0)), 1'b1});
  endtask

  // Decision-directed update. TRACK is written for each PPDU a quarter symbol
  // before its STF, after the previous PPDU's detection, and the PPDUs that
  // the case gives a second value get it in their middle, which they must
  // not take. Under +TRACK_SKIP_PER_PPDU the skip counter is read before
  // each write, so its growth since the last read belongs to the previous
  // PPDU. The case must then leave that PPDU's last update done by then.
  longint track_skip_seen[longint];
  logic [31:0] track_skip_last;
  bit track_done;

  function automatic longint track_write_point(int index);
    longint n;
    n = longint'(fft_size(ppdu_bw(index)));
    return ppdu_table[index].t0 - 5 * n / 4 - n / 4;
  endfunction

  task automatic track_read_skip(longint previous);
    logic [31:0] data;
    apb_read(ADDR_CNT_TRACK_SKIP, data);
    if (previous >= 0) track_skip_seen[previous] = longint'(data - track_skip_last);
    track_skip_last = data;
  endtask

  task automatic track_writes();
    longint per_pass;
    longint base;
    longint previous;
    bit per_ppdu;
    per_ppdu = $test$plusargs("TRACK_SKIP_PER_PPDU");
    per_pass = longint'(summary_int("track_samples", 0));
    previous = -1;
    track_skip_last = '0;
    for (int pass = 0; pass < play_repeat; pass++) begin
      base = longint'(pass) * per_pass;
      foreach (ppdu_table[i]) begin
        if (pass > 0 || i > 0) begin
          wait (sample_count >= base + track_write_point(i));
          @(posedge clk);
          if (per_ppdu) track_read_skip(previous);
          apb_write(ADDR_TRACK, 32'(track_table[i].word));
          $display("TRACK %h for PPDU %0d of pass %0d at sample %0d, cycle %0d",
                   32'(track_table[i].word), i, pass, sample_count, cycle);
        end else if (per_ppdu) begin
          track_read_skip(-1);
        end
        previous = longint'(pass) * longint'(ppdu_table.size()) + longint'(i);
        if (track_table[i].during >= 0) begin
          wait (sample_count >= base + (ppdu_table[i].t0 + ppdu_table[i].last) / 2);
          @(posedge clk);
          apb_write(ADDR_TRACK, 32'(track_table[i].during));
          $display("TRACK %h inside PPDU %0d of pass %0d at sample %0d, cycle %0d",
                   32'(track_table[i].during), i, pass, sample_count, cycle);
        end
      end
    end
    track_done = 1'b1;
  endtask

  // Counters of the update at the end of the run. CNT_TRACK_SKIP must match
  // the model's gated tones within the tones whose SINR lies near the gate,
  // where the design's fixed-point SINR may decide the other way.
  task automatic check_track_counters(bit outcomes_listed);
    logic [31:0] skip;
    logic [31:0] hold;
    longint model;
    longint near;
    longint difference;
    bit known;
    apb_read(ADDR_CNT_TRACK_SKIP, skip);
    apb_read(ADDR_CNT_TRACK_HOLD, hold);
    $display("update: CNT_TRACK_SKIP %0d, CNT_TRACK_HOLD %0d", skip, hold);
    if ($test$plusargs("TRACK_HOLD_SEEN"))
      check(hold > 0, "update: CNT_TRACK_HOLD is 0, the reader was never held");
    if (track_table.size() == 0) begin
      check(skip == 0 && hold == 0, "update: counters moved in a case with TRACK at reset");
      return;
    end
    model = 0;
    near = 0;
    known = 1'b1;
    foreach (track_table[i]) begin
      if (track_table[i].skipped < 0) known = 1'b0;
      model += track_table[i].skipped;
      near += track_table[i].near;
    end
    if (!known || !outcomes_listed || reset_at > 0) begin
      $display("update: CNT_TRACK_SKIP not compared, %s", reset_at > 0 ? "reset in the run"
               : !known ? "the model has no count for a PPDU that it does not receive"
               : "a PPDU ended otherwise than listed");
      return;
    end
    model *= play_repeat;
    near *= play_repeat;
    difference = abs64(wrap_diff32(longint'(skip), model));
    $display("update: gated tones %0d, model %0d, %0d of them near the gate (bound)", skip, model,
             near);
    check(difference <= near,
          $sformatf("update: CNT_TRACK_SKIP %0d differs from the model's %0d by more than %0d",
                    skip, model, near));

    // Per PPDU: the read at the end gives the last PPDU's share
    if ($test$plusargs("TRACK_SKIP_PER_PPDU")) begin
      track_skip_seen[longint'(play_repeat) * longint'(ppdu_table.size()) - 1] =
          longint'(skip - track_skip_last);
      foreach (track_skip_seen[k]) begin
        int i;
        i = int'(k % longint'(ppdu_table.size()));
        $display("update: PPDU %0d of pass %0d TRACK %h: gated tones %0d, model %0d, near %0d", i,
                 k / ppdu_table.size(), 32'(track_table[i].word), track_skip_seen[k],
                 track_table[i].skipped, track_table[i].near);
        check(abs64(track_skip_seen[k] - track_table[i].skipped) <= track_table[i].near,
              $sformatf("update: PPDU %0d: %0d gated tones, model %0d, bound %0d", i,
                        track_skip_seen[k], track_table[i].skipped, track_table[i].near));
      end
      check(track_skip_seen.num() == play_repeat * ppdu_table.size(),
            $sformatf("update: %0d PPDUs with a gated-tone count, expected %0d",
                      track_skip_seen.num(), play_repeat * ppdu_table.size()));
    end
  endtask

  // Under +TRACK_ABORT_PPDU=i the abort of case PPDU i must find refresh
  // tones of it in flight. The tap shows a tone after pilot tracking, where
  // the updater takes it, and its refresh write lands 90 cycles later (the
  // specification's TRACK_LAT, TRACK_LANE_REG and LANE_LAT). The report
  // leaves no earlier than the abort, so either the PPDU's last DATA tone
  // on the tap came at most that long before its report, or the abort cut
  // one of its DATA symbols on the tap while the reader was in a data pass.
  localparam longint TAP_TO_REFRESH = 90;
  longint tap_data_cycle[int];
  longint report_cycle[int];

  always @(posedge clk) begin
    dbg_t record;
    report_t report;
    if (rst_n && dbg_valid) begin
      record = dbg_t'(dbg_data);
      if (kind_e'(record.kind) == KIND_DATA) tap_data_cycle[int'(record.ppdu)] = cycle;
    end
    if (rst_n && rpt_tvalid && rpt_tready) begin
      report = report_t'(rpt_tdata);
      report_cycle[int'(report.ppdu)] = cycle;
    end
  end

  task automatic check_abort_in_flight();
    int index;
    int number;
    longint distance;
    void'($value$plusargs("TRACK_ABORT_PPDU=%d", index));
    number = -1;
    foreach (report_cycle[n]) if (case_index(n) == index && case_pass(n) == 0) number = n;
    distance = -1;
    if (number >= 0 && tap_data_cycle.exists(number))
      distance = report_cycle[number] - tap_data_cycle[number];
    $display("update: PPDU %0d reported %0d cycles after its last DATA tone on the tap (in flight within %0d), %0d DATA symbols cut by the abort",
             index, distance, TAP_TO_REFRESH,
             tap_cut_symbols.exists(index) ? tap_cut_symbols[index] : 0);
    check((distance >= 0 && distance <= TAP_TO_REFRESH)
          || (tap_cut_symbols.exists(index) && tap_cut_symbols[index] > 0),
          $sformatf("update: no refresh tone of PPDU %0d in flight at its abort", index));
  endtask

  // EVM of the whole run and of the last data symbols of each PPDU, for the
  // make targets that compare runs
  function automatic void write_evm();
    int fd;
    string tail;
    tail = (tap_tail_ideal_power > 0.0)
        ? $sformatf("%0.2f", db10(tap_tail_error_power, tap_tail_ideal_power)) : "-";
    if (tap_tail_ideal_power > 0.0)
      $display("tap EVM over the last %0d data symbols %s dB over %0d tones, model %0.2f dB",
               summary_int("evm_tail_symbols", 0), tail, tap_tail_tones,
               summary.exists("evm_tail_model_db") ? summary["evm_tail_model_db"] : 0.0);
    fd = $fopen({run_dir, "/evm.txt"}, "w");
    if (fd == 0) return;
    $fdisplay(fd, "design %0.2f", db10(tap_error_power, tap_ideal_power));
    $fdisplay(fd, "model %0.2f", summary["evm_model_db"]);
    $fdisplay(fd, "design_tail %s", tail);
    $fdisplay(fd, "model_tail %s", summary.exists("evm_tail_model_db")
              ? $sformatf("%0.2f", summary["evm_tail_model_db"]) : "-");
    $fclose(fd);
  endfunction

  // Register writes that the case places at given samples, in case order:
  // HDR_TIMEOUT a quarter symbol ahead of a PPDU's STF, and CTRL.ENABLE
  // cleared and set again at samples of its STF. After a request that gets no
  // answer, STATUS is read back to back to find the first cycle with ARMED.
  bit case_writes_done;
  longint arm_offset[int];
  longint request_end_cycle[int];
  int arm_polls_at[int];

  function automatic string indexed(string key, int index);
    return $sformatf("%s_%0d", key, index);
  endfunction

  task automatic set_enable(int index, string key, bit enable);
    longint at;
    at = longint'(summary_int(indexed(key, index), 0));
    wait (sample_count > at);
    apb_write(ADDR_CTRL, {29'h0, 1'b1, 1'(summary_int("smooth_off", 0)), enable});
    $display("ENABLE %0d for PPDU %0d at sample %0d (STF sample %0d), cycle %0d", enable, index,
             sample_count, sample_count - ppdu_table[index].t0
             + 5 * longint'(fft_size(ppdu_bw(index))) / 4, cycle);
  endtask

  // The poll starts at once or a cycle later, so that the reads of two PPDUs
  // at one timeout cover both parities of the cycle count
  task automatic poll_arm(int index, int parity);
    longint beat;
    logic [31:0] data;
    int polls;
    do @(posedge clk); while (!(hdr_req_tvalid && hdr_req_tready && hdr_req_tlast));
    beat = cycle;
    request_end_cycle[index] = beat;
    if (parity != 0) @(posedge clk);
    polls = 0;
    do begin
      apb_read(ADDR_STATUS, data);
      if (polls == 0)
        check(!data[2], $sformatf("PPDU %0d: ARMED already %0d cycles after the request's last beat",
                                  index, cycle - beat));
      polls++;
    end while (!data[2] && polls < 1000);
    arm_offset[index] = cycle - beat;
    $display("PPDU %0d: HDR_TIMEOUT %0d, last request beat at cycle %0d, ARMED first read in the access cycle %0d cycles later",
             index, summary_int(indexed("hdr_timeout", index), 0), beat, arm_offset[index]);
  endtask

  task automatic case_writes();
    int timeout;
    foreach (ppdu_table[i]) begin
      if (summary.exists(indexed("hdr_timeout", i))) begin
        timeout = summary_int(indexed("hdr_timeout", i), 0);
        wait (sample_count >= track_write_point(i));
        @(posedge clk);
        apb_write(ADDR_HDR_TIMEOUT, timeout);
        if (ppdu_table[i].hdr_latency == HDR_NO_ANSWER) begin
          poll_arm(i, arm_polls_at.exists(timeout) ? arm_polls_at[timeout] % 2 : 0);
          arm_polls_at[timeout] = arm_polls_at.exists(timeout) ? arm_polls_at[timeout] + 1 : 1;
        end
      end
      if (summary.exists(indexed("enable_off", i))) set_enable(i, "enable_off", 1'b0);
      if (summary.exists(indexed("enable_on", i))) set_enable(i, "enable_on", 1'b1);
    end
    case_writes_done = 1'b1;
  endtask

  // Each unanswered request's report and rearm, less its HDR_TIMEOUT, must
  // come the same number of cycles after its last beat at every timeout. The
  // rearm of a timeout is the earlier of its two polls, which between them
  // read every cycle.
  task automatic check_timeout_timing();
    longint arm_by_timeout[int];
    longint report_by_timeout[int];
    longint report;
    int timeout;
    int number;
    foreach (arm_offset[i]) begin
      timeout = summary_int(indexed("hdr_timeout", i), 0);
      number = -1;
      foreach (report_cycle[n]) if (case_index(n) == i && case_pass(n) == 0) number = n;
      if (number < 0) begin
        check(0, $sformatf("PPDU %0d: no report to time", i));
        continue;
      end
      check(u_hdr_decoder.request_end.exists(i) && u_hdr_decoder.request_end[i] == request_end_cycle[i],
            $sformatf("PPDU %0d: last request beat seen at cycle %0d is not its own", i,
                      request_end_cycle[i]));
      report = report_cycle[number] - request_end_cycle[i];
      $display("PPDU %0d: HDR_TIMEOUT %0d, report %0d cycles after the last request beat", i,
               timeout, report);
      if (!arm_by_timeout.exists(timeout) || arm_offset[i] < arm_by_timeout[timeout])
        arm_by_timeout[timeout] = arm_offset[i];
      if (report_by_timeout.exists(timeout))
        check(report == report_by_timeout[timeout],
              $sformatf("HDR_TIMEOUT %0d: reports %0d and %0d cycles after the last beat",
                        timeout, report, report_by_timeout[timeout]));
      report_by_timeout[timeout] = report;
    end
    check(arm_by_timeout.num() > 1, "fewer than two timeouts with an unanswered request");
    foreach (arm_by_timeout[t]) begin
      $display("HDR_TIMEOUT %0d: armed again in the cycle read %0d cycles after the last beat, report %0d cycles after it",
               t, arm_by_timeout[t], report_by_timeout[t]);
      foreach (arm_by_timeout[u])
        if (u > t)
          check(arm_by_timeout[u] - u == arm_by_timeout[t] - t
                && report_by_timeout[u] - u == report_by_timeout[t] - t,
                $sformatf("HDR_TIMEOUT %0d and %0d: rearm %0d and %0d, report %0d and %0d cycles after the last beat, not apart by the timeouts",
                          t, u, arm_by_timeout[t], arm_by_timeout[u], report_by_timeout[t],
                          report_by_timeout[u]));
    end
  endtask

  function automatic bit summary_has_prefix(string prefix);
    foreach (summary[key])
      if (key.len() >= prefix.len() && key.substr(0, prefix.len() - 1) == prefix) return 1;
    return 0;
  endfunction

  // Lone STFs are false alarms alone, and a PPDU cut short raises ABORT
  task automatic check_false_alarms_and_aborts(int aborts);
    logic [31:0] data;
    if (summary.exists("lone_stfs")) begin
      apb_expect(ADDR_CNT_FALSE_ALARM, summary_int("lone_stfs", 0));
      check(u_hdr_decoder.requests == ppdu_table.size() * play_repeat,
            $sformatf("%0d header requests for %0d PPDUs", u_hdr_decoder.requests,
                      ppdu_table.size() * play_repeat));
      apb_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_FALSE_ALARM, 32'h1 << IRQ_FALSE_ALARM);
    end
    apb_read(ADDR_IRQ_STATUS, data);
    check(data[IRQ_ABORT] == (aborts > 0),
          $sformatf("IRQ_STATUS %h with %0d aborts expected", data, aborts));
  endtask

  // Traffic test
  function automatic int expected_with_reason(int reason);
    int count;
    count = 0;
    for (int pass = 0; pass < play_repeat; pass++)
      foreach (ppdu_table[i]) if (expected_outcome(i, pass) == reason) count++;
    return count;
  endfunction

  // Every PPDU with DATA lines in the case ended with reason 0
  function automatic bit data_ppdus_complete();
    for (int pass = 0; pass < play_repeat; pass++)
      foreach (ppdu_table[i])
        if (ppdu_table[i].reason inside {REASON_OK, REASON_OVERFLOW}
            && expected_outcome(i, pass) != REASON_OK)
          return 0;
    return 1;
  endfunction

  // Commit of the second carrier while the first carrier's last PPDU is in flight
  task automatic commit_in_flight();
    logic [31:0] data;
    logic [31:0] old_carrier;
    logic [31:0] new_carrier;
    int first_next;
    int closed_before;
    int polls;

    old_carrier = {24'h0, 4'(summary_int("ant_mask", 15)), 2'b00, 2'(summary_int("bw", 0))};
    new_carrier = {24'h0, 4'(summary_int("ant_mask", 15)), 2'b00, 2'(summary_int("bw_next", 0))};
    first_next = ppdu_table.size();
    for (int i = ppdu_table.size() - 1; i >= 0; i--)
      if (ppdu_table[i].bw == summary_int("bw_next", 0)) first_next = i;
    closed_before = 0;
    for (int i = 0; i < first_next; i++) if (ppdu_table[i].reason == REASON_OK) closed_before++;

    wait (sample_count >= longint'(summary_int("commit_at", 0)));
    @(posedge clk);
    $display("commit of carrier %h at sample %0d, cycle %0d", new_carrier, sample_count, cycle);
    apb_write(ADDR_CARRIER, new_carrier);
    apb_write(ADDR_COMMIT, 32'h1);
    apb_expect(ADDR_COMMIT, 32'h1);
    apb_expect(ADDR_STATUS, STATUS_BUSY | STATUS_COMMIT_PENDING,
               STATUS_BUSY | STATUS_COMMIT_PENDING | STATUS_ARMED);
    apb_expect(ADDR_CARRIER_LIVE, old_carrier);

    // Pending until the PPDU's last beat has gone
    polls = 0;
    do begin
      repeat (COMMIT_POLL_CYCLES) @(posedge clk);
      apb_read(ADDR_COMMIT, data);
      polls++;
      if (data[0])
        check(ppdus_closed < closed_before || !llr_idle,
              $sformatf("commit still pending at cycle %0d with the block idle", cycle));
    end while (data[0] && first_next < ppdu_table.size()
               && sample_count < ppdu_table[first_next].t0);
    $display("commit taken by cycle %0d after %0d polls, %0d PPDUs closed", cycle, polls,
             ppdus_closed);
    check(!data[0], "commit still pending at the next carrier's first PPDU");
    check(ppdus_closed >= closed_before,
          $sformatf("commit taken with %0d of %0d PPDUs closed", ppdus_closed, closed_before));
    apb_expect(ADDR_CARRIER_LIVE, new_carrier);
    apb_expect(ADDR_STATUS, 32'h0, STATUS_COMMIT_PENDING);
    commit_done = 1'b1;
  endtask

  // One commit that the block must refuse: the live settings stay, COMMIT
  // clears, and STATUS and IRQ_STATUS show the refusal. In flight, a valid
  // value is committed first and replaced while the commit is pending, so
  // that the refused value is the one copied.
  task automatic refuse_commit(input logic [31:0] live, input logic [31:0] refused,
                               input bit in_flight);
    logic [31:0] data;
    logic [31:0] refused_irq;
    int polls;
    refused_irq = 32'h1 << IRQ_COMMIT_REFUSED;
    $display("commit of carrier %h %s at sample %0d, cycle %0d", refused,
             in_flight ? "in flight" : "while idle", sample_count, cycle);
    if (in_flight) begin
      apb_write(ADDR_CARRIER, live);
      apb_write(ADDR_COMMIT, 32'h1);
      apb_expect(ADDR_COMMIT, 32'h1);
      apb_expect(ADDR_STATUS, STATUS_BUSY | STATUS_COMMIT_PENDING,
                 STATUS_BUSY | STATUS_COMMIT_PENDING | STATUS_ARMED);
      apb_write(ADDR_CARRIER, refused);
      apb_expect(ADDR_COMMIT, 32'h1);
      apb_expect(ADDR_IRQ_STATUS, 32'h0, refused_irq);
    end else begin
      apb_write(ADDR_CARRIER, refused);
      apb_write(ADDR_COMMIT, 32'h1);
    end

    polls = 0;
    do begin
      if (in_flight) repeat (COMMIT_POLL_CYCLES) @(posedge clk);
      apb_read(ADDR_COMMIT, data);
      polls++;
    end while (data[0] && (!in_flight || sample_count < ppdu_table[1].t0) && polls < 100000);
    $display("commit refused by cycle %0d after %0d polls, %0d PPDUs closed", cycle, polls,
             ppdus_closed);
    check(!data[0], "refused commit still pending");
    apb_expect(ADDR_STATUS, STATUS_COMMIT_REFUSED, STATUS_COMMIT_REFUSED | STATUS_COMMIT_PENDING);
    apb_expect(ADDR_CARRIER_LIVE, live);
    apb_expect(ADDR_CARRIER, refused);
    apb_write(ADDR_STATUS, 32'h0);
    apb_expect(ADDR_STATUS, STATUS_COMMIT_REFUSED, STATUS_COMMIT_REFUSED);
    apb_expect(ADDR_IRQ_STATUS, refused_irq, refused_irq);
    check(irq === 1'b1, "o_irq low with COMMIT_REFUSED set and enabled");
    apb_write(ADDR_IRQ_STATUS, refused_irq);
    apb_expect(ADDR_IRQ_STATUS, 32'h0, refused_irq);
    apb_expect(ADDR_STATUS, STATUS_COMMIT_REFUSED, STATUS_COMMIT_REFUSED);
    if (!in_flight) begin
      repeat (2) @(posedge clk);
      check(irq === 1'b0, "o_irq high after COMMIT_REFUSED was cleared");
    end

    // Armed again as after any commit
    repeat (20) @(posedge clk);
    apb_expect(ADDR_STATUS, STATUS_COMMIT_REFUSED | STATUS_ARMED,
               STATUS_COMMIT_REFUSED | STATUS_COMMIT_PENDING | STATUS_ARMED);
  endtask

  // Under +REFUSED_COMMITS: the reserved bandwidth while idle, before the
  // first PPDU, then no antenna in the middle of PPDU 0. PPDU 1 then shows
  // that the old settings are still live.
  task automatic refused_commits();
    logic [31:0] live;
    live = {24'h0, 4'(summary_int("ant_mask", 15)), 2'b00, 2'(summary_int("bw", 0))};
    check(ppdu_table.size() >= 2, "+REFUSED_COMMITS needs two PPDUs");
    apb_expect(ADDR_IRQ_ENABLE, summary_int("irq_enable", 1 << IRQ_PPDU_DONE));
    refuse_commit(live, {live[31:2], 2'b11}, 1'b0);
    wait (sample_count >= (ppdu_table[0].t0 + ppdu_table[0].last) / 2);
    @(posedge clk);
    refuse_commit(live, {live[31:8], 4'h0, live[3:0]}, 1'b1);
    commit_done = 1'b1;
  endtask

  // After the run, a commit that is copied clears STATUS.COMMIT_REFUSED and
  // sets no interrupt bit
  task automatic commit_after_refusal();
    logic [31:0] live;
    logic [31:0] data;
    int polls;
    live = {24'h0, 4'h3, 2'b00, 2'(summary_int("bw", 0))};
    apb_expect(ADDR_STATUS, STATUS_COMMIT_REFUSED, STATUS_COMMIT_REFUSED);
    apb_write(ADDR_CARRIER, live);
    apb_write(ADDR_COMMIT, 32'h1);
    polls = 0;
    do begin
      apb_read(ADDR_COMMIT, data);
      polls++;
    end while (data[0] && polls < 100);
    check(!data[0], "commit after the refusals still pending while idle");
    apb_expect(ADDR_STATUS, 32'h0, STATUS_COMMIT_REFUSED);
    apb_expect(ADDR_CARRIER_LIVE, live);
    apb_expect(ADDR_IRQ_STATUS, 32'h0, 32'h1 << IRQ_COMMIT_REFUSED);
    repeat (20) @(posedge clk);
    apb_expect(ADDR_STATUS, STATUS_ARMED, STATUS_COMMIT_REFUSED | STATUS_COMMIT_PENDING
               | STATUS_ARMED);
  endtask

  // Each PPDU's STF must have entered before the previous PPDU's TLAST left
  task automatic check_overlap();
    for (int i = 1; i < ppdu_table.size(); i++) begin
      if (!stf_cycle.exists(i) || !u_llr_sink.tlast_cycle.exists(i - 1)) begin
        check(0, $sformatf("overlap of PPDUs %0d and %0d not measured", i - 1, i));
        continue;
      end
      $display("overlap: STF of PPDU %0d entered at cycle %0d, TLAST of PPDU %0d left at cycle %0d, %0d cycles later",
               i, stf_cycle[i], i - 1, u_llr_sink.tlast_cycle[i - 1],
               u_llr_sink.tlast_cycle[i - 1] - stf_cycle[i]);
      check(stf_cycle[i] < u_llr_sink.tlast_cycle[i - 1],
            $sformatf("STF of PPDU %0d entered after the TLAST of PPDU %0d, no overlap", i,
                      i - 1));
    end
  endtask

  // Under +ABORT_PPDU=i the report of case PPDU i must arrive between
  // +ABORT_FROM and +ABORT_TO samples after its T0, and the PPDU must have
  // made no header request, so that the abort is known to have come in the
  // stretch of the preamble that the case aims at.
  task automatic check_abort_window();
    int index;
    longint from;
    longint to;
    longint offset;
    bit requested;
    if (!$value$plusargs("ABORT_PPDU=%d", index) || !$value$plusargs("ABORT_FROM=%d", from)
        || !$value$plusargs("ABORT_TO=%d", to) || index < 0 || index >= ppdu_table.size()) begin
      check(0, "+ABORT_PPDU needs a case PPDU, +ABORT_FROM and +ABORT_TO");
      return;
    end
    requested = 1'b0;
    foreach (hdr_requested[ppdu])
      if (ppdu_index[ppdu] == index && ppdu_pass[ppdu] == 0) requested = 1'b1;
    check(!requested, $sformatf("PPDU %0d made a header request before its abort", index));
    if (!report_sample.exists(index)) begin
      check(0, $sformatf("no report of PPDU %0d to time its abort", index));
      return;
    end
    offset = report_sample[index] - ppdu_table[index].t0;
    $display("abort of PPDU %0d reported %0d samples after its T0, window %0d to %0d", index,
             offset, from, to);
    check(offset >= from && offset <= to,
          $sformatf("abort of PPDU %0d reported %0d samples after its T0, outside %0d to %0d",
                    index, offset, from, to));
  endtask

  // Overflow status and interrupt, then PPDU_DONE enabled again
  task automatic check_overflow_irq();
    logic [31:0] flags;
    flags = (32'h1 << IRQ_ABORT) | (32'h1 << IRQ_OVERFLOW);
    apb_expect(ADDR_IRQ_STATUS, flags, flags);
    if (!summary.exists("irq_enable")) return;
    $display("o_irq first high at cycle %0d", irq_rise_cycle);
    check(irq_rise_cycle >= 0, "o_irq never high with the overflow enabled");
    check(irq === 1'b1, "o_irq low with OVERFLOW set and enabled");
    apb_write(ADDR_IRQ_STATUS, flags);
    repeat (2) @(posedge clk);
    apb_expect(ADDR_IRQ_STATUS, 32'h0, flags);
    check(irq === 1'b0, "o_irq high after ABORT and OVERFLOW were cleared");
    apb_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_PPDU_DONE);
    repeat (2) @(posedge clk);
  endtask

  task automatic run_traffic();
    longint done_cycle;
    int expected_reports;
    int expected_ok;
    logic [31:0] data;
    real evm_db;
    real limit_db;
    longint mismatch_max;
    longint model_sure;
    bit all_requested;
    longint model_saturated;
    longint saturation_max;
    int missed;

    reset_dut(8);
    configure();
    commit_done = 1'b1;
    if (summary.exists("bw_next")) begin
      commit_done = 1'b0;
      fork
        commit_in_flight();
      join_none
    end else if ($test$plusargs("REFUSED_COMMITS")) begin
      commit_done = 1'b0;
      fork
        refused_commits();
      join_none
    end
    track_done = 1'b1;
    if (track_table.size() > 0 && reset_at == 0) begin
      track_done = 1'b0;
      fork
        track_writes();
      join_none
    end
    case_writes_done = 1'b1;
    if (summary_has_prefix("hdr_timeout_") || summary_has_prefix("enable_o")) begin
      case_writes_done = 1'b0;
      fork
        case_writes();
      join_none
    end
    if (reset_at > 0) begin
      wait (sample_count >= reset_at);
      @(posedge clk);
      $display("reset of %0d cycles at sample %0d, cycle %0d", reset_cycles, sample_count, cycle);
      if ($test$plusargs("RESET_IRQ_PENDING"))
        check(irq === 1'b1 && reports_seen > 0 && !play_done,
              $sformatf("reset with o_irq %b after %0d reports", irq, reports_seen));
      reset_dut(reset_cycles);
      configure();
    end

    wait (play_done && commit_done && track_done && case_writes_done);
    done_cycle = cycle;

    // A PPDU that may be missed and made no request by the end of the samples
    // was missed, and it must not be reported
    missed = 0;
    foreach (ppdu_table[i]) begin
      bit found;
      found = 1'b0;
      foreach (hdr_requested[ppdu]) if (ppdu_index[ppdu] == i && ppdu_pass[ppdu] == 0) found = 1'b1;
      if (ppdu_table[i].alt_reason == MAY_MISS && !found && play_repeat == 1) begin
        outcome[outcome_key(i, 0)] = MAY_MISS;
        missed++;
        $display("PPDU %0d missed", i);
      end
    end
    expected_reports = ppdu_table.size() * play_repeat - missed;
    if (summary_int("rpt_hold", 0) != 0 && expected_reports > RPT_FIFO_DEPTH)
      expected_reports = RPT_FIFO_DEPTH;
    while ((reports_seen < expected_reports || !llr_idle
            || ppdus_closed < expected_with_reason(REASON_OK))
           && cycle < done_cycle + DRAIN_CYCLES)
      @(posedge clk);
    expected_ok = expected_with_reason(REASON_OK);
    $display("samples played %0d, drained %0d cycles after the last one", sample_count,
             cycle - done_cycle);
    all_requested = 1'b1;
    for (int pass = 0; pass < play_repeat; pass++) begin
      foreach (ppdu_table[i]) begin
        bit found;
        found = 1'b0;
        foreach (hdr_requested[ppdu])
          if (ppdu_index[ppdu] == i && ppdu_pass[ppdu] == pass) found = 1'b1;
        if (!found) all_requested = 1'b0;

        // An overflow or a signal loss can abort a PPDU before its header request
        if (!(expected_outcome(i, pass) inside {REASON_OVERFLOW, REASON_SIG_LOSS, MAY_MISS}))
          check(found, $sformatf("PPDU %0d of pass %0d made no header request", i, pass));
      end
    end
    check(reports_seen == expected_reports,
          $sformatf("%0d reports, expected %0d", reports_seen, expected_reports));

    // Reports follow the order in which PPDUs end, so only the set is checked
    for (int ppdu = 0; ppdu < expected_reports; ppdu++)
      check(reported.exists(ppdu % 256), $sformatf("no report for PPDU %0d", ppdu));
    check(ppdus_closed == expected_ok,
          $sformatf("%0d PPDUs closed by TLAST, expected %0d", ppdus_closed, expected_ok));
    check(!u_llr_sink.in_ppdu, "a PPDU with beats sent was closed by neither TLAST nor an abort beat");
    if (summary_int("llr_hold_at", -1) >= 0)
      check(u_llr_sink.recovery_done, "no PPDU ended after the decoder stall");
    $display("PPDUs closed by TLAST %0d, by an abort beat %0d", ppdus_closed, ppdus_aborted);
    if (summary.exists("abort_beats"))
      check(ppdus_aborted == summary_int("abort_beats", 0) * play_repeat,
            $sformatf("%0d abort beats, expected %0d", ppdus_aborted,
                      summary_int("abort_beats", 0) * play_repeat));
    if (summary_int("overlap", 0) != 0) check_overlap();
    if ($test$plusargs("ABORT_PPDU=")) check_abort_window();

    // Hard decisions. The wrong-sign bound is scaled to the sure soft bits
    // compared, like the saturation bound below.
    model_sure = longint'(summary_int("sure_bits", 0)) * play_repeat;
    mismatch_max = 0;
    if (model_sure > 0)
      mismatch_max = longint'(summary_int("sure_mismatch_max", 0)) * play_repeat
          * sure_bits_checked / model_sure;
    $display("soft bits compared %0d in %0d symbols, sure %0d of %0d in the model, sure of the wrong sign %0d (bound %0d)",
             soft_bits_checked, symbols_compared, sure_bits_checked, model_sure, sure_mismatches,
             mismatch_max);
    check(summary.exists("sure_bits"), "summary without sure_bits");
    // A reset in mid-case adds the symbols compared before it to a whole
    // case played after it, so such a run may compare up to twice the case
    check(sure_bits_checked <= model_sure * (reset_at > 0 ? 2 : 1),
          $sformatf("%0d sure soft bits compared, the model has %0d", sure_bits_checked,
                    model_sure));
    if (reset_at == 0 && ppdus_aborted == 0 && data_ppdus_complete() && all_requested)
      check(sure_bits_checked == model_sure,
            $sformatf("%0d sure soft bits compared without an abort, expected %0d",
                      sure_bits_checked, model_sure));
    $display("hard-decision errors against the bits sent: design %0d, model %0d",
             design_bit_errors, model_bit_errors);
    // A run whose channel has aged past 0 dB EVM has no soft bits that the
    // model can call sure or saturated, so it may print those two counts
    // instead of checking them
    if ($test$plusargs("SOFT_BITS_PRINTED_ONLY"))
      $display("sure soft bits of the wrong sign printed only: %0d against %0d", sure_mismatches,
               mismatch_max);
    else check(sure_mismatches <= mismatch_max, "too many sure soft bits of the wrong sign");
    check(design_bit_errors <= 2 * model_bit_errors + mismatch_max,
          "hard-decision errors exceed twice the model's");

    // Saturation. The summary's bound covers every DATA symbol of the case, and
    // an abort cuts a PPDU short, so we scale the bound to the model's
    // saturated soft bits in the symbols that were compared.
    model_saturated = longint'(summary_int("sat_bits", 0)) * play_repeat;
    saturation_max = 0;
    if (model_saturated > 0)
      saturation_max = longint'(summary_int("sat_mismatch_max", 0)) * play_repeat
          * sat_bits_checked / model_saturated;
    $display("soft bits at twice the limit in the model %0d of %0d, not saturated %0d (bound %0d)",
             sat_bits_checked, model_saturated, sat_mismatches, saturation_max);
    check(sat_bits_checked <= model_saturated * (reset_at > 0 ? 2 : 1),
          $sformatf("%0d soft bits at twice the limit compared, the model has %0d",
                    sat_bits_checked, model_saturated));
    if (reset_at == 0 && ppdus_aborted == 0 && data_ppdus_complete())
      check(sat_bits_checked == model_saturated,
            $sformatf("%0d soft bits at twice the limit compared without an abort, expected %0d",
                      sat_bits_checked, model_saturated));
    if ($test$plusargs("SOFT_BITS_PRINTED_ONLY"))
      $display("soft bits not saturated printed only: %0d against %0d", sat_mismatches,
               saturation_max);
    else check(sat_mismatches <= saturation_max, "too many soft bits not saturated");
    if (expected_ok > 0)
      check(symbols_compared > 0, "no DATA symbol was compared with the model");

    // Equalized tones
    if (tap_data_tones > 0) begin
      evm_db = db10(tap_error_power, tap_ideal_power);
      limit_db = summary["evm_limit_db"];
      $display("tap EVM %0.2f dB over %0d stream tones (model %0.2f dB, limit %0.2f dB), distance to the model %0.2f dB",
               evm_db, tap_data_tones, summary["evm_model_db"], limit_db,
               db10(tap_model_power, tap_ideal_power));
      // Under +TAP_EVM_PRINTED_ONLY a comparison of runs judges the EVM instead
      if ($test$plusargs("TAP_EVM_PRINTED_ONLY"))
        $display("tap EVM printed only against the limit %0.2f dB", limit_db);
      else check(evm_db <= limit_db, $sformatf("tap EVM %0.2f dB above %0.2f dB", evm_db, limit_db));

      // Against the model with its windows on the true first path
      if (summary.exists("evm_ideal_db"))
        $display("tap EVM %0.2f dB, ideal-timing model %0.2f dB%s", evm_db,
                 summary["evm_ideal_db"], summary.exists("evm_ideal_limit_db") ?
                 $sformatf(", limit %0.2f dB", summary["evm_ideal_limit_db"]) : ", not bounded");
      if (summary.exists("evm_ideal_limit_db"))
        check(evm_db <= summary["evm_ideal_limit_db"],
              $sformatf("tap EVM %0.2f dB above %0.2f dB, the ideal-timing bound", evm_db,
                        summary["evm_ideal_limit_db"]));
    end else if (expected_ok > 0) begin
      check(0, "no DATA tone on the debug tap");
    end
    if (tap_hdr_ideal_power > 0.0)
      $display("tap HDR EVM %0.2f dB", db10(tap_hdr_error_power, tap_hdr_ideal_power));

    // Counters, status and interrupt
    apb_expect(ADDR_CNT_PPDU_OK, expected_ok);
    apb_expect(ADDR_CNT_PPDU_OK, expected_ok);
    apb_write(ADDR_CNT_PPDU_OK, 32'h0);
    apb_expect(ADDR_CNT_PPDU_OK, 0);
    apb_expect(ADDR_CNT_HDR_CRC, expected_with_reason(REASON_CRC));
    apb_expect(ADDR_CNT_HDR_RANGE, expected_with_reason(REASON_RANGE));
    apb_expect(ADDR_CNT_SIG_LOSS, expected_with_reason(REASON_SIG_LOSS));
    apb_expect(ADDR_CNT_HDR_TIMEOUT, expected_with_reason(REASON_TIMEOUT));
    apb_expect(ADDR_CNT_OVERFLOW, expected_with_reason(REASON_OVERFLOW));
    apb_expect(ADDR_CNT_RPT_DROP, ppdu_table.size() * play_repeat - missed - expected_reports);
    apb_expect(ADDR_CNT_HDR_STALE, stale_answers);
    if (summary.exists("midambles")) begin
      apb_read(ADDR_CNT_MIDAMBLE, data);
      u_midamble.check_counter(data, reports_seen == ppdu_table.size() * play_repeat);
    end
    if (summary.exists("lone_stfs") || summary_has_prefix("kept_symbols_"))
      check_false_alarms_and_aborts(ppdu_table.size() * play_repeat - missed
                                    - expected_with_reason(REASON_OK));
    if (request_end_cycle.num() > 0) check_timeout_timing();
    if (expected_reports < ppdu_table.size() * play_repeat - missed)
      apb_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_RPT_DROP, 32'h1 << IRQ_RPT_DROP);
    apb_read(ADDR_CNT_DETECT, data);
    check(data >= expected_reports, $sformatf("CNT_DETECT %0d below %0d", data, expected_reports));
    apb_read(ADDR_CNT_FALSE_ALARM, data);
    $display("false alarms %0d", data);
    apb_expect(ADDR_STATUS, 32'h4, 32'h7);
    if (expected_with_reason(REASON_OVERFLOW) > 0) check_overflow_irq();
    if (expected_ok > 0) begin
      apb_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_PPDU_DONE, 32'h1 << IRQ_PPDU_DONE);
      check(irq === 1'b1, "o_irq low with PPDU_DONE set and enabled");
      apb_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_PPDU_DONE);
      apb_expect(ADDR_IRQ_STATUS, 32'h0, 32'h1 << IRQ_PPDU_DONE);
      check(irq === 1'b0, "o_irq high after PPDU_DONE was cleared");
    end
    if ($test$plusargs("REFUSED_COMMITS")) commit_after_refusal();
    check_track_counters(data_ppdus_complete() && reports_seen == expected_reports
                         && ppdus_aborted == 0);
    if ($test$plusargs("TRACK_ABORT_PPDU=")) check_abort_in_flight();
    if (tap_data_tones > 0) write_evm();
  endtask

  // Register test
  task automatic check_reset_values();
    apb_expect(ADDR_ID, EXPECTED_ID);
    apb_expect(ADDR_VERSION, EXPECTED_VERSION);
    apb_expect(ADDR_INSTANCE, {28'h0, INSTANCE_ID});
    apb_expect(ADDR_STATUS, 32'h0);
    apb_expect(ADDR_CTRL, 32'h0);
    apb_expect(ADDR_COMMIT, 32'h0);
    apb_expect(ADDR_CARRIER, 32'hF0);
    apb_expect(ADDR_CARRIER_LIVE, 32'hF0);
    apb_expect(ADDR_DET_THRESH, DET_THRESH_RESET);
    apb_expect(ADDR_DET_PLATEAU, DET_PLATEAU_RESET);
    apb_expect(ADDR_FT_WINDOW, FT_WINDOW_RESET);
    apb_expect(ADDR_HDR_TIMEOUT, 32'd1440);
    apb_expect(ADDR_LOSS_SHIFT, 32'd3);
    apb_expect(ADDR_SMOOTH_THRESH, 32'h3333);
    apb_expect(ADDR_LLR_SHIFT, 32'd4);
    apb_expect(ADDR_TRACK, TRACK_RESET);
    apb_expect(ADDR_IRQ_STATUS, 32'h0);
    apb_expect(ADDR_IRQ_ENABLE, 32'h0);
    for (logic [11:0] addr = ADDR_CNT_DETECT; addr <= ADDR_CNT_TRACK_HOLD; addr += 4)
      apb_expect(addr, 32'h0);
  endtask

  task automatic check_read_write(logic [11:0] addr, logic [31:0] mask, logic [31:0] reset_value);
    apb_write(addr, 32'hFFFF_FFFF);
    apb_expect(addr, stored_value(addr, mask));
    apb_write(addr, 32'h0);
    apb_expect(addr, stored_value(addr, 32'h0));
    apb_write(addr, 32'h5A5A_5A5A);
    apb_expect(addr, stored_value(addr, 32'h5A5A_5A5A & mask));
    apb_write(addr, 32'hA5A5_A5A5);
    apb_expect(addr, stored_value(addr, 32'hA5A5_A5A5 & mask));
    apb_write(addr, reset_value);
    apb_expect(addr, reset_value);
  endtask

  task automatic check_read_only(logic [11:0] addr);
    logic [31:0] old_value;
    apb_read(addr, old_value);
    apb_write(addr, ~old_value);
    apb_expect(addr, old_value);
  endtask

  task automatic run_registers();
    logic [31:0] data;
    logic [11:0] unmapped[] = '{12'h048, 12'h04C, 12'h07C, 12'h0B4, 12'h0FC, 12'h100, 12'h400,
                                12'hFFC};

    reset_dut(8);

    // An access in the first cycle after reset
    apb_expect(ADDR_CTRL, 32'h0);
    check_reset_values();

    // Read-write fields
    check_read_write(ADDR_CTRL, 32'h7, 32'h0);
    check_read_write(ADDR_DET_THRESH, 32'hFFFF, DET_THRESH_RESET);
    check_read_write(ADDR_DET_PLATEAU, 32'hFF, DET_PLATEAU_RESET);
    check_read_write(ADDR_FT_WINDOW, 32'hFFF, FT_WINDOW_RESET);
    check_read_write(ADDR_HDR_TIMEOUT, 32'hFFFF, 32'd1440);
    check_read_write(ADDR_LOSS_SHIFT, 32'hF, 32'd3);
    check_read_write(ADDR_SMOOTH_THRESH, 32'hFFFF, 32'h3333);
    check_read_write(ADDR_LLR_SHIFT, 32'hF, 32'd4);
    check_read_write(ADDR_IRQ_ENABLE, 32'h3F, 32'h0);
    check_read_write(ADDR_TRACK, TRACK_MASK, TRACK_RESET);

    // The bandwidth field is written with defined codes only
    apb_write(ADDR_CARRIER, 32'hFFFF_FFF2);
    apb_expect(ADDR_CARRIER, 32'hF2);
    apb_write(ADDR_CARRIER, 32'h0000_0001);
    apb_expect(ADDR_CARRIER, 32'h01);
    apb_expect(ADDR_CARRIER_LIVE, 32'hF0);

    // Byte strobes
    apb_write(ADDR_DET_THRESH, 32'h0);
    apb_write(ADDR_DET_THRESH, 32'hFFFF_FFFF, 4'b0001);
    apb_expect(ADDR_DET_THRESH, 32'h00FF);
    apb_write(ADDR_DET_THRESH, 32'h1234_5678, 4'b1110);
    apb_expect(ADDR_DET_THRESH, 32'h56FF);
    apb_write(ADDR_LLR_SHIFT, 32'hFFFF_FFF0, 4'b1110);
    apb_expect(ADDR_LLR_SHIFT, 32'd4);
    apb_write(ADDR_DET_THRESH, DET_THRESH_RESET);

    // Read-only registers ignore writes without an error
    check_read_only(ADDR_ID);
    check_read_only(ADDR_VERSION);
    check_read_only(ADDR_INSTANCE);
    check_read_only(ADDR_STATUS);
    check_read_only(ADDR_CARRIER_LIVE);

    // Commit while idle
    apb_write(ADDR_CARRIER, 32'h52);
    apb_expect(ADDR_CARRIER_LIVE, 32'hF0);
    apb_write(ADDR_COMMIT, 32'h1);
    repeat (20) @(posedge clk);
    apb_expect(ADDR_COMMIT, 32'h0);
    apb_expect(ADDR_CARRIER_LIVE, 32'h52);
    apb_write(ADDR_CARRIER, 32'hF0);
    apb_write(ADDR_COMMIT, 32'h1);
    repeat (20) @(posedge clk);
    apb_expect(ADDR_CARRIER_LIVE, 32'hF0);

    // Enable arms the detector
    apb_write(ADDR_CTRL, 32'h1);
    repeat (20) @(posedge clk);
    apb_expect(ADDR_STATUS, 32'h4);
    apb_write(ADDR_CTRL, 32'h0);
    repeat (20) @(posedge clk);
    apb_expect(ADDR_STATUS, 32'h0);

    // W1C cannot set a bit, and no bit means no interrupt
    apb_write(ADDR_IRQ_ENABLE, 32'h3F);
    apb_write(ADDR_IRQ_STATUS, 32'h3F);
    apb_expect(ADDR_IRQ_STATUS, 32'h0);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "o_irq high with IRQ_STATUS zero");

    // Counters are cleared by any write and read zero
    for (logic [11:0] addr = ADDR_CNT_DETECT; addr <= ADDR_CNT_TRACK_HOLD; addr += 4) begin
      apb_write(addr, 32'hFFFF_FFFF);
      apb_expect(addr, 32'h0);
    end

    // Unmapped addresses
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      check(data === 32'h0, $sformatf("unmapped %h reads %h", unmapped[i], data));
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    apb_expect(ADDR_CTRL, 32'h0);
    apb_expect(ADDR_IRQ_ENABLE, 32'h3F);

    // Reset in the middle of a setting, then an access in the first cycle after it
    apb_write(ADDR_CTRL, 32'h7);
    apb_write(ADDR_TRACK, 32'h71);
    apb_write(ADDR_HDR_TIMEOUT, 32'h1234);
    apb_write(ADDR_CARRIER, 32'h31);
    apb_write(ADDR_TRACK, 32'hB1);
    reset_dut(3);
    apb_expect(ADDR_CTRL, 32'h0);
    check_reset_values();
  endtask

  // End of the run
  function automatic void finish_run();
    longint elapsed_ns;
    real rate;
    elapsed_ns = wall_ns() - wall_start_ns;
    rate = (elapsed_ns > 0) ? real'(cycle) / (real'(elapsed_ns) * 1.0e-9) : 0.0;
    $display("speed: %0d cycles in %0.1f s of wall time, %0.0f cycles per second", cycle,
             real'(elapsed_ns) * 1.0e-9, rate);
    u_targets.report();
    u_midamble.report();
`ifndef ANE_GATE_NETLIST
    u_train_start.report();
`endif
    if (checks == 0) begin
      $error("no check ran");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_ane_ofdmrx %s %s: %0d checks", test, case_dir, checks);
    end else begin
      $error("FAIL tb_ane_ofdmrx %s %s: %0d of %0d checks failed", test, case_dir, errors,
             checks);
    end
    $finish;
  endfunction

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "traffic";
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 16;
    if ($value$plusargs("CASE_DIR=%s", case_dir)) begin
      load_case(case_dir);
      play_repeat = summary_int("repeat", 1);
    end
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles))
      max_cycles = longint'(summary_int("cycles", 0)) * play_repeat + 2 * DRAIN_CYCLES;
    wall_start_ns = wall_ns();

    if (test == "registers") begin
      run_registers();
    end else begin
      if (!case_loaded) $fatal(1, "+CASE_DIR is required for %s", test);
      run_traffic();
    end
    finish_run();
  end

  // Assertions. The disable condition reads the current reset, so the
  // handshake checks also need it high on the edge where they start.
  function automatic void assertion_failed(string name);
    errors++;
    $error("assertion %s failed", name);
  endfunction

  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && llr_tvalid && !llr_tready |=> llr_tvalid && $stable({llr_tdata, llr_tkeep, llr_tuser, llr_tlast}))
  else assertion_failed("a_llr_stable");

  a_hdr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && hdr_req_tvalid && !hdr_req_tready |=>
      hdr_req_tvalid && $stable({hdr_req_tdata, hdr_req_tkeep, hdr_req_tlast, hdr_req_tuser}))
  else assertion_failed("a_hdr_req_stable");

  a_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rpt_tvalid && !rpt_tready |=> rpt_tvalid && $stable(rpt_tdata))
  else assertion_failed("a_rpt_stable");

  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_tready && hdr_rsp_ready && pready)
  else assertion_failed("a_ready_outside_reset");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
    !s_tready && !hdr_rsp_ready && !pready && !llr_tvalid && !hdr_req_tvalid && !rpt_tvalid
    && !dbg_valid && !irq)
  else assertion_failed("a_quiet_in_reset");

  // The first cycle after a reset of any length accepts no transfer
  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |->
    !s_tready && !hdr_rsp_ready && !pready && !irq && !(llr_tvalid && llr_tready)
    && !(hdr_req_tvalid && hdr_req_tready) && !(rpt_tvalid && rpt_tready))
  else assertion_failed("a_quiet_after_reset");

  a_known_controls :
  assert property (@(posedge clk) rst_n |->
    !$isunknown({s_tready, llr_tvalid, hdr_req_tvalid, hdr_rsp_ready, rpt_tvalid, dbg_valid,
                 pready, irq}))
  else assertion_failed("a_known_controls");

  a_known_payload :
  assert property (@(posedge clk) rst_n |->
    !(llr_tvalid && $isunknown({llr_tdata, llr_tkeep, llr_tuser, llr_tlast}))
    && !(hdr_req_tvalid && $isunknown({hdr_req_tdata, hdr_req_tkeep, hdr_req_tlast, hdr_req_tuser}))
    && !(rpt_tvalid && $isunknown(rpt_tdata)) && !(dbg_valid && $isunknown(dbg_data))
    && !(psel && penable && $isunknown({prdata, pslverr})))
  else assertion_failed("a_known_payload");

endmodule
