// Weight store: two banks by ppdu[0], each with an even-tone and an odd-tone
// half of 960 tones, so the two MMSE lanes (lane 0 even, lane 1 odd) write
// in the same cycle and the detector reads one tone WSTORE_RD_LAT cycles
// after its request. Each bank keeps an SINR scale that multiplies the SINR
// at read, 1 / sigma^2 after a header pass and one after the others. The
// header and MIMO flags rise, and the midamble count steps, once both lanes
// have written the last tone of their pass. A midamble pass rewrites the
// PPDU's own bank in place. Every flag of a bank is cleared when its context
// entry is given to a new PPDU, so a flag left by the PPDU two back never
// opens a read gate. Refresh records of the channel update write one tone
// each into their PPDU's bank during its data reads and raise no flag.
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
    input wwr_lanes_t i_wwr,
    input wrd_t i_wrd,
    output wrec_t o_wrec,
    output wflag_t o_wflag
);

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned WREC_W = $bits(wrec_t);
  localparam logic signed [TONE_W-1:0] TONE_EDGE = 961;
  localparam logic signed [TONE_W-1:0] TONE_LOW = -961;
  localparam logic signed [5:0] EXP_MAX = 6'sd31;
  localparam logic signed [5:0] EXP_MIN = -6'sd32;

  // Banks, half h written by lane h
  logic [WREC_W-1:0] bank_rdata[N_BANKS][N_LANES];

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    for (genvar h = 0; h < N_LANES; h++) begin : g_half
      logic write_here;
      logic read_here;
      assign write_here = i_wwr[h].valid && i_wwr[h].bank == 1'(b);
      assign read_here  = i_wrd.valid && i_wrd.bank == 1'(b) && i_wrd.tone[0] == 1'(h);

      ane_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WREC_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (write_here || read_here),
          .i_we   (write_here),
          .i_addr (write_here ? tone_word(i_wwr[h].tone) : tone_word(i_wrd.tone)),
          .i_wdata(i_wwr[h].w),
          .o_rdata(bank_rdata[b][h])
      );
    end
  end

  // Pass flags, SINR scale, lanes in a pass and lanes done per bank
  typedef struct packed {
    logic hdr;
    logic mimo;
    logic mid;
  } pass_end_t;

  wflag_t flag_nxt;
  wflag_t flag_r;
  mfloat_t [N_BANKS-1:0] scale_nxt;
  mfloat_t [N_BANKS-1:0] scale_r;
  logic [N_BANKS-1:0][N_LANES-1:0] writing_nxt;
  logic [N_BANKS-1:0][N_LANES-1:0] writing_r;
  logic [N_BANKS-1:0][N_LANES-1:0] ended_nxt;
  logic [N_BANKS-1:0][N_LANES-1:0] ended_r;
  logic [N_BANKS-1:0][N_LANES-1:0][PPDU_W-1:0] pass_ppdu_r;
  logic [N_BANKS-1:0][PPDU_W-1:0] entry_ppdu_r;
  logic [N_BANKS-1:0] entry_valid_r;
  logic [N_BANKS-1:0] reassigned;
  pass_end_t [N_BANKS-1:0] pass_end;

  // An entry given to a new PPDU
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      reassigned[b] = i_ctx[b].valid && (!entry_valid_r[b] || entry_ppdu_r[b] != i_ctx[b].ppdu);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        entry_valid_r[b] <= i_ctx[b].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < N_BANKS; b++) begin
      entry_ppdu_r[b] <= i_ctx[b].ppdu;
    end
  end

  // A first record of either lane opens a new pass on the bank, so the ends
  // that count towards a flag are those written since the latest first. The
  // header and MIMO passes open a PPDU's weights, and a midamble pass leaves
  // the flags of the passes before it alone.
  always_comb begin
    flag_nxt = flag_r;
    scale_nxt = scale_r;
    writing_nxt = writing_r;
    ended_nxt = ended_r;
    pass_end = '0;
    for (int b = 0; b < N_BANKS; b++) begin
      if (reassigned[b]) begin
        flag_nxt.hdr_done[b] = 1'b0;
        flag_nxt.mimo_done[b] = 1'b0;
        flag_nxt.mid_done[b] = '0;
        ended_nxt[b] = '0;
      end
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (i_wwr[l].valid && i_wwr[l].first) begin
        writing_nxt[i_wwr[l].bank][l] = 1'b1;
        ended_nxt[i_wwr[l].bank] = '0;
        if (i_wwr[l].pass != PASS_MID) begin
          flag_nxt.mimo_done[i_wwr[l].bank] = 1'b0;
          flag_nxt.mid_done[i_wwr[l].bank]  = '0;
        end
        if (i_wwr[l].pass == PASS_HDR) begin
          flag_nxt.hdr_done[i_wwr[l].bank] = 1'b0;
        end else begin
          scale_nxt[i_wwr[l].bank] = MFLOAT_ONE;
        end
      end
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (i_wwr[l].valid && i_wwr[l].last) begin
        writing_nxt[i_wwr[l].bank][l] = 1'b0;
        ended_nxt[i_wwr[l].bank][l]   = 1'b1;
        if (i_wwr[l].pass == PASS_HDR) begin
          scale_nxt[i_wwr[l].bank] = i_wwr[l].sinr_scale;
        end
      end
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (i_wwr[l].valid && i_wwr[l].last && ended_nxt[i_wwr[l].bank] == '1) begin
        case (i_wwr[l].pass)
          PASS_HDR:  pass_end[i_wwr[l].bank].hdr = 1'b1;
          PASS_MIMO: pass_end[i_wwr[l].bank].mimo = 1'b1;
          PASS_MID:  pass_end[i_wwr[l].bank].mid = 1'b1;
          default:   ;
        endcase
      end
    end

    // Both lanes may end in one cycle, and the count steps once
    for (int b = 0; b < N_BANKS; b++) begin
      if (pass_end[b].hdr) begin
        flag_nxt.hdr_done[b] = 1'b1;
      end
      if (pass_end[b].mimo) begin
        flag_nxt.mimo_done[b] = 1'b1;
      end
      if (pass_end[b].mid) begin
        flag_nxt.mid_done[b] = flag_nxt.mid_done[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= '0;
      scale_r <= {MFLOAT_ONE, MFLOAT_ONE};
      writing_r <= '0;
      ended_r <= '0;
    end else begin
      flag_r <= flag_nxt;
      scale_r <= scale_nxt;
      writing_r <= writing_nxt;
      ended_r <= ended_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_LANES; l++) begin
      if (i_wwr[l].valid && i_wwr[l].first) begin
        pass_ppdu_r[i_wwr[l].bank][l] <= i_wwr[l].ppdu;
      end
    end
  end

  assign o_wflag = flag_r;

  // Read: bank and half select and SINR products, then normalization
  logic rd_bank_r;
  logic rd_half_r;
  mfloat_t rd_scale_r;
  wrec_t rd_word;
  wrec_t rec_r;
  logic [2*MAN_W-1:0] sinr_prod_r[N_SS_MAX];
  mexp_t sinr_exp_r[N_SS_MAX];
  wrec_t wrec_nxt;

  always_ff @(posedge i_clk) begin
    rd_bank_r  <= i_wrd.bank;
    rd_half_r  <= i_wrd.tone[0];
    rd_scale_r <= scale_r[i_wrd.bank];
  end

  assign rd_word = bank_rdata[rd_bank_r][rd_half_r];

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

  logic [N_LANES-1:0] pass_write;
  logic [N_LANES-1:0] refresh_write;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      pass_write[l] = i_wwr[l].valid && i_wwr[l].pass != PASS_REFRESH;
      refresh_write[l] = i_wwr[l].valid && i_wwr[l].pass == PASS_REFRESH;
    end
  end

  // Only a refresh write may land in a bank while it is read, and never on
  // the half being read
  a_no_read_while_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrd.valid |-> writing_r[i_wrd.bank] == '0
      && !(pass_write[0] && i_wwr[0].bank == i_wrd.bank)
      && !(pass_write[1] && i_wwr[1].bank == i_wrd.bank))
  else $error("ane_wstore: bank %0d read while a pass writes it", i_wrd.bank);

  a_refresh_clear_of_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrd.valid && refresh_write[i_wrd.tone[0]] |-> i_wwr[i_wrd.tone[0]].bank != i_wrd.bank)
  else
    $error("ane_wstore: refresh write met a read of tone %0d in bank %0d", i_wrd.tone, i_wrd.bank);

  a_refresh_one_tone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refresh_write != '1)
  else $error("ane_wstore: two refresh writes in one cycle");

  a_refresh_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refresh_write != '0 |-> pass_write == '0)
  else $error("ane_wstore: refresh write during a pass");

  a_read_tone_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrd.valid |-> i_wrd.tone >= TONE_LOW && i_wrd.tone <= TONE_EDGE
      && (i_wrd.tone > 1 || i_wrd.tone < -1))
  else $error("ane_wstore: read of tone %0d outside the occupied range", i_wrd.tone);

  // Both lanes carry the two tones of one pair
  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_write != '0 |-> i_wwr[0].valid && i_wwr[1].valid
      && i_wwr[0].bank == i_wwr[1].bank && i_wwr[0].pass == i_wwr[1].pass
      && i_wwr[0].first == i_wwr[1].first && i_wwr[0].last == i_wwr[1].last)
  else $error("ane_wstore: lanes out of step");

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
    a_write_tone_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr[l].valid |-> i_wwr[l].tone >= TONE_LOW && i_wwr[l].tone <= TONE_EDGE
        && (i_wwr[l].tone > 1 || i_wwr[l].tone < -1))
    else
      $error("ane_wstore: lane %0d write of tone %0d outside the occupied range", l, i_wwr[l].tone);

    a_write_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr[l].valid |-> i_wwr[l].tone[0] == 1'(l))
    else $error("ane_wstore: lane %0d write of tone %0d", l, i_wwr[l].tone);

    a_pass_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr[l].valid |-> i_wwr[l].pass inside {PASS_HDR, PASS_MIMO, PASS_MID, PASS_REFRESH})
    else $error("ane_wstore: lane %0d write of unknown pass %0d", l, i_wwr[l].pass);

    a_pass_one_ppdu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pass_write[l] && !i_wwr[l].first |-> i_wwr[l].ppdu == pass_ppdu_r[i_wwr[l].bank][l])
    else
      $error(
          "ane_wstore: lane %0d write of PPDU %0d inside a pass of PPDU %0d",
          l,
          i_wwr[l].ppdu,
          pass_ppdu_r[i_wwr[l].bank][l]
      );

    a_pass_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr[l].valid |-> i_wwr[l].bank == i_wwr[l].ppdu[0])
    else
      $error("ane_wstore: lane %0d write of PPDU %0d to bank %0d", l, i_wwr[l].ppdu, i_wwr[l].bank);

    a_pass_framing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pass_write[l] && !i_wwr[l].first |-> writing_r[i_wwr[l].bank][l])
    else $error("ane_wstore: lane %0d write to bank %0d outside a pass", l, i_wwr[l].bank);

    // A refresh writes its own PPDU's bank, raises no flag and takes no
    // part in a pass
    a_refresh_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        refresh_write[l] |-> i_ctx[i_wwr[l].bank].valid
        && i_ctx[i_wwr[l].bank].ppdu == i_wwr[l].ppdu && writing_r[i_wwr[l].bank] == '0
        && !i_wwr[l].first && !i_wwr[l].last)
    else
      $error(
          "ane_wstore: lane %0d refresh of PPDU %0d into bank %0d, which it does not own",
          l,
          i_wwr[l].ppdu,
          i_wwr[l].bank
      );

    // The reader finishes the data symbol before a midamble before it reads
    // the MID symbols, and waits for the count before the next one
    a_mid_write_no_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wwr[l].valid && i_wwr[l].pass == PASS_MID |-> !(i_wrd.valid
        && i_wrd.bank == i_wwr[l].bank))
    else $error("ane_wstore: midamble write of bank %0d during a data read", i_wwr[l].bank);
  end

  // Flags rise, and the midamble count steps, only with a last record of
  // their pass, once both lanes have written their last record since the
  // bank's latest first one. A first record of a header or MIMO pass clears
  // the MIMO flag and the count, and a midamble pass keeps both.
  logic [N_BANKS-1:0][N_LANES-1:0] last_hdr;
  logic [N_BANKS-1:0][N_LANES-1:0] last_mimo;
  logic [N_BANKS-1:0][N_LANES-1:0] last_mid;
  logic [N_BANKS-1:0][N_LANES-1:0] last_any;
  logic [N_BANKS-1:0][N_LANES-1:0] opens;
  logic [N_BANKS-1:0][N_LANES-1:0] opens_hdr;
  logic [N_BANKS-1:0][N_LANES-1:0] opens_ppdu;
  logic [N_BANKS-1:0][N_LANES-1:0] opens_mid;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      for (int l = 0; l < N_LANES; l++) begin
        logic here;
        here = i_wwr[l].valid && i_wwr[l].bank == 1'(b);
        last_hdr[b][l] = here && i_wwr[l].last && i_wwr[l].pass == PASS_HDR;
        last_mimo[b][l] = here && i_wwr[l].last && i_wwr[l].pass == PASS_MIMO;
        last_mid[b][l] = here && i_wwr[l].last && i_wwr[l].pass == PASS_MID;
        last_any[b][l] = here && i_wwr[l].last;
        opens[b][l] = here && i_wwr[l].first;
        opens_hdr[b][l] = here && i_wwr[l].first && i_wwr[l].pass == PASS_HDR;
        opens_ppdu[b][l] = here && i_wwr[l].first && i_wwr[l].pass != PASS_MID;
        opens_mid[b][l] = here && i_wwr[l].first && i_wwr[l].pass == PASS_MID;
      end
    end
  end

  for (genvar b = 0; b < N_BANKS; b++) begin : g_flag_check
    a_flags_cleared_on_reassign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && reassigned[b] |=> !o_wflag.hdr_done[b] && !o_wflag.mimo_done[b]
        && o_wflag.mid_done[b] == '0)
    else $error("ane_wstore: flag of bank %0d left set when its entry took a new PPDU", b);

    a_hdr_flag_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_past_valid_r && $rose(
        flag_r.hdr_done[b]
    ) |-> $past(
        last_hdr[b] != '0 && (ended_r[b] | last_any[b]) == '1 && (opens[b] & ~last_hdr[b]) == '0
    ))
    else $error("ane_wstore: header flag of bank %0d rose before both lanes ended", b);

    a_mimo_flag_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_past_valid_r && $rose(
        flag_r.mimo_done[b]
    ) |-> $past(
        last_mimo[b] != '0 && (ended_r[b] | last_any[b]) == '1 && (opens[b] & ~last_mimo[b]) == '0
    ))
    else $error("ane_wstore: MIMO flag of bank %0d rose before both lanes ended", b);

    a_mid_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_past_valid_r && flag_r.mid_done[b] != $past(
        flag_r.mid_done[b]
    ) |-> flag_r.mid_done[b] == '0 && $past(
        reassigned[b] || opens_ppdu[b] != '0
    ) || flag_r.mid_done[b] == $past(
        flag_r.mid_done[b]
    ) + 1'b1 && $past(
        last_mid[b] != '0 && (ended_r[b] | last_any[b]) == '1 && (opens[b] & ~last_mid[b]) == '0
    ))
    else $error("ane_wstore: midamble count of bank %0d stepped before both lanes ended", b);

    a_mid_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pass_end[b].mid && !reassigned[b] |-> flag_r.mid_done[b] != '1)
    else $error("ane_wstore: midamble count of bank %0d wrapped", b);

    a_flag_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && opens_ppdu[b] != '0 && (last_hdr[b] | last_mimo[b]) == '0
        |=> !flag_r.mimo_done[b] && flag_r.mid_done[b] == '0 && !($past(
        opens_hdr[b] != '0
    ) && flag_r.hdr_done[b]))
    else $error("ane_wstore: flag of bank %0d still set after a pass began", b);

    a_mid_keeps_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && opens_mid[b] != '0 && opens_ppdu[b] == '0 && !reassigned[b]
        && (last_hdr[b] | last_mimo[b]) == '0 |=> $stable(
        flag_r.hdr_done[b]
    ) && $stable(
        flag_r.mimo_done[b]
    ))
    else $error("ane_wstore: midamble pass changed the header or MIMO flag of bank %0d", b);
  end
`endif

endmodule
