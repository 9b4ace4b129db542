// Weight store: two banks of 1920 tones, bank = ppdu[0], written by the weight
// former and read by the detector WSTORE_RD_LAT cycles after the request.
// Each bank keeps an SINR scale that multiplies the SINR at read, which is
// 1 / sigma^2 after a header pass and one after a MIMO pass. Both pass flags
// of a bank are cleared when its context entry is given to a new PPDU, so a
// flag left by the PPDU two back never opens a read gate.
module ane_wstore
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Only the entries' valid bits and PPDU numbers are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_table_t i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wwr_t i_wwr,
    input wrd_t i_wrd,
    output wrec_t o_wrec,
    output wflag_t o_wflag
);

  localparam int unsigned DEPTH = 1920;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WREC_W = $bits(wrec_t);
  localparam logic signed [TONE_W-1:0] TONE_EDGE = 961;
  localparam logic signed [TONE_W-1:0] TONE_LOW = -961;
  localparam logic signed [TONE_W-1:0] TONE_POS_BASE = 958;
  localparam logic signed [5:0] EXP_MAX = 6'sd31;
  localparam logic signed [5:0] EXP_MIN = -6'sd32;

  // Tones -961..-2 go to 0..959 and 2..961 to 960..1919
  function automatic logic [ADDR_W-1:0] tone_addr(input logic signed [TONE_W-1:0] tone);
    if (tone < 0) begin
      return ADDR_W'(tone + TONE_EDGE);
    end else begin
      return ADDR_W'(tone + TONE_POS_BASE);
    end
  endfunction

  // Banks
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [ADDR_W-1:0] bank_addr[2];
  logic [WREC_W-1:0] bank_rdata[2];
  logic [1:0] read_hit;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic write_here;
      write_here   = i_wwr.valid && i_wwr.bank == 1'(b);
      read_hit[b]  = i_wrd.valid && i_wrd.bank == 1'(b);
      bank_we[b]   = write_here;
      bank_en[b]   = write_here || read_hit[b];
      bank_addr[b] = write_here ? tone_addr(i_wwr.tone) : tone_addr(i_wrd.tone);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ane_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WREC_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(i_wwr.w),
        .o_rdata(bank_rdata[b])
    );
  end

  // Pass flags, SINR scale and the pass in progress per bank
  wflag_t flag_nxt;
  wflag_t flag_r;
  mfloat_t [1:0] scale_nxt;
  mfloat_t [1:0] scale_r;
  logic [1:0] writing_nxt;
  logic [1:0] writing_r;
  logic [1:0][PPDU_W-1:0] pass_ppdu_r;
  logic [1:0][PPDU_W-1:0] entry_ppdu_r;
  logic [1:0] entry_valid_r;
  logic [1:0] reassigned;

  // An entry given to a new PPDU
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      reassigned[b] = i_ctx[b].valid && (!entry_valid_r[b] || entry_ppdu_r[b] != i_ctx[b].ppdu);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        entry_valid_r[b] <= i_ctx[b].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      entry_ppdu_r[b] <= i_ctx[b].ppdu;
    end
  end

  always_comb begin
    flag_nxt = flag_r;
    scale_nxt = scale_r;
    writing_nxt = writing_r;
    for (int b = 0; b < 2; b++) begin
      if (reassigned[b]) begin
        flag_nxt.hdr_done[b]  = 1'b0;
        flag_nxt.mimo_done[b] = 1'b0;
      end
    end
    if (i_wwr.valid) begin
      if (i_wwr.first) begin
        writing_nxt[i_wwr.bank] = 1'b1;
        flag_nxt.mimo_done[i_wwr.bank] = 1'b0;
        if (i_wwr.pass == PASS_HDR) begin
          flag_nxt.hdr_done[i_wwr.bank] = 1'b0;
        end else begin
          scale_nxt[i_wwr.bank] = MFLOAT_ONE;
        end
      end
      if (i_wwr.last) begin
        writing_nxt[i_wwr.bank] = 1'b0;
        if (i_wwr.pass == PASS_HDR) begin
          flag_nxt.hdr_done[i_wwr.bank] = 1'b1;
          scale_nxt[i_wwr.bank] = i_wwr.sinr_scale;
        end else begin
          flag_nxt.mimo_done[i_wwr.bank] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= '0;
      scale_r <= {MFLOAT_ONE, MFLOAT_ONE};
      writing_r <= '0;
    end else begin
      flag_r <= flag_nxt;
      scale_r <= scale_nxt;
      writing_r <= writing_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wwr.valid && i_wwr.first) begin
      pass_ppdu_r[i_wwr.bank] <= i_wwr.ppdu;
    end
  end

  assign o_wflag = flag_r;

  // Read: bank select and SINR products, then normalization
  logic rd_bank_r;
  mfloat_t rd_scale_r;
  wrec_t rd_word;
  wrec_t rec_r;
  logic [2*MAN_W-1:0] sinr_prod_r[N_SS_MAX];
  mexp_t sinr_exp_r[N_SS_MAX];
  wrec_t wrec_nxt;

  always_ff @(posedge i_clk) begin
    rd_bank_r  <= i_wrd.bank;
    rd_scale_r <= scale_r[i_wrd.bank];
  end

  assign rd_word = bank_rdata[rd_bank_r];

  always_ff @(posedge i_clk) begin
    rec_r <= rd_word;
    for (int i = 0; i < N_SS_MAX; i++) begin
      sinr_prod_r[i] <= rd_word.sinr[i].man * rd_scale_r.man;
      sinr_exp_r[i]  <= mexp_t'(rd_word.sinr[i].exp) + mexp_t'(rd_scale_r.exp);
    end
  end

  // man1 man2 2^(e1 + e2 - 22): the top twelve bits give exponent e1 + e2 + 1
  // when the product has its top bit set, e1 + e2 otherwise
  always_comb begin
    wrec_nxt = rec_r;
    for (int i = 0; i < N_SS_MAX; i++) begin
      logic [MAN_W-1:0] man;
      mexp_t exp;
      if (sinr_prod_r[i][2*MAN_W-1]) begin
        man = sinr_prod_r[i][2*MAN_W-1-:MAN_W];
        exp = sinr_exp_r[i] + mexp_t'(1);
      end else begin
        man = sinr_prod_r[i][2*MAN_W-2-:MAN_W];
        exp = sinr_exp_r[i];
      end
      if (man == '0 || exp < mexp_t'(EXP_MIN)) begin
        wrec_nxt.sinr[i] = '{exp: EXP_MIN, man: '0};
      end else if (exp > mexp_t'(EXP_MAX)) begin
        wrec_nxt.sinr[i] = '{exp: EXP_MAX, man: '1};
      end else begin
        wrec_nxt.sinr[i] = '{exp: EXP_W'(exp), man: man};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_wrec <= wrec_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_read_while_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrd.valid |-> !writing_r[i_wrd.bank] && !(i_wwr.valid && i_wwr.bank == i_wrd.bank))
  else $error("ane_wstore: bank %0d read while a pass writes it", i_wrd.bank);

  a_write_tone_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wwr.valid |-> i_wwr.tone >= TONE_LOW && i_wwr.tone <= TONE_EDGE
      && (i_wwr.tone > 1 || i_wwr.tone < -1))
  else $error("ane_wstore: write of tone %0d outside the occupied range", i_wwr.tone);

  a_read_tone_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrd.valid |-> i_wrd.tone >= TONE_LOW && i_wrd.tone <= TONE_EDGE
      && (i_wrd.tone > 1 || i_wrd.tone < -1))
  else $error("ane_wstore: read of tone %0d outside the occupied range", i_wrd.tone);

  a_pass_one_ppdu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wwr.valid && !i_wwr.first |-> i_wwr.ppdu == pass_ppdu_r[i_wwr.bank])
  else
    $error(
        "ane_wstore: write of PPDU %0d inside a pass of PPDU %0d",
        i_wwr.ppdu,
        pass_ppdu_r[i_wwr.bank]
    );

  a_pass_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wwr.valid |-> i_wwr.bank == i_wwr.ppdu[0]);

  a_flags_cleared_on_reassign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reassigned != '0 |=> (o_wflag.hdr_done & $past(
      reassigned
  )) == '0 && (o_wflag.mimo_done & $past(
      reassigned
  )) == '0);

  a_pass_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wwr.valid && !i_wwr.first |-> writing_r[i_wwr.bank])
  else $error("ane_wstore: write to bank %0d outside a pass", i_wwr.bank);

  // Pass flags rise only with their pass's last record and fall with a first one
  for (genvar b = 0; b < 2; b++) begin : g_flag_check
    a_hdr_flag_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        flag_r.hdr_done[b]
    ) |-> $past(
        i_wwr.valid && i_wwr.bank == 1'(b) && i_wwr.last && i_wwr.pass == PASS_HDR
    ))
    else $error("ane_wstore: header flag of bank %0d rose without a pass end", b);

    a_mimo_flag_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        flag_r.mimo_done[b]
    ) |-> $past(
        i_wwr.valid && i_wwr.bank == 1'(b) && i_wwr.last && i_wwr.pass == PASS_MIMO
    ))
    else $error("ane_wstore: MIMO flag of bank %0d rose without a pass end", b);

    a_flag_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr.valid && i_wwr.bank == 1'(b) && i_wwr.first && !i_wwr.last |=> !flag_r.mimo_done[b]
        && ($past(
        i_wwr.pass
    ) == PASS_MIMO || !flag_r.hdr_done[b]))
    else $error("ane_wstore: flag of bank %0d still set after a pass began", b);
  end
`endif

endmodule
