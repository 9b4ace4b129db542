// Formal harness of the symbol buffer's channel update rules at 512 points:
// free refresh pointer, busy flag, pause, flags and context, with the update
// settings and midamble periods fixed for the run.
module ane_symbuf_hold_formal
  import ane_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input fft_out_t           i_fft,
    input ctx_table_t         i_ctx,
    input icfo_t              i_icfo,
    input wflag_t             i_wflag,
    input logic               i_pause,
    input track_cfg_t   [1:0] i_track,
    input refresh_ptr_t       i_wptr,
    input logic               i_refresh_busy
);

  localparam logic [1:0] B_FULL = 2'd2;
  localparam logic READ_RUN = 1'b1;

  typedef logic signed [TONE_W-1:0] tone_t;

  carrier_t carrier;
  logic [1:0] bank_release;
  train_t train;
  ytone_t ytone;
  logic [APB_DW-1:0] hold_cycles;

  assign carrier.bw = BW_80;
  assign carrier.ant_mask = '1;

  ane_symbuf u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_carrier     (carrier),
      .i_fft         (i_fft),
      .o_bank_release(bank_release),
      .i_ctx         (i_ctx),
      .i_icfo        (i_icfo),
      .i_wflag       (i_wflag),
      .i_pause       (i_pause),
      .i_track       (i_track),
      .i_wptr        (i_wptr),
      .i_refresh_busy(i_refresh_busy),
      .o_train       (train),
      .o_ytone       (ytone),
      .o_hold_cycles (hold_cycles)
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // The update settings are latched per PPDU and the header's midamble
  // period is fixed per PPDU, so both stay put here. The writer never
  // reaches a bank that holds a whole symbol, which the credit rule gives.
  logic [1:0] track_on;
  mid_period_e period[2];

  assign track_on[0] = i_track[0].enable;
  assign track_on[1] = i_track[1].enable;
  assign period[0]   = i_ctx[0].hdr.mid_period;
  assign period[1]   = i_ctx[1].hdr.mid_period;

  logic [1:0] track_on_r;
  mid_period_e period_r[2];

  always_ff @(posedge i_clk) begin
    track_on_r <= track_on;
    period_r   <= period;
  end

  always_comb begin
    if (started_r) begin
      assume (track_on == track_on_r);
      assume (period[0] == period_r[0] && period[1] == period_r[1]);
    end
    if (i_rst_n && i_fft.valid) begin
      assume (2'(u_dut.bank_state_r[u_dut.wr_bank_r]) != B_FULL);
    end
  end

  //--------------------------------------------------------------------------
  // Rules of the unit page, written out independently
  //--------------------------------------------------------------------------
  // No hold for DATA 0 or for the first data symbol after a midamble
  function automatic logic hold_due(input tag_t tag, input logic [1:0] on,
                                    input mid_period_e mid_period);
    logic after_mid;
    case (mid_period)
      MID_16:  after_mid = tag.dsym % 16 == 0;
      MID_32:  after_mid = tag.dsym % 32 == 0;
      MID_64:  after_mid = tag.dsym % 64 == 0;
      default: after_mid = 1'b0;
    endcase
    return tag.kind == KIND_DATA && on[tag.ppdu[0]] && tag.dsym != '0 && !after_mid;
  endfunction

  // The pointer has passed tone k of data symbol s of the PPDU
  function automatic logic passed(input refresh_ptr_t wptr, input logic [PPDU_W-1:0] ppdu,
                                  input logic [DSYM_W-1:0] s, input tone_t k);
    return wptr.valid && wptr.ppdu == ppdu && (wptr.dsym > s || (wptr.dsym == s && wptr.tone >= k));
  endfunction

  // Slot parity from reset, and the pointer as it stood in the cycle before
  // each issue, which is three cycles before the tone leaves
  logic parity_r;
  logic [1:0] parity_d_r;
  refresh_ptr_t wptr_d_r[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
    end else begin
      parity_r <= !parity_r;
    end
    parity_d_r <= {parity_d_r[0], parity_r};
    wptr_d_r   <= '{i_wptr, wptr_d_r[0], wptr_d_r[1]};
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------
  tag_t rd_tag;

  assign rd_tag = u_dut.bank_tag_r[u_dut.rd_bank_r];

  logic check;
  logic [2:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= {settled_r[1:0], 1'b1};
    end
  end

  assign check = i_rst_n && settled_r[2];

  // Tone k of symbol s + 1 leaves only after the pointer had passed tone k of
  // symbol s in the cycle before its issue, and every tone of an update-on
  // DATA read was issued in a cycle of its own parity
  always_comb begin
    if (check && ytone.valid) begin
      if (hold_due(ytone.tag, track_on, period[ytone.tag.ppdu[0]])) begin
        assert (passed(wptr_d_r[2], ytone.tag.ppdu, ytone.tag.dsym - 1'b1, ytone.tone));
      end
      if (ytone.tag.kind == KIND_DATA && track_on[ytone.tag.ppdu[0]]) begin
        assert (parity_d_r[1] == ytone.tone[0]);
      end
    end
  end

  // A training read starts only in a cycle with no refresh in flight
  logic  waiting_r;
  logic  busy_r;
  kind_e kind_r;

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n && u_dut.read_state_r != READ_RUN;
    busy_r <= i_refresh_busy;
    kind_r <= rd_tag.kind;
  end

  always_comb begin
    if (check && waiting_r && u_dut.read_state_r == READ_RUN && kind_r != KIND_HDR
        && kind_r != KIND_DATA) begin
      assert (!busy_r);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants that make the proof inductive
  //--------------------------------------------------------------------------
  always_comb begin
    if (i_rst_n && started_r) begin
      assert (u_dut.cycle_odd_r == parity_r);
      if (u_dut.read_state_r == READ_RUN) begin
        assert (2'(u_dut.bank_state_r[u_dut.rd_bank_r]) == B_FULL);
        assert (u_dut.track_on_r == (rd_tag.kind == KIND_DATA && track_on[rd_tag.ppdu[0]]));
        assert (u_dut.hold_on_r == hold_due(rd_tag, track_on, period[rd_tag.ppdu[0]]));
        assert (!u_dut.hold_on_r || u_dut.hold_dsym_r == rd_tag.dsym - 1'b1);
      end
    end
  end

endmodule
