// Formal harness of the weight ping-pong: the weight former's write gate,
// the weight store and the detector's read gate, with a context table that
// keeps the sequencer's rules (PPDU numbers in turn, an entry reused only
// after it was freed, the aborted bit sticky).
module ane_wstore_formal
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input hrec_t      i_hrec,
    input herm_t      i_pinv,
    input ytone_t     i_ytone,
    input logic       i_alloc,
    input logic [1:0] i_free,
    input logic [1:0] i_abort
);

  localparam int unsigned WFORM_END = WFORM_LAT - 1;

  ctx_table_t ctx_r;
  wwr_t wwr;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;
  sinr_rpt_t sinr_rpt;
  eq_t eq;

  ane_wform u_wform (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_hrec    (i_hrec),
      .i_pinv    (i_pinv),
      .i_ctx     (ctx_r),
      .o_wwr     (wwr),
      .o_sinr_rpt(sinr_rpt)
  );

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

  // PPDU of every write and read: the write register follows the former's
  // last pipeline stage and the read register follows the detector input
  ctx_table_t ctx_d_r;
  logic [PPDU_W-1:0] wr_ppdu_r;
  logic [PPDU_W-1:0] rd_ppdu_r;

  always_ff @(posedge i_clk) begin
    ctx_d_r <= i_rst_n ? ctx_r : '0;
    wr_ppdu_r <= u_wform.side_s[WFORM_END].ppdu;
    rd_ppdu_r <= i_ytone.tag.ppdu;
  end

  // Pass on each bank, open from its first record until its last record or
  // until its PPDU leaves the context table
  logic [1:0] pass_open_r;
  logic [PPDU_W-1:0] pass_ppdu_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_open_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wwr.valid && wwr.bank == 1'(b)) begin
          pass_ppdu_r[b] <= wr_ppdu_r;
          pass_open_r[b] <= !wwr.last;
        end else if (!live(ctx_r, pass_ppdu_r[b])) begin
          pass_open_r[b] <= 1'b0;
        end
      end
    end
  end

  logic check;

  assign check = i_rst_n && started_r;

  always_comb begin
    if (check) begin
      // Writes only for live PPDUs, into their own bank
      if (wwr.valid) begin
        assert (live(ctx_d_r, wr_ppdu_r));
        assert (wwr.bank == wr_ppdu_r[0]);
      end
      // A bank is never read for one PPDU while a pass writes it for another
      if (wrd.valid) begin
        assert (live(ctx_d_r, rd_ppdu_r));
        assert (wrd.bank == rd_ppdu_r[0]);
        assert (!(pass_open_r[wrd.bank] && pass_ppdu_r[wrd.bank] != rd_ppdu_r));
        assert (!(wwr.valid && wwr.bank == wrd.bank && wr_ppdu_r != rd_ppdu_r));
      end
    end
  end

  // Pass flags: set with the last record of their pass, cleared by a first
  wflag_t wflag_d_r;
  wwr_t wwr_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wflag_d_r <= '0;
      wwr_d_r.valid <= 1'b0;
    end else begin
      wflag_d_r <= wflag;
      wwr_d_r <= wwr;
    end
  end

  always_comb begin
    if (check) begin
      for (int b = 0; b < 2; b++) begin
        if (wflag.hdr_done[b] && !wflag_d_r.hdr_done[b]) begin
          assert (wwr_d_r.valid && wwr_d_r.bank == 1'(b) && wwr_d_r.last && wwr_d_r.pass == PASS_HDR);
        end
        if (wflag.mimo_done[b] && !wflag_d_r.mimo_done[b]) begin
          assert (wwr_d_r.valid && wwr_d_r.bank == 1'(b) && wwr_d_r.last && wwr_d_r.pass == PASS_MIMO);
        end
        if (wwr_d_r.valid && wwr_d_r.bank == 1'(b) && wwr_d_r.first && !wwr_d_r.last) begin
          assert (!wflag.mimo_done[b]);
          assert (wwr_d_r.pass == PASS_MIMO || !wflag.hdr_done[b]);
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
        end
        if (pass_open_r[e]) begin
          assert (pass_ppdu_r[e][0] == 1'(e));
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
