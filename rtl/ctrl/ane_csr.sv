// APB4 register block of the receiver. Every access completes in its access
// phase with no wait states, reads come straight from the register mux, and
// writes land at the end of the access phase. Event pulses from the sequencer
// and the channel update feed the counters and the interrupt status bits, and
// a write in the same cycle as an event never loses the event. The symbol
// buffer's held-cycle count comes in as its lowest bit, and each change of
// that bit counts one held cycle.
module ane_csr
  import ane_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [INSTANCE_W-1:0] i_instance_id,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic     [    APB_AW-1:0] i_paddr,
    input  logic     [    APB_DW-1:0] i_pwdata,
    input  logic     [           3:0] i_pstrb,
    input  logic     [           2:0] i_pprot,
    output logic     [    APB_DW-1:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output cfg_t                      o_cfg,
    output logic                      o_commit_req,
    input  logic                      i_commit_pending,
    input  logic                      i_commit_refused,
    input  carrier_t                  i_carrier_live,
    input  logic                      i_busy,
    input  logic                      i_armed,
    input  stat_ev_t                  i_stat,
    input  logic                      i_track_skip,
    input  logic                      i_hold_toggle,
    output logic                      o_irq
);

  // Field widths
  localparam int unsigned CTRL_W = 3;
  localparam int unsigned CARRIER_W = 8;
  localparam int unsigned BW_W = $bits(bw_e);
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned N_BYTES = APB_DW / BYTE_W;

  // Reset values owned by the sync and estimator unit pages
  localparam logic [DET_THRESH_W-1:0] DET_THRESH_RESET = 16'h8000;
  localparam logic [DET_PLATEAU_W-1:0] DET_PLATEAU_RESET = 8'd24;
  localparam logic [FT_WINDOW_W-1:0] FT_WINDOW_RESET = 12'd77;
  localparam logic [SMOOTH_THRESH_W-1:0] SMOOTH_THRESH_RESET = 16'h3333;

  localparam logic [HDR_TIMEOUT_W-1:0] HDR_TIMEOUT_RESET = 16'd1440;
  localparam logic [LOSS_SHIFT_W-1:0] LOSS_SHIFT_RESET = 4'd3;
  localparam logic [LLR_SHIFT_W-1:0] LLR_SHIFT_RESET = 4'd4;
  localparam track_cfg_t TRACK_RESET = '{enable: 1'b0, mu: TRACK_MU_W'(4)};

  // A step of 2^-1 or more lets the channel update diverge on four
  // unit-power streams, so a write below this exponent stores it instead.
  localparam logic [TRACK_MU_W-1:0] TRACK_MU_MIN = TRACK_MU_W'(2);

  localparam int unsigned WORD_AW = APB_AW - 2;
  localparam int unsigned N_CNT = 13;
  localparam int unsigned CNT_INDEX_W = $clog2(N_CNT);
  localparam int unsigned N_IRQ = 6;

  // Word addresses
  localparam logic [WORD_AW-1:0] ADDR_ID = WORD_AW'('h000 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_VERSION = WORD_AW'('h004 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_INSTANCE = WORD_AW'('h008 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_STATUS = WORD_AW'('h00C >> 2);
  localparam logic [WORD_AW-1:0] ADDR_CTRL = WORD_AW'('h010 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_COMMIT = WORD_AW'('h014 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_CARRIER = WORD_AW'('h018 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_CARRIER_LIVE = WORD_AW'('h01C >> 2);
  localparam logic [WORD_AW-1:0] ADDR_DET_THRESH = WORD_AW'('h020 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_DET_PLATEAU = WORD_AW'('h024 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_FT_WINDOW = WORD_AW'('h028 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_HDR_TIMEOUT = WORD_AW'('h02C >> 2);
  localparam logic [WORD_AW-1:0] ADDR_LOSS_SHIFT = WORD_AW'('h030 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_SMOOTH_THRESH = WORD_AW'('h034 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_LLR_SHIFT = WORD_AW'('h038 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_TRACK = WORD_AW'('h03C >> 2);
  localparam logic [WORD_AW-1:0] ADDR_IRQ_STATUS = WORD_AW'('h040 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_IRQ_ENABLE = WORD_AW'('h044 >> 2);
  localparam logic [WORD_AW-1:0] ADDR_CNT_FIRST = WORD_AW'('h080 >> 2);

  // Counter slots, in address order
  localparam int unsigned CNT_DETECT = 0;
  localparam int unsigned CNT_PPDU_OK = 1;
  localparam int unsigned CNT_FALSE_ALARM = 2;
  localparam int unsigned CNT_HDR_CRC = 3;
  localparam int unsigned CNT_HDR_RANGE = 4;
  localparam int unsigned CNT_HDR_TIMEOUT = 5;
  localparam int unsigned CNT_OVERFLOW = 6;
  localparam int unsigned CNT_SIG_LOSS = 7;
  localparam int unsigned CNT_RPT_DROP = 8;
  localparam int unsigned CNT_HDR_STALE = 9;
  localparam int unsigned CNT_MIDAMBLE = 10;
  localparam int unsigned CNT_TRACK_SKIP = 11;
  localparam int unsigned CNT_TRACK_HOLD = 12;

  // Interrupt bits
  localparam int unsigned IRQ_PPDU_DONE = 0;
  localparam int unsigned IRQ_ABORT = 1;
  localparam int unsigned IRQ_FALSE_ALARM = 2;
  localparam int unsigned IRQ_RPT_DROP = 3;
  localparam int unsigned IRQ_OVERFLOW = 4;
  localparam int unsigned IRQ_COMMIT_REFUSED = 5;

  // Field positions
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_ARMED = 2;
  localparam int unsigned STATUS_COMMIT_REFUSED = 3;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SMOOTH_OFF = 1;
  localparam int unsigned CTRL_DBG_EN = 2;
  localparam int unsigned CARRIER_BW_LSB = 0;
  localparam int unsigned CARRIER_MASK_LSB = 4;
  localparam int unsigned TRACK_ENABLE = 0;
  localparam int unsigned TRACK_MU_LSB = 4;

  // All antennas on at 80 MHz, and the two bits between the fields read as zero
  localparam logic [CARRIER_W-1:0] CARRIER_RESET = CARRIER_W'({N_ANT{1'b1}}) << CARRIER_MASK_LSB;
  localparam logic [CARRIER_W-1:0] CARRIER_WRITE_MASK =
      (CARRIER_W'({N_ANT{1'b1}}) << CARRIER_MASK_LSB) | CARRIER_W'({BW_W{1'b1}});

  logic [WORD_AW-1:0] word_addr;
  logic access;
  logic wr_en;
  logic mapped;
  logic is_counter;
  logic [CNT_INDEX_W-1:0] cnt_index;
  logic [APB_DW-1:0] byte_mask;
  logic [APB_DW-1:0] wr_bits;
  logic [APB_DW-1:0] read_data;
  logic [APB_DW-1:0] cnt_read;
  logic [APB_DW-1:0] wr_value;
  logic [APB_DW-1:0] status;

  logic [CTRL_W-1:0] ctrl_r;
  logic [CTRL_W-1:0] ctrl_nxt;
  logic [CARRIER_W-1:0] carrier_r;
  logic [CARRIER_W-1:0] carrier_nxt;
  logic [CARRIER_W-1:0] carrier_live;
  logic [DET_THRESH_W-1:0] det_thresh_r;
  logic [DET_PLATEAU_W-1:0] det_plateau_r;
  logic [FT_WINDOW_W-1:0] ft_window_r;
  logic [HDR_TIMEOUT_W-1:0] hdr_timeout_r;
  logic [LOSS_SHIFT_W-1:0] loss_shift_r;
  logic [SMOOTH_THRESH_W-1:0] smooth_thresh_r;
  logic [LLR_SHIFT_W-1:0] llr_shift_r;
  track_cfg_t track_r;
  logic [APB_DW-1:0] track_read;
  logic [TRACK_MU_W-1:0] track_mu_written;
  logic [TRACK_MU_W-1:0] track_mu_nxt;
  logic [N_IRQ-1:0] irq_status_r;
  logic [N_IRQ-1:0] irq_status_nxt;
  logic [N_IRQ-1:0] irq_enable_r;
  logic [N_IRQ-1:0] irq_event;
  logic irq_r;
  logic commit_req_r;
  logic pready_r;
  logic hold_toggle_r;
  logic track_hold;
  logic [N_CNT-1:0] cnt_event;
  logic [APB_DW-1:0] cnt_r[N_CNT];

  // Transfer decode
  assign word_addr = i_paddr[APB_AW-1:2];
  assign access = i_psel && i_penable && pready_r;
  assign wr_en = access && i_pwrite;
  assign is_counter = (word_addr >= ADDR_CNT_FIRST) && (word_addr < ADDR_CNT_FIRST + WORD_AW'(N_CNT));
  assign cnt_index = CNT_INDEX_W'(word_addr - ADDR_CNT_FIRST);

  always_comb begin
    case (word_addr)
      ADDR_ID, ADDR_VERSION, ADDR_INSTANCE, ADDR_STATUS, ADDR_CTRL, ADDR_COMMIT, ADDR_CARRIER,
      ADDR_CARRIER_LIVE, ADDR_DET_THRESH, ADDR_DET_PLATEAU, ADDR_FT_WINDOW, ADDR_HDR_TIMEOUT,
      ADDR_LOSS_SHIFT, ADDR_SMOOTH_THRESH, ADDR_LLR_SHIFT, ADDR_TRACK, ADDR_IRQ_STATUS,
      ADDR_IRQ_ENABLE:
      mapped = 1'b1;
      default: mapped = is_counter;
    endcase
  end

  for (genvar b = 0; b < N_BYTES; b++) begin : g_strobe
    assign byte_mask[BYTE_W*b+:BYTE_W] = {BYTE_W{i_pstrb[b]}};
  end

  assign wr_bits = i_pwdata & byte_mask;

  function automatic logic [APB_DW-1:0] merge(input logic [APB_DW-1:0] old_value,
                                              input logic [APB_DW-1:0] new_bits,
                                              input logic [APB_DW-1:0] mask);
    return (old_value & ~mask) | new_bits;
  endfunction

  // Read mux
  always_comb begin
    status = '0;
    status[STATUS_BUSY] = i_busy;
    status[STATUS_COMMIT_PENDING] = i_commit_pending;
    status[STATUS_ARMED] = i_armed;
    status[STATUS_COMMIT_REFUSED] = i_commit_refused;
  end

  assign carrier_live = {i_carrier_live.ant_mask, (CARRIER_MASK_LSB - BW_W)'(0), i_carrier_live.bw};

  always_comb begin
    track_read = '0;
    track_read[TRACK_ENABLE] = track_r.enable;
    track_read[TRACK_MU_LSB+:TRACK_MU_W] = track_r.mu;
  end

  always_comb begin
    cnt_read = '0;
    for (int unsigned c = 0; c < N_CNT; c++) begin
      if (cnt_index == CNT_INDEX_W'(c)) begin
        cnt_read = cnt_r[c];
      end
    end
  end

  always_comb begin
    read_data = '0;
    case (word_addr)
      ADDR_ID: read_data = ANE_ID;
      ADDR_VERSION: read_data = ANE_VERSION;
      ADDR_INSTANCE: read_data = APB_DW'(i_instance_id);
      ADDR_STATUS: read_data = status;
      ADDR_CTRL: read_data = APB_DW'(ctrl_r);
      ADDR_COMMIT: read_data = APB_DW'(i_commit_pending);
      ADDR_CARRIER: read_data = APB_DW'(carrier_r);
      ADDR_CARRIER_LIVE: read_data = APB_DW'(carrier_live);
      ADDR_DET_THRESH: read_data = APB_DW'(det_thresh_r);
      ADDR_DET_PLATEAU: read_data = APB_DW'(det_plateau_r);
      ADDR_FT_WINDOW: read_data = APB_DW'(ft_window_r);
      ADDR_HDR_TIMEOUT: read_data = APB_DW'(hdr_timeout_r);
      ADDR_LOSS_SHIFT: read_data = APB_DW'(loss_shift_r);
      ADDR_SMOOTH_THRESH: read_data = APB_DW'(smooth_thresh_r);
      ADDR_LLR_SHIFT: read_data = APB_DW'(llr_shift_r);
      ADDR_TRACK: read_data = track_read;
      ADDR_IRQ_STATUS: read_data = APB_DW'(irq_status_r);
      ADDR_IRQ_ENABLE: read_data = APB_DW'(irq_enable_r);
      default: begin
        if (is_counter) begin
          read_data = cnt_read;
        end
      end
    endcase
  end

  // PREADY comes from a flop so that no path runs from the reset pin to the
  // port. It falls one cycle into reset and rises one cycle after it, so an
  // access phase in the first cycle after reset waits one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  assign o_pready = pready_r;
  assign o_pslverr = access && !mapped;
  assign o_prdata = (access && !i_pwrite) ? read_data : '0;

  // Control and settings
  // The read mux holds the addressed register, so a write merges into it.
  assign wr_value = merge(read_data, wr_bits, byte_mask);
  assign ctrl_nxt = (wr_en && word_addr == ADDR_CTRL) ? CTRL_W'(wr_value) : ctrl_r;
  assign carrier_nxt = (wr_en && word_addr == ADDR_CARRIER) ? CARRIER_W'(wr_value & APB_DW'(CARRIER_WRITE_MASK))
      : carrier_r;
  assign track_mu_written = wr_value[TRACK_MU_LSB+:TRACK_MU_W];
  assign track_mu_nxt = (track_mu_written < TRACK_MU_MIN) ? TRACK_MU_MIN : track_mu_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      carrier_r <= CARRIER_RESET;
      det_thresh_r <= DET_THRESH_RESET;
      det_plateau_r <= DET_PLATEAU_RESET;
      ft_window_r <= FT_WINDOW_RESET;
      hdr_timeout_r <= HDR_TIMEOUT_RESET;
      loss_shift_r <= LOSS_SHIFT_RESET;
      smooth_thresh_r <= SMOOTH_THRESH_RESET;
      llr_shift_r <= LLR_SHIFT_RESET;
      track_r <= TRACK_RESET;
      irq_enable_r <= '0;
    end else begin
      ctrl_r <= ctrl_nxt;
      carrier_r <= carrier_nxt;
      if (wr_en) begin
        case (word_addr)
          ADDR_DET_THRESH: det_thresh_r <= DET_THRESH_W'(wr_value);
          ADDR_DET_PLATEAU: det_plateau_r <= DET_PLATEAU_W'(wr_value);
          ADDR_FT_WINDOW: ft_window_r <= FT_WINDOW_W'(wr_value);
          ADDR_HDR_TIMEOUT: hdr_timeout_r <= HDR_TIMEOUT_W'(wr_value);
          ADDR_LOSS_SHIFT: loss_shift_r <= LOSS_SHIFT_W'(wr_value);
          ADDR_SMOOTH_THRESH: smooth_thresh_r <= SMOOTH_THRESH_W'(wr_value);
          ADDR_LLR_SHIFT: llr_shift_r <= LLR_SHIFT_W'(wr_value);
          ADDR_TRACK: begin
            track_r.enable <= wr_value[TRACK_ENABLE];
            track_r.mu <= track_mu_nxt;
          end
          ADDR_IRQ_ENABLE: irq_enable_r <= N_IRQ'(wr_value);
          default: ;
        endcase
      end
    end
  end

  // Commit request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_req_r <= 1'b0;
    end else begin
      commit_req_r <= wr_en && (word_addr == ADDR_COMMIT) && wr_bits[0];
    end
  end

  assign o_commit_req = commit_req_r;

  always_comb begin
    o_cfg = '0;
    o_cfg.enable = ctrl_r[CTRL_ENABLE];
    o_cfg.smooth_off = ctrl_r[CTRL_SMOOTH_OFF];
    o_cfg.dbg_en = ctrl_r[CTRL_DBG_EN];
    o_cfg.carrier.bw = bw_e'(carrier_r[CARRIER_BW_LSB+:BW_W]);
    o_cfg.carrier.ant_mask = carrier_r[CARRIER_MASK_LSB+:N_ANT];
    o_cfg.det_thresh = det_thresh_r;
    o_cfg.det_plateau = det_plateau_r;
    o_cfg.ft_window = ft_window_r;
    o_cfg.hdr_timeout = hdr_timeout_r;
    o_cfg.loss_shift = loss_shift_r;
    o_cfg.smooth_thresh = smooth_thresh_r;
    o_cfg.llr_shift = llr_shift_r;
    o_cfg.track = track_r;
  end

  // Hold statistic: one pulse per step of the held-cycle count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_toggle_r <= 1'b0;
    end else begin
      hold_toggle_r <= i_hold_toggle;
    end
  end

  assign track_hold = i_hold_toggle ^ hold_toggle_r;

  // Event counters
  assign cnt_event[CNT_DETECT] = i_stat.detect;
  assign cnt_event[CNT_PPDU_OK] = i_stat.ppdu_ok;
  assign cnt_event[CNT_FALSE_ALARM] = i_stat.false_alarm;
  assign cnt_event[CNT_HDR_CRC] = i_stat.hdr_crc;
  assign cnt_event[CNT_HDR_RANGE] = i_stat.hdr_range;
  assign cnt_event[CNT_HDR_TIMEOUT] = i_stat.hdr_timeout;
  assign cnt_event[CNT_OVERFLOW] = i_stat.overflow;
  assign cnt_event[CNT_SIG_LOSS] = i_stat.sig_loss;
  assign cnt_event[CNT_RPT_DROP] = i_stat.rpt_drop;
  assign cnt_event[CNT_HDR_STALE] = i_stat.hdr_stale;
  assign cnt_event[CNT_MIDAMBLE] = i_stat.midamble;
  assign cnt_event[CNT_TRACK_SKIP] = i_track_skip;
  assign cnt_event[CNT_TRACK_HOLD] = track_hold;

  // A write clears the counter whatever the strobes, and an event in the
  // same cycle is still counted.
  for (genvar c = 0; c < N_CNT; c++) begin : g_cnt
    localparam logic [CNT_INDEX_W-1:0] INDEX = CNT_INDEX_W'(unsigned'(c));

    logic clear;

    assign clear = wr_en && is_counter && (cnt_index == INDEX);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_r[c] <= '0;
      end else if (clear) begin
        cnt_r[c] <= APB_DW'(cnt_event[c]);
      end else if (cnt_event[c]) begin
        cnt_r[c] <= cnt_r[c] + 1'b1;
      end
    end
  end

  // Interrupt status, set wins over a write of 1
  assign irq_event[IRQ_PPDU_DONE] = i_stat.ppdu_ok;
  assign irq_event[IRQ_ABORT] = i_stat.hdr_crc || i_stat.hdr_range || i_stat.hdr_timeout
      || i_stat.overflow || i_stat.sig_loss;
  assign irq_event[IRQ_FALSE_ALARM] = i_stat.false_alarm;
  assign irq_event[IRQ_RPT_DROP] = i_stat.rpt_drop;
  assign irq_event[IRQ_OVERFLOW] = i_stat.overflow;
  assign irq_event[IRQ_COMMIT_REFUSED] = i_stat.commit_refused;

  always_comb begin
    irq_status_nxt = irq_status_r;
    if (wr_en && word_addr == ADDR_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~N_IRQ'(wr_bits);
    end
    irq_status_nxt = irq_status_nxt | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  wire unused_pprot;

  assign unused_pprot = ^i_pprot;

  // Assertions
`ifndef SYNTHESIS
  logic apb_setup;
  logic [APB_AW+APB_DW:0] apb_request;

  assign apb_setup   = i_psel && !i_penable;
  assign apb_request = {i_paddr, i_pwrite, i_pwrite ? i_pwdata : '0};

  logic irq_level;

  assign irq_level = |(irq_status_r & irq_enable_r);

  // The disable condition reads current values, so it cannot stop a check
  // on the edge that releases a one-cycle reset. Checks that compare two
  // cycles therefore also need the reset high on the earlier edge, which
  // is i_rst_n itself for one that starts there and this flop for one that
  // looks back.
  logic sva_past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_past_valid_r <= 1'b0;
    end else begin
      sva_past_valid_r <= 1'b1;
    end
  end

  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && apb_setup |=> (i_psel && i_penable))
  else $error("ane_csr: setup phase not followed by access phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && apb_setup |=> ($stable(
      apb_request
  )))
  else $error("ane_csr: address or data changed between setup and access");

  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_commit_req |=> !o_commit_req)
  else $error("ane_csr: commit request longer than a cycle");

  a_track_mu_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r.mu >= TRACK_MU_MIN)
  else $error("ane_csr: TRACK.MU below its minimum");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_past_valid_r |-> (o_irq == $past(
      irq_level
  )))
  else $error("ane_csr: interrupt does not follow status and enable");
`endif

endmodule
