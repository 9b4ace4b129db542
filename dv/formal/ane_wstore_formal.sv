// Formal harness of the weight ping-pong: the write gates of both weight
// former lanes, the weight store with its even and odd halves and the
// detector's read gate, with a context table that keeps the sequencer's
// rules (PPDU numbers in turn, an entry reused only after it was freed, the
// aborted bit sticky). The lanes are driven independently, which is more
// than the estimator does.
module ane_wstore_formal
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input hrec_lanes_t       i_hrec,
    input herm_lanes_t       i_pinv,
    input ytone_t            i_ytone,
    input logic              i_alloc,
    input logic        [1:0] i_free,
    input logic        [1:0] i_abort
);

  localparam int unsigned WFORM_END = WFORM_LAT - 1;

  ctx_table_t ctx_r;
  wwr_lanes_t wwr;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;
  eq_t eq;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    ane_wform u_wform (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hrec (i_hrec[l]),
        .i_pinv (i_pinv[l]),
        .i_ctx  (ctx_r),
        .o_wwr  (wwr[l])
    );
  end

  ane_wstore u_wstore (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (ctx_r),
      .i_wwr  (wwr),
      .i_wrd  (wrd),
      .o_wrec (wrec),
      .o_wflag(wflag)
  );

  ane_detector u_detector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ytone(i_ytone),
      .i_ctx  (ctx_r),
      .o_wrd  (wrd),
      .i_wrec (wrec),
      .o_eq   (eq)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // Context table under the sequencer's rules
  logic [PPDU_W-1:0] next_ppdu_r;
  logic alloc;

  assign alloc = i_alloc && !ctx_r[next_ppdu_r[0]].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      next_ppdu_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (i_free[e]) begin
          ctx_r[e].valid <= 1'b0;
        end else if (i_abort[e]) begin
          ctx_r[e].aborted <= 1'b1;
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

  function automatic logic live(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && ctx[ppdu[0]].ppdu == ppdu && !ctx[ppdu[0]].aborted;
  endfunction

  // PPDU of every write and read: the write registers follow each former's
  // last pipeline stage and the read register follows the detector input
  ctx_table_t ctx_d_r;
  logic [PPDU_W-1:0] wr_ppdu_r[N_LANES];
  logic [PPDU_W-1:0] rd_ppdu_r;

  always_ff @(posedge i_clk) begin
    ctx_d_r <= i_rst_n ? ctx_r : '0;
    wr_ppdu_r[0] <= g_lane[0].u_wform.side_s[WFORM_END].ppdu;
    wr_ppdu_r[1] <= g_lane[1].u_wform.side_s[WFORM_END].ppdu;
    rd_ppdu_r <= i_ytone.tag.ppdu;
  end

  // Pass of each lane on each bank, open from its first record until its
  // last record or until its PPDU leaves the context table
  logic [1:0] pass_open_r[N_LANES];
  logic [PPDU_W-1:0] pass_ppdu_r[N_LANES][2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_open_r[0] <= '0;
      pass_open_r[1] <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        for (int b = 0; b < 2; b++) begin
          if (wwr[l].valid && wwr[l].bank == 1'(b)) begin
            pass_ppdu_r[l][b] <= wr_ppdu_r[l];
            pass_open_r[l][b] <= !wwr[l].last;
          end else if (!live(ctx_r, pass_ppdu_r[l][b])) begin
            pass_open_r[l][b] <= 1'b0;
          end
        end
      end
    end
  end

  logic check;

  assign check = i_rst_n && started_r;

  always_comb begin
    if (check) begin
      for (int l = 0; l < N_LANES; l++) begin
        // Writes only for live PPDUs, into their own bank
        if (wwr[l].valid) begin
          assert (live(ctx_d_r, wr_ppdu_r[l]));
          assert (wwr[l].bank == wr_ppdu_r[l][0]);
        end
        // A bank is never read for one PPDU while a pass of either lane
        // writes it for another
        if (wrd.valid) begin
          assert (!(pass_open_r[l][wrd.bank] && pass_ppdu_r[l][wrd.bank] != rd_ppdu_r));
          assert (!(wwr[l].valid && wwr[l].bank == wrd.bank && wr_ppdu_r[l] != rd_ppdu_r));
        end
      end
      if (wrd.valid) begin
        assert (live(ctx_d_r, rd_ppdu_r));
        assert (wrd.bank == rd_ppdu_r[0]);
      end
    end
  end

  // Pass flags: set with a last record of their pass once both lanes have
  // written a last record since the bank's latest first record, cleared by
  // the first record of a header or MIMO pass. A midamble pass keeps them.
  // Lane ends count per bank from that first record on.
  wflag_t wflag_d_r;
  wwr_lanes_t wwr_d_r;
  logic [1:0] ended_r[2];
  logic [1:0] ended_d_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wflag_d_r <= '0;
      wwr_d_r[0].valid <= 1'b0;
      wwr_d_r[1].valid <= 1'b0;
      ended_r[0] <= '0;
      ended_r[1] <= '0;
      ended_d_r[0] <= '0;
      ended_d_r[1] <= '0;
    end else begin
      wflag_d_r <= wflag;
      wwr_d_r   <= wwr;
      ended_d_r <= ended_r;
      for (int b = 0; b < 2; b++) begin
        logic [1:0] ended;
        ended = ended_r[b];
        if (ctx_r[b].valid && (!ctx_d_r[b].valid || ctx_d_r[b].ppdu != ctx_r[b].ppdu)) begin
          ended = '0;
        end
        for (int l = 0; l < N_LANES; l++) begin
          if (wwr[l].valid && wwr[l].bank == 1'(b) && wwr[l].first) begin
            ended = '0;
          end
        end
        for (int l = 0; l < N_LANES; l++) begin
          if (wwr[l].valid && wwr[l].bank == 1'(b) && wwr[l].last) begin
            ended[l] = 1'b1;
          end
        end
        ended_r[b] <= ended;
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int b = 0; b < 2; b++) begin
        logic [1:0] last_hdr;
        logic [1:0] last_mimo;
        logic [1:0] first_only;
        logic first_hdr;
        for (int l = 0; l < N_LANES; l++) begin
          last_hdr[l] = wwr_d_r[l].valid && wwr_d_r[l].bank == 1'(b) && wwr_d_r[l].last
              && wwr_d_r[l].pass == PASS_HDR;
          last_mimo[l] = wwr_d_r[l].valid && wwr_d_r[l].bank == 1'(b) && wwr_d_r[l].last
              && wwr_d_r[l].pass == PASS_MIMO;
          first_only[l] = wwr_d_r[l].valid && wwr_d_r[l].bank == 1'(b) && wwr_d_r[l].first
              && !wwr_d_r[l].last && wwr_d_r[l].pass != PASS_MID;
        end
        first_hdr = (first_only[0] && wwr_d_r[0].pass == PASS_HDR)
            || (first_only[1] && wwr_d_r[1].pass == PASS_HDR);
        if (wflag.hdr_done[b] && !wflag_d_r.hdr_done[b]) begin
          assert (last_hdr != '0 && ended_r[b] == 2'b11);
        end
        if (wflag.mimo_done[b] && !wflag_d_r.mimo_done[b]) begin
          assert (last_mimo != '0 && ended_r[b] == 2'b11);
        end
        if (first_only != '0 && (last_hdr | last_mimo) == '0) begin
          assert (!wflag.mimo_done[b]);
          assert (!first_hdr || !wflag.hdr_done[b]);
        end
      end
    end
  end

  // Invariants that make the proof inductive
  always_comb begin
    if (check) begin
      for (int b = 0; b < 2; b++) begin
        assert (u_wstore.ended_r[b] == ended_r[b]);
      end
      for (int e = 0; e < 2; e++) begin
        if (ctx_r[e].valid) begin
          assert (ctx_r[e].ppdu[0] == 1'(e));
        end
        for (int l = 0; l < N_LANES; l++) begin
          if (pass_open_r[l][e]) begin
            assert (pass_ppdu_r[l][e][0] == 1'(e));
          end
        end
        if (ctx_d_r[e].valid) begin
          assert (ctx_d_r[e].ppdu[0] == 1'(e));
          if (ctx_r[e].valid) begin
            assert (ctx_d_r[e].ppdu == ctx_r[e].ppdu && (!ctx_d_r[e].aborted || ctx_r[e].aborted));
          end else begin
            assert (next_ppdu_r - ctx_d_r[e].ppdu <= 8'd3 && next_ppdu_r != ctx_d_r[e].ppdu);
          end
        end
      end
      if (ctx_r[!next_ppdu_r[0]].valid) begin
        assert (ctx_r[!next_ppdu_r[0]].ppdu == next_ppdu_r - 1'b1);
      end
      if (ctx_r[next_ppdu_r[0]].valid) begin
        assert (ctx_r[next_ppdu_r[0]].ppdu == next_ppdu_r - 2'd2);
      end
    end
  end

endmodule
