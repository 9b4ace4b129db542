// Refresh loop bookkeeping between the updater, the H store, the MMSE lanes
// and the reader. A refresh record that changes H goes to the H store and,
// as a record of pass PASS_REFRESH, to the lanes in the same cycle, or one
// cycle later where the lane's latency is odd.
// The reader's pointer is the updater's pointer delayed until the weight
// write of its tone has landed, and busy covers every tone from the reader's
// output to its weight write.
module ane_refresh_loop
  import ane_pkg::*;
  import ane_mmse_pkg::*;
  import ane_track_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Only the drop check of a DATA tone, and the fields of a record that
    // the lanes and the H store take, are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_table_t   i_ctx,
    input  track_table_t i_track,
    input  ytone_t       i_ytone,
    input  href_t        i_href,
    /* verilator lint_on UNUSEDSIGNAL */
    input  refresh_ptr_t i_wptr,
    input  logic         i_upd_busy,
    output hrec_t        o_hwrite,
    output hrec_t        o_refresh,
    output refresh_ptr_t o_wptr,
    output logic         o_busy
);

  localparam int unsigned FLIGHT_W = $clog2(TRACK_Y_DELAY + 1);
  localparam int unsigned LANE_W = $clog2(TRACK_WR_LAT + 1);

  // Write-back into the H store
  always_comb begin
    o_hwrite.valid = i_href.valid && !i_href.skip;
    o_hwrite.pass = PASS_REFRESH;
    o_hwrite.first = 1'b0;
    o_hwrite.last = 1'b0;
    o_hwrite.ppdu = i_href.ppdu;
    o_hwrite.n_ss_m1 = i_href.n_ss_m1;
    o_hwrite.tone = i_href.tone;
    o_hwrite.h = i_href.h;
    o_hwrite.sigma2 = i_href.sigma2;
  end

  // Record into the lanes. A register in front of the lanes is added only
  // when the lane's own latency would make the loop from a weight read to
  // its refresh write even.
  if (TRACK_LANE_REG == 1) begin : g_lane_reg
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_refresh.valid <= 1'b0;
      end else begin
        o_refresh.valid <= o_hwrite.valid;
      end
    end

    always_ff @(posedge i_clk) begin
      o_refresh.pass <= o_hwrite.pass;
      o_refresh.first <= o_hwrite.first;
      o_refresh.last <= o_hwrite.last;
      o_refresh.ppdu <= o_hwrite.ppdu;
      o_refresh.n_ss_m1 <= o_hwrite.n_ss_m1;
      o_refresh.tone <= o_hwrite.tone;
      o_refresh.h <= o_hwrite.h;
      o_refresh.sigma2 <= o_hwrite.sigma2;
    end
  end else begin : g_lane_direct
    assign o_refresh = o_hwrite;
  end

  // Tones between the reader's output and the updater's input
  // Only the drop check fields of the entry are used
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_tone;
  logic [FLIGHT_W-1:0] flight_r;

  always_comb begin
    ctx = i_ctx[i_ytone.tag.ppdu[0]];
    update_tone = i_ytone.valid && i_ytone.tag.kind == KIND_DATA && ctx.valid
      && ctx.ppdu == i_ytone.tag.ppdu && i_track[i_ytone.tag.ppdu[0]].enable;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else if (update_tone) begin
      flight_r <= FLIGHT_W'(TRACK_Y_DELAY);
    end else if (flight_r != '0) begin
      flight_r <= flight_r - 1'b1;
    end
  end

  // Records between the updater's output and their weight write
  logic [LANE_W-1:0] lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
    end else if (i_href.valid) begin
      lane_r <= LANE_W'(TRACK_WR_LAT);
    end else if (lane_r != '0) begin
      lane_r <= lane_r - 1'b1;
    end
  end

  assign o_busy = flight_r != '0 || i_upd_busy || lane_r != '0;

  // Pointer of the weight writes. The delay line has no reset, so its output
  // counts only once it has been filled since reset. A pointer whose PPDU
  // has left its context entry stays invalid until a record moves it, so a
  // PPDU number that comes round again never matches an old pointer.
  refresh_ptr_t ptr_d;
  refresh_ptr_t ptr_prev_r;
  logic [LANE_W-1:0] fill_r;
  logic primed;
  logic ptr_moved;
  logic ptr_live;
  logic ptr_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (!primed) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  assign primed = fill_r == LANE_W'(TRACK_WR_LAT);

  ane_delay #(
      .WIDTH($bits(refresh_ptr_t)),
      .DELAY(TRACK_WR_LAT)
  ) u_ptr_delay (
      .i_clk(i_clk),
      .i_d  (i_wptr),
      .o_q  (ptr_d)
  );

  always_ff @(posedge i_clk) begin
    ptr_prev_r <= ptr_d;
  end

  always_comb begin
    ptr_moved = primed && ptr_d.valid && ptr_d != ptr_prev_r;
    ptr_live  = i_ctx[ptr_d.ppdu[0]].valid && i_ctx[ptr_d.ppdu[0]].ppdu == ptr_d.ppdu;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_live_r <= 1'b0;
    end else begin
      ptr_live_r <= ptr_live && (ptr_live_r || ptr_moved);
    end
  end

  always_comb begin
    o_wptr = ptr_d;
    o_wptr.valid = primed && ptr_d.valid && ptr_live && (ptr_live_r || ptr_moved);
  end

  // Assertions
  if (TRACK_WR_LAT < 2) begin : g_latency_check
    $error("ane_refresh_loop: weight write latency %0d too short", TRACK_WR_LAT);
  end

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

  a_busy_covers_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_href.valid |-> o_busy)
  else $error("ane_refresh_loop: refresh record while not busy");

  a_pointer_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_past_valid_r && i_wptr.valid && !$stable(
      i_wptr
  ) |-> i_href.valid)
  else $error("ane_refresh_loop: pointer moved without a record");
`endif

endmodule
