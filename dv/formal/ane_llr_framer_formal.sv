// Formal harness of the LLR framer's output side. The stream and header
// FIFOs are free stand-ins and the context table keeps the sequencer's
// rules, with entries freed only on the framer's own done pulse.
module ane_llr_framer_formal
  import ane_pkg::*;
  import ane_framer_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input carrier_t   i_carrier,
    input llr_rec_t   i_llr,
    input logic       i_alloc,
    input logic [1:0] i_abort,
    input logic       i_llr_tready,
    input logic       i_hdr_tready
);

  ctx_table_t ctx_r;
  abort_t abort_r;
  logic pause;
  logic llr_tvalid;
  logic [BEAT_W-1:0] llr_tdata;
  logic [BEAT_LLRS-1:0] llr_tkeep;
  llr_user_t llr_tuser;
  logic llr_tlast;
  logic hdr_tvalid;
  logic [BEAT_W-1:0] hdr_tdata;
  logic [BEAT_LLRS-1:0] hdr_tkeep;
  logic hdr_tlast;
  logic [PPDU_W-1:0] hdr_tuser;
  logic hdr_done;
  logic [PPDU_W-1:0] hdr_done_ppdu;
  logic ppdu_done;
  logic [PPDU_W-1:0] ppdu_done_ppdu;

  ane_llr_framer u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_carrier       (i_carrier),
      .i_llr           (i_llr),
      .i_ctx           (ctx_r),
      .i_abort         (abort_r),
      .o_pause         (pause),
      .o_llr_tvalid    (llr_tvalid),
      .o_llr_tdata     (llr_tdata),
      .o_llr_tkeep     (llr_tkeep),
      .o_llr_tuser     (llr_tuser),
      .o_llr_tlast     (llr_tlast),
      .i_llr_tready    (i_llr_tready),
      .o_hdr_tvalid    (hdr_tvalid),
      .o_hdr_tdata     (hdr_tdata),
      .o_hdr_tkeep     (hdr_tkeep),
      .o_hdr_tlast     (hdr_tlast),
      .o_hdr_tuser     (hdr_tuser),
      .i_hdr_tready    (i_hdr_tready),
      .o_hdr_done      (hdr_done),
      .o_hdr_done_ppdu (hdr_done_ppdu),
      .o_ppdu_done     (ppdu_done),
      .o_ppdu_done_ppdu(ppdu_done_ppdu)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  logic check;

  assign check = i_rst_n && started_r;

  //--------------------------------------------------------------------------
  // Context table and abort broadcast as the sequencer drives them: numbers
  // in turn, the abort pulse with the aborted bit a cycle later, and the
  // entry freed two cycles after the done pulse
  //--------------------------------------------------------------------------
  logic [PPDU_W-1:0] next_ppdu_r;
  logic [1:0] free_r[2];
  logic alloc;

  assign alloc = i_alloc && !ctx_r[next_ppdu_r[0]].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      abort_r <= '0;
      next_ppdu_r <= '0;
      free_r[0] <= '0;
      free_r[1] <= '0;
    end else begin
      abort_r <= '0;
      for (int e = 0; e < 2; e++) begin
        free_r[e] <= {free_r[e][0], ppdu_done && ppdu_done_ppdu == ctx_r[e].ppdu && ctx_r[e].valid};
        if (free_r[e][1]) begin
          ctx_r[e].valid <= 1'b0;
        end else if (i_abort[e] && ctx_r[e].valid && !ctx_r[e].aborted && !abort_r.valid) begin
          ctx_r[e].aborted <= 1'b1;
          abort_r.valid <= 1'b1;
          abort_r.ppdu <= ctx_r[e].ppdu;
          abort_r.reason <= ABORT_OVERFLOW;
        end
      end
      if (alloc) begin
        ctx_r[next_ppdu_r[0]] <= '0;
        ctx_r[next_ppdu_r[0]].valid <= 1'b1;
        ctx_r[next_ppdu_r[0]].ppdu <= next_ppdu_r;
        next_ppdu_r <= next_ppdu_r + 1'b1;
      end
    end
  end

  function automatic logic live(input ctx_table_t ctx, input abort_t abort,
                                input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && ctx[ppdu[0]].ppdu == ppdu && !ctx[ppdu[0]].aborted
        && !(abort.valid && abort.ppdu == ppdu);
  endfunction

  //--------------------------------------------------------------------------
  // AXI4-Stream: a beat holds while TREADY is low, on both ports
  //--------------------------------------------------------------------------
  logic llr_stall_r;
  logic hdr_stall_r;
  logic [BEAT_W+BEAT_LLRS+LLR_USER_W:0] llr_beat;
  logic [BEAT_W+BEAT_LLRS+LLR_USER_W:0] llr_beat_r;
  logic [BEAT_W+BEAT_LLRS+PPDU_W:0] hdr_beat;
  logic [BEAT_W+BEAT_LLRS+PPDU_W:0] hdr_beat_r;

  assign llr_beat = {llr_tdata, llr_tkeep, llr_tuser, llr_tlast};
  assign hdr_beat = {hdr_tdata, hdr_tkeep, hdr_tuser, hdr_tlast};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_stall_r <= 1'b0;
      hdr_stall_r <= 1'b0;
    end else begin
      llr_stall_r <= llr_tvalid && !i_llr_tready;
      hdr_stall_r <= hdr_tvalid && !i_hdr_tready;
    end
    llr_beat_r <= llr_beat;
    hdr_beat_r <= hdr_beat;
  end

  always_comb begin
    if (check) begin
      if (llr_stall_r) begin
        assert (llr_tvalid && llr_beat == llr_beat_r);
      end
      if (hdr_stall_r) begin
        assert (hdr_tvalid && hdr_beat == hdr_beat_r);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Output order: every head of a live PPDU that leaves its FIFO goes onto
  // the port in that cycle, once, and nothing else does except an abort beat
  //--------------------------------------------------------------------------
  logic [N_SS_MAX-1:0] pop;
  beat_t [N_SS_MAX-1:0] head;
  logic [N_SS_MAX-1:0] send;
  logic load_r;
  logic load_abort_r;
  beat_t load_beat_r;
  logic [1:0] load_stream_r;
  logic [PPDU_W-1:0] open_ppdu_r;
  logic open_r;
  logic [1:0] done_seen_r;

  assign pop  = u_dut.pop;
  assign head = u_dut.head;

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_send
    assign send[s] = pop[s] && live(ctx_r, abort_r, head[s].info.ppdu);
  end

  // The FIFOs hold nothing of a PPDU after its TLAST beat has left them,
  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_closed
    always_comb begin
      if (check && u_dut.head_valid[s] && ctx_r[head[s].info.ppdu[0]].ppdu == head[s].info.ppdu) begin
        assume (!u_dut.done_flag_r[head[s].info.ppdu[0]] && !done_seen_r[head[s].info.ppdu[0]]);
        assume (!(llr_tvalid && llr_tlast && llr_tuser.ppdu == head[s].info.ppdu));
      end
      // and a live PPDU open on the port has its beats ahead of the next one
      if (check && u_dut.head_valid[s] && live(ctx_r, abort_r, head[s].info.ppdu) && u_dut.open_r
          && live(ctx_r, abort_r, u_dut.open_ppdu_r)) begin
        assume (head[s].info.ppdu == u_dut.open_ppdu_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
      load_abort_r <= 1'b0;
      open_r <= 1'b0;
    end else begin
      load_r <= |send;
      load_abort_r <= 1'b0;
      for (int s = 0; s < N_SS_MAX; s++) begin
        if (send[s]) begin
          load_beat_r <= head[s];
          load_stream_r <= 2'(s);
        end
      end
      if (llr_tvalid && i_llr_tready) begin
        if (llr_tlast) begin
          open_r <= 1'b0;
        end else begin
          open_r <= 1'b1;
          open_ppdu_r <= llr_tuser.ppdu;
        end
      end
    end
  end

  // Abort beats sent per context entry since it was allocated
  logic [1:0] abort_beats_r[2];
  logic [1:0] tlast_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_beats_r[0] <= '0;
      abort_beats_r[1] <= '0;
      tlast_seen_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (alloc && next_ppdu_r[0] == 1'(e)) begin
          abort_beats_r[e] <= '0;
          tlast_seen_r[e] <= 1'b0;
        end else if (llr_tvalid && i_llr_tready && llr_tlast && llr_tuser.ppdu == ctx_r[e].ppdu
            && ctx_r[e].valid) begin
          tlast_seen_r[e] <= 1'b1;
          if (llr_tuser.abort && abort_beats_r[e] != 2'd3) begin
            abort_beats_r[e] <= abort_beats_r[e] + 1'b1;
          end
        end
      end
    end
  end

  // Done pulses per context entry since it was allocated
  logic close_r;
  logic [PPDU_W-1:0] close_ppdu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r <= '0;
      close_r <= 1'b0;
    end else begin
      close_r <= llr_tvalid && i_llr_tready && llr_tlast;
      close_ppdu_r <= llr_tuser.ppdu;
      for (int e = 0; e < 2; e++) begin
        if (alloc && next_ppdu_r[0] == 1'(e)) begin
          done_seen_r[e] <= 1'b0;
        end else if (ppdu_done && ppdu_done_ppdu == ctx_r[e].ppdu && ctx_r[e].valid) begin
          done_seen_r[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (check) begin
      // One beat at most leaves the FIFOs per cycle, and only a live one is sent
      assert ($countones(send) <= 1);
      if (load_r) begin
        assert (llr_tvalid && !llr_tuser.abort);
        assert (llr_tdata == load_beat_r.data && llr_tuser.stream == load_stream_r);
        assert (llr_tuser.ppdu == load_beat_r.info.ppdu && llr_tuser.dsym == load_beat_r.info.dsym);
        assert (llr_tuser.first_beat == load_beat_r.first_beat);
        assert (llr_tuser.last_beat == load_beat_r.last_beat);
        assert (llr_tkeep == ((load_beat_r.count >= COUNT_W'(BEAT_LLRS)) ? '1
            : BEAT_LLRS'((49'(1) << load_beat_r.count) - 49'(1))));
      end
      for (int s = 0; s < N_SS_MAX; s++) begin
        if (pop[s] && !send[s]) begin
          assert (!live(ctx_r, abort_r, head[s].info.ppdu));
        end
      end
      // A new beat on the port is a popped head or an abort beat
      if (llr_tvalid && !llr_stall_r && !load_r) begin
        assert (llr_tuser.abort && load_abort_r == 1'b0);
      end
      // An abort beat closes the PPDU that is open on the port, once
      if (llr_tvalid && !llr_stall_r && llr_tuser.abort) begin
        assert (open_r && llr_tuser.ppdu == open_ppdu_r);
        assert (!live(ctx_r, abort_r, llr_tuser.ppdu) || !ctx_r[llr_tuser.ppdu[0]].valid);
        assert (llr_tlast && llr_tkeep == '0 && llr_tdata == '0);
      end
      for (int e = 0; e < 2; e++) begin
        assert (abort_beats_r[e] <= 2'd1);
        // The entry is done once, after its TLAST or, if aborted, with
        // nothing of it left on the port
        if (ppdu_done && ctx_r[e].valid && ppdu_done_ppdu == ctx_r[e].ppdu) begin
          assert (!done_seen_r[e]);
          assert ((close_r && close_ppdu_r == ctx_r[e].ppdu)
              || (ctx_r[e].aborted && !(open_r && open_ppdu_r == ctx_r[e].ppdu)
              && !(llr_tvalid && llr_tuser.ppdu == ctx_r[e].ppdu)));
        end
      end
    end
  end

  // Invariants that make the proof inductive
  always_comb begin
    if (check) begin
      for (int e = 0; e < 2; e++) begin
        if (ctx_r[e].valid) begin
          assert (ctx_r[e].ppdu[0] == 1'(e));
          assert (ctx_r[e].ppdu == next_ppdu_r - (next_ppdu_r[0] == 1'(e) ? 8'd2 : 8'd1));
        end
        if (free_r[e] != '0) begin
          assert (ctx_r[e].valid && done_seen_r[e]);
        end
        if (done_seen_r[e] && ctx_r[e].valid) begin
          assert (u_dut.done_flag_r[e] && u_dut.done_flag_ppdu_r[e] == ctx_r[e].ppdu);
        end
        if (u_dut.done_flag_r[e] && ctx_r[e].valid) begin
          assert (u_dut.done_flag_ppdu_r[e] == ctx_r[e].ppdu);
          assert (done_seen_r[e] || (u_dut.done_r && u_dut.done_ppdu_r == ctx_r[e].ppdu));
        end
        if (u_dut.done_r && u_dut.done_ppdu_r[0] == 1'(e)) begin
          assert (ctx_r[e].valid && u_dut.done_ppdu_r == ctx_r[e].ppdu && !done_seen_r[e]);
          assert (u_dut.done_flag_r[e]);
        end
        if (abort_beats_r[e] != '0 && ctx_r[e].valid) begin
          assert (ctx_r[e].aborted);
          assert (!(u_dut.open_r && u_dut.open_ppdu_r == ctx_r[e].ppdu));
        end
      end
      if (abort_r.valid) begin
        assert (ctx_r[abort_r.ppdu[0]].valid && ctx_r[abort_r.ppdu[0]].ppdu == abort_r.ppdu
            && ctx_r[abort_r.ppdu[0]].aborted);
      end
      if (llr_tvalid && open_r) begin
        assert (llr_tuser.ppdu == open_ppdu_r);
      end
      if (llr_tvalid && !llr_tuser.abort) begin
        assert (u_dut.open_r == !llr_tlast && u_dut.open_ppdu_r == llr_tuser.ppdu);
      end else if (llr_tvalid) begin
        assert (!u_dut.open_r && u_dut.open_ppdu_r == llr_tuser.ppdu);
      end else begin
        assert (u_dut.open_r == open_r && (!open_r || u_dut.open_ppdu_r == open_ppdu_r));
      end
      if (llr_tvalid) begin
        assert (ctx_r[llr_tuser.ppdu[0]].valid && ctx_r[llr_tuser.ppdu[0]].ppdu == llr_tuser.ppdu);
        assert (!done_seen_r[llr_tuser.ppdu[0]] && !u_dut.done_flag_r[llr_tuser.ppdu[0]]);
        assert (!llr_tuser.abort || ctx_r[llr_tuser.ppdu[0]].aborted);
        assert (!llr_tuser.abort || abort_beats_r[llr_tuser.ppdu[0]] == '0);
        assert (!llr_tuser.abort || (llr_tlast && llr_tkeep == '0 && llr_tdata == '0));
      end
      if (u_dut.open_r) begin
        assert (ctx_r[u_dut.open_ppdu_r[0]].valid && ctx_r[u_dut.open_ppdu_r[0]].ppdu == u_dut.open_ppdu_r);
        assert (!done_seen_r[u_dut.open_ppdu_r[0]] && !u_dut.done_flag_r[u_dut.open_ppdu_r[0]]);
      end
      if (close_r) begin
        assert (u_dut.done_r && u_dut.done_ppdu_r == close_ppdu_r);
      end
    end
  end

endmodule
