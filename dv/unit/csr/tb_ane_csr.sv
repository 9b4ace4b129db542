// Testbench of the register block, driven by an APB host task
module tb_ane_csr;
  import ane_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20_000;
  localparam int unsigned N_COUNTERS = 13;
  localparam int unsigned N_STAT_COUNTERS = 11;
  localparam logic [11:0] CNT_FIRST = 12'h080;
  localparam logic [11:0] CNT_PPDU_OK = 12'h084;
  localparam logic [11:0] CNT_MIDAMBLE = 12'h0A8;
  localparam logic [11:0] CNT_TRACK_SKIP = 12'h0AC;
  localparam logic [11:0] CNT_TRACK_HOLD = 12'h0B0;
  localparam logic [11:0] ADDR_TRACK = 12'h03C;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  logic commit_req;
  logic commit_pending;
  logic commit_refused;
  carrier_t carrier_live;
  logic busy;
  logic armed;
  stat_ev_t stat;
  logic track_skip;
  logic track_hold;
  logic [APB_DW-1:0] held_cycles_r;
  logic irq;

  ane_csr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_instance_id   (4'hA),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_cfg           (cfg),
      .o_commit_req    (commit_req),
      .i_commit_pending(commit_pending),
      .i_commit_refused(commit_refused),
      .i_carrier_live  (carrier_live),
      .i_busy          (busy),
      .i_armed         (armed),
      .i_stat          (stat),
      .i_track_skip    (track_skip),
      .i_hold_toggle   (held_cycles_r[0]),
      .o_irq           (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int checks;
  int errors;
  int cycles;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_ane_csr: %s", what);
    end
  endtask

  // APB host: drives on the falling edge, so the slave samples stable
  // signals. The optional event is raised in the access cycle.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic err,
                     input stat_ev_t ev = '0, input logic [1:0] track_ev = '0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    stat = ev;
    {track_hold, track_skip} = track_ev;
    #0.1;
    check(pready, "PREADY low in an access phase");
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    stat = '0;
    {track_hold, track_skip} = 2'b00;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input logic [11:0] addr, input logic [31:0] expected, input string name);
    logic [31:0] value;
    logic err;
    apb(1'b0, addr, '0, 4'h0, value, err);
    check(!err, {name, " read answered PSLVERR"});
    check(value == expected, $sformatf("%s read %h, expected %h", name, value, expected));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strobe = 4'hF);
    logic [31:0] value;
    logic err;
    apb(1'b1, addr, data, strobe, value, err);
    check(!err, $sformatf("write to %h answered PSLVERR", addr));
  endtask

  task automatic pulse(input stat_ev_t ev);
    @(negedge clk);
    stat = ev;
    @(negedge clk);
    stat = '0;
  endtask

  // Update statistics: bit 0 skip, bit 1 hold, for the given number of
  // back-to-back cycles
  task automatic track_pulses(input logic [1:0] which, input int n);
    @(negedge clk);
    for (int k = 0; k < n; k++) begin
      {track_hold, track_skip} = which;
      @(negedge clk);
    end
    {track_hold, track_skip} = 2'b00;
  endtask

  // Held-cycle count of the symbol buffer's reader, which steps on each
  // cycle that the test marks with track_hold. The register block counts
  // each step of its lowest bit one cycle later.
  always @(posedge clk) begin
    if (!rst_n) held_cycles_r <= '0;
    else if (track_hold) held_cycles_r <= held_cycles_r + 1'b1;
  end

  // Commit model: pending from the request until the test releases it
  always @(posedge clk) begin
    if (!rst_n) commit_pending <= 1'b0;
    else if (commit_req) commit_pending <= 1'b1;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("tb_ane_csr: watchdog expired");
      $finish;
    end
  end

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] rw_mask;
    string name;
  } reg_t;

  initial begin
    reg_t regs[$];
    static logic [11:0] unmapped[5] = '{12'h048, 12'h07C, 12'h0B4, 12'h0FC, 12'hFFC};
    static logic [3:0] mu_writes[5] = '{4'd0, 4'd1, 4'd2, 4'd15, 4'd0};
    static logic [3:0] mu_reads[5] = '{4'd2, 4'd2, 4'd2, 4'd15, 4'd2};
    logic [31:0] value;
    logic [31:0] counts[N_COUNTERS];
    logic err;
    stat_ev_t ev;

    checks = 0;
    errors = 0;
    cycles = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    stat = '0;
    track_skip = 1'b0;
    track_hold = 1'b0;
    busy = 1'b1;
    armed = 1'b0;
    commit_refused = 1'b0;
    carrier_live = '0;
    carrier_live.bw = BW_160;
    carrier_live.ant_mask = 4'h5;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5;
    check(!pready && !irq, "PREADY or IRQ high in reset");
    @(posedge clk);
    rst_n <= 1'b1;

    // Reset values, one transfer in the first cycle after reset
    regs = '{
        '{12'h000, 32'h414E4558, 32'h0, "ID"},
        '{12'h004, 32'h00010005, 32'h0, "VERSION"},
        '{12'h008, 32'h0000000A, 32'h0, "INSTANCE"},
        '{12'h010, 32'h00000000, 32'h7, "CTRL"},
        '{12'h018, 32'h000000F0, 32'hF3, "CARRIER"},
        '{12'h01C, 32'h00000051, 32'h0, "CARRIER_LIVE"},
        '{12'h020, 32'h00008000, 32'hFFFF, "DET_THRESH"},
        '{12'h024, 32'h00000018, 32'hFF, "DET_PLATEAU"},
        '{12'h028, 32'h0000004D, 32'hFFF, "FT_WINDOW"},
        '{12'h02C, 32'd1440, 32'hFFFF, "HDR_TIMEOUT"},
        '{12'h030, 32'd3, 32'hF, "LOSS_SHIFT"},
        '{12'h034, 32'h00003333, 32'hFFFF, "SMOOTH_THRESH"},
        '{12'h038, 32'd4, 32'hF, "LLR_SHIFT"},
        '{ADDR_TRACK, 32'h40, 32'hF1, "TRACK"},
        '{12'h044, 32'h0, 32'h3F, "IRQ_ENABLE"}
    };
    foreach (regs[i]) rd(regs[i].addr, regs[i].value, regs[i].name);
    rd(12'h00C, 32'h1, "STATUS");
    for (int c = 0; c < N_COUNTERS; c++) rd(CNT_FIRST + 12'(4 * c), 32'h0, "counter");

    // RW and RO: all ones, then a byte at a time
    foreach (regs[i]) begin
      wr(regs[i].addr, 32'hFFFF_FFFF);
      rd(regs[i].addr, (regs[i].value & ~regs[i].rw_mask) | regs[i].rw_mask, regs[i].name);
      wr(regs[i].addr, 32'h0000_0000);
      rd(regs[i].addr, regs[i].addr == ADDR_TRACK ? 32'h20 : regs[i].value & ~regs[i].rw_mask,
         regs[i].name);
    end
    wr(12'h020, 32'h1234_5678, 4'b0001);
    rd(12'h020, 32'h0000_0078, "DET_THRESH byte 0");
    wr(12'h020, 32'hAAAA_BBCC, 4'b0010);
    rd(12'h020, 32'h0000_BB78, "DET_THRESH byte 1");
    wr(12'h02C, 32'h0000_FFFF, 4'b0000);
    rd(12'h02C, 32'h0000_0000, "HDR_TIMEOUT with no strobe");
    wr(12'h018, 32'h0000_0062);
    #0.5;
    check(cfg.carrier.bw == BW_320 && cfg.carrier.ant_mask == 4'h6, "CARRIER to cfg");
    wr(12'h010, 32'h5);
    #0.5;
    check(cfg.enable && !cfg.smooth_off && cfg.dbg_en, "CTRL to cfg");

    // TRACK: fields to cfg, the bits between them read zero, byte strobes
    check(cfg.track === track_cfg_t'{enable: 1'b0, mu: 4'd2}, "TRACK to cfg after writing zero");
    wr(ADDR_TRACK, 32'hFFFF_FF7B);
    rd(ADDR_TRACK, 32'h71, "TRACK after 0xFFFFFF7B");
    #0.5;
    check(cfg.track === track_cfg_t'{enable: 1'b1, mu: 4'd7}, "TRACK 0x71 to cfg");
    wr(ADDR_TRACK, 32'h0000_00F0, 4'b1110);
    rd(ADDR_TRACK, 32'h71, "TRACK with byte 0 not strobed");
    wr(ADDR_TRACK, 32'h0000_00F0, 4'b0001);
    rd(ADDR_TRACK, 32'hF0, "TRACK 0xF0");
    #0.5;
    check(cfg.track === track_cfg_t'{enable: 1'b0, mu: 4'd15}, "TRACK 0xF0 to cfg");
    wr(ADDR_TRACK, 32'h40);
    #0.5;
    check(cfg.track === track_cfg_t'{enable: 1'b0, mu: 4'd4}, "TRACK reset value to cfg");

    // TRACK.MU: 0 and 1 store the smallest stable exponent 2, 2 to 15 as written
    foreach (mu_writes[i]) begin
      wr(ADDR_TRACK, {24'h0, mu_writes[i], 4'h1});
      rd(ADDR_TRACK, {24'h0, mu_reads[i], 4'h1}, $sformatf("TRACK after writing MU %0d",
                                                           mu_writes[i]));
      #0.5;
      check(cfg.track === track_cfg_t'{enable: 1'b1, mu: mu_reads[i]},
            $sformatf("TRACK to cfg after writing MU %0d", mu_writes[i]));
    end
    wr(ADDR_TRACK, 32'h40);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      logic [11:0] addr;
      addr = unmapped[i];
      apb(1'b0, addr, '0, 4'h0, value, err);
      check(err && value == '0, $sformatf("read of unmapped %h", addr));
      apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, value, err);
      check(err, $sformatf("write of unmapped %h", addr));
    end

    // Commit: pulse, pending read back
    wr(12'h014, 32'h1);
    rd(12'h014, 32'h1, "COMMIT pending");
    rd(12'h00C, 32'h3, "STATUS with commit pending");
    @(posedge clk);
    commit_pending <= 1'b0;
    @(posedge clk);
    rd(12'h014, 32'h0, "COMMIT after the copy");

    // STATUS.ARMED alone, then with BUSY
    busy = 1'b0;
    rd(12'h00C, 32'h0, "STATUS idle");
    armed = 1'b1;
    rd(12'h00C, 32'h4, "STATUS.ARMED");
    busy = 1'b1;
    rd(12'h00C, 32'h5, "STATUS.ARMED with BUSY");
    armed = 1'b0;

    // Counters: events, wrap-free count, read in the increment cycle, write clear
    ev = '0;
    ev.detect = 1'b1;
    repeat (5) pulse(ev);
    rd(12'h080, 32'd5, "CNT_DETECT");
    apb(1'b0, 12'h080, '0, 4'h0, value, err, ev);
    check(value == 32'd5, "counter read in its increment cycle returns the old value");
    rd(12'h080, 32'd6, "CNT_DETECT after the read");
    apb(1'b1, 12'h080, 32'h0, 4'h0, value, err, ev);
    rd(12'h080, 32'd1, "CNT_DETECT cleared with an event in the same cycle");
    wr(12'h080, 32'hFFFF_FFFF);
    rd(12'h080, 32'd0, "CNT_DETECT cleared");
    begin
      stat_ev_t all;
      all = '1;
      pulse(all);
      pulse(all);
      for (int c = 0; c < N_STAT_COUNTERS; c++) begin
        rd(CNT_FIRST + 12'(4 * c), 32'd2, $sformatf("counter %0d", c));
      end
      rd(CNT_TRACK_SKIP, 32'd0, "CNT_TRACK_SKIP after every sequencer event");
      rd(CNT_TRACK_HOLD, 32'd0, "CNT_TRACK_HOLD after every sequencer event");
    end

    // IRQ: W1C, enable, registered output, set wins
    rd(12'h040, 32'h3F, "IRQ_STATUS after every event");
    check(!irq, "IRQ without enable");
    wr(12'h044, 32'h02);
    @(posedge clk);
    #0.5;
    check(irq, "IRQ with ABORT enabled");
    wr(12'h040, 32'h02);
    rd(12'h040, 32'h3D, "IRQ_STATUS after W1C");
    @(posedge clk);
    #0.5;
    check(!irq, "IRQ after clearing");
    ev = '0;
    ev.false_alarm = 1'b1;
    apb(1'b1, 12'h040, 32'h04, 4'hF, value, err, ev);
    rd(12'h040, 32'h3D, "IRQ_STATUS bit stays set when W1C meets its event");
    wr(12'h040, 32'h3F);
    rd(12'h040, 32'h0, "IRQ_STATUS cleared");

    // Midamble counter: counts its own pulse only, sets no interrupt bit,
    // and keeps an event that meets the clearing write
    for (int c = 0; c < N_STAT_COUNTERS - 1; c++) begin
      apb(1'b0, CNT_FIRST + 12'(4 * c), '0, 4'h0, counts[c], err);
    end
    ev = '0;
    ev.midamble = 1'b1;
    repeat (3) pulse(ev);
    rd(CNT_MIDAMBLE, 32'd5, "CNT_MIDAMBLE after three midambles");
    for (int c = 0; c < N_STAT_COUNTERS - 1; c++) begin
      rd(CNT_FIRST + 12'(4 * c), counts[c], $sformatf("counter %0d after midambles", c));
    end
    rd(12'h040, 32'h0, "IRQ_STATUS after midambles");
    apb(1'b0, CNT_MIDAMBLE, '0, 4'h0, value, err, ev);
    check(!err && value == 32'd5, "CNT_MIDAMBLE read in its increment cycle returns the old value");
    apb(1'b1, CNT_MIDAMBLE, 32'h0, 4'h0, value, err, ev);
    rd(CNT_MIDAMBLE, 32'd1, "CNT_MIDAMBLE cleared with a midamble in the same cycle");
    wr(CNT_MIDAMBLE, 32'h0);
    rd(CNT_MIDAMBLE, 32'd0, "CNT_MIDAMBLE cleared");
    ev = '0;
    ev.detect = 1'b1;
    pulse(ev);
    rd(CNT_MIDAMBLE, 32'd0, "CNT_MIDAMBLE after another event");

    // Update statistics: one count per cycle of each pulse, no other
    // counter and no interrupt bit moves, a read in the increment cycle
    // returns the old value, and a clearing write keeps the event of its
    // own cycle
    for (int c = 0; c < N_STAT_COUNTERS; c++) begin
      apb(1'b0, CNT_FIRST + 12'(4 * c), '0, 4'h0, counts[c], err);
    end
    track_pulses(2'b01, 7);
    rd(CNT_TRACK_SKIP, 32'd7, "CNT_TRACK_SKIP after seven skip cycles");
    rd(CNT_TRACK_HOLD, 32'd0, "CNT_TRACK_HOLD after skips only");
    track_pulses(2'b10, 5);
    rd(CNT_TRACK_HOLD, 32'd5, "CNT_TRACK_HOLD after five hold cycles");
    rd(CNT_TRACK_SKIP, 32'd7, "CNT_TRACK_SKIP after holds only");
    track_pulses(2'b11, 3);
    rd(CNT_TRACK_SKIP, 32'd10, "CNT_TRACK_SKIP after three cycles of both");
    rd(CNT_TRACK_HOLD, 32'd8, "CNT_TRACK_HOLD after three cycles of both");
    for (int c = 0; c < N_STAT_COUNTERS; c++) begin
      rd(CNT_FIRST + 12'(4 * c), counts[c], $sformatf("counter %0d after update pulses", c));
    end
    rd(12'h040, 32'h0, "IRQ_STATUS after update pulses");
    apb(1'b0, CNT_TRACK_SKIP, '0, 4'h0, value, err, '0, 2'b01);
    check(!err && value === 32'd10,
          "CNT_TRACK_SKIP read in its increment cycle returns the old value");
    rd(CNT_TRACK_SKIP, 32'd11, "CNT_TRACK_SKIP after the read");
    apb(1'b1, CNT_TRACK_SKIP, 32'hFFFF_FFFF, 4'hF, value, err, '0, 2'b11);
    check(!err, "write to CNT_TRACK_SKIP answered PSLVERR");
    rd(CNT_TRACK_SKIP, 32'd1, "CNT_TRACK_SKIP cleared with a skip in the same cycle");
    rd(CNT_TRACK_HOLD, 32'd9, "CNT_TRACK_HOLD counts while CNT_TRACK_SKIP is cleared");
    apb(1'b1, CNT_TRACK_HOLD, 32'h0, 4'h0, value, err, '0, 2'b00);
    rd(CNT_TRACK_HOLD, 32'd0, "CNT_TRACK_HOLD cleared by a write without strobes");
    wr(CNT_TRACK_SKIP, 32'h0);
    rd(CNT_TRACK_SKIP, 32'd0, "CNT_TRACK_SKIP cleared");

    // 32-bit wrap, from a value loaded into the counter register
    @(negedge clk);
    u_dut.cnt_r[11] = 32'hFFFF_FFFE;
    u_dut.cnt_r[12] = 32'hFFFF_FFFF;
    track_pulses(2'b11, 2);
    rd(CNT_TRACK_SKIP, 32'd0, "CNT_TRACK_SKIP wraps to zero");
    rd(CNT_TRACK_HOLD, 32'd1, "CNT_TRACK_HOLD wraps past zero");
    wr(CNT_TRACK_SKIP, 32'h0);
    wr(CNT_TRACK_HOLD, 32'h0);

    // Refused commit: STATUS bit 3 shows the sequencer's level and ignores
    // writes, the pulse sets IRQ_STATUS bit 5 a cycle later and o_irq a
    // cycle after that
    commit_refused = 1'b1;
    rd(12'h00C, 32'h9, "STATUS with the last commit refused");
    wr(12'h00C, 32'hFFFF_FFFF);
    rd(12'h00C, 32'h9, "STATUS.COMMIT_REFUSED after a write to STATUS");
    wr(12'h044, 32'h20);
    ev = '0;
    ev.commit_refused = 1'b1;
    @(negedge clk);
    stat = ev;
    check(u_dut.irq_status_r == 6'h00 && !irq, "IRQ_STATUS.COMMIT_REFUSED set in the pulse cycle");
    @(posedge clk);
    #0.5;
    check(u_dut.irq_status_r == 6'h20 && !irq,
          "IRQ_STATUS.COMMIT_REFUSED one cycle after the pulse");
    @(negedge clk);
    stat = '0;
    @(posedge clk);
    #0.5;
    check(irq, "IRQ one cycle after IRQ_STATUS.COMMIT_REFUSED");
    rd(12'h040, 32'h20, "IRQ_STATUS after a refused commit");
    apb(1'b1, 12'h040, 32'h20, 4'hF, value, err, ev);
    rd(12'h040, 32'h20, "COMMIT_REFUSED stays set when W1C meets its event");
    wr(12'h040, 32'h20);
    rd(12'h040, 32'h0, "COMMIT_REFUSED cleared by W1C");
    @(posedge clk);
    #0.5;
    check(!irq, "IRQ after clearing COMMIT_REFUSED");
    rd(12'h00C, 32'h9, "STATUS.COMMIT_REFUSED kept after W1C of the interrupt bit");
    commit_refused = 1'b0;
    rd(12'h00C, 32'h1, "STATUS after a good commit");

    // Reset in the middle of traffic, then a transfer in the first cycle
    wr(ADDR_TRACK, 32'h31);
    track_pulses(2'b11, 2);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    rd(12'h02C, 32'd1440, "HDR_TIMEOUT after reset");
    rd(12'h084, 32'd0, "CNT_PPDU_OK after reset");
    rd(ADDR_TRACK, 32'h40, "TRACK after reset");
    rd(CNT_TRACK_SKIP, 32'd0, "CNT_TRACK_SKIP after reset");
    rd(CNT_TRACK_HOLD, 32'd0, "CNT_TRACK_HOLD after reset");

    // One-cycle resets with PPDU_DONE pending and enabled, with the first of
    // four update pulses on the reset edge. The reset is released on the
    // reset edge, then held low from one falling edge to the next.
    for (int release_on_edge = 1; release_on_edge >= 0; release_on_edge--) begin
      wr(12'h044, 32'h01);
      ev = '0;
      ev.ppdu_ok = 1'b1;
      pulse(ev);
      @(posedge clk);
      #0.5;
      check(irq, "IRQ with PPDU_DONE pending and enabled");
      fork
        track_pulses(2'b11, 4);
        begin
          @(posedge clk);
          if (release_on_edge != 0) begin
            rst_n <= 1'b0;
            @(posedge clk);
            rst_n <= 1'b1;
          end else begin
            @(negedge clk);
            rst_n = 1'b0;
            @(negedge clk);
            rst_n = 1'b1;
          end
        end
      join
      check(!irq, "IRQ after a one-cycle reset");
      rd(12'h040, 32'h0, "IRQ_STATUS after a one-cycle reset");
      rd(12'h044, 32'h0, "IRQ_ENABLE after a one-cycle reset");
      rd(CNT_PPDU_OK, 32'd0, "CNT_PPDU_OK after a one-cycle reset");
      rd(CNT_TRACK_SKIP, 32'd3, "CNT_TRACK_SKIP counts the pulses after a one-cycle reset");
      @(posedge clk);
      #0.5;
      check(!irq, "IRQ stays low after a one-cycle reset");
    end

    if (checks == 0) $error("tb_ane_csr: no checks ran");
    if (errors == 0) $display("PASS tb_ane_csr: %0d checks", checks);
    else $display("FAIL tb_ane_csr: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
