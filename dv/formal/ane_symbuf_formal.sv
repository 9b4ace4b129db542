// Formal harness of the symbol buffer at 512 points. The FFT writer is free
// but keeps the feeder's credit rule, and context, CFO verdicts, flags,
// midamble counts and pause are free within the rules of the interface page.
module ane_symbuf_formal
  import ane_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input fft_out_t   i_fft,
    input ctx_table_t i_ctx,
    input icfo_t      i_icfo,
    input wflag_t     i_wflag,
    input logic       i_pause
);

  localparam int unsigned SEQ_W = 3;
  localparam int unsigned N_PILOT = 16;
  localparam int signed K_MAX = 241;
  localparam int signed PILOT_TOP = 17 + 30 * (N_PILOT / 2 - 1);
  localparam logic [BIN_IDX_W-1:0] BIN_MASK = 11'd511;
  localparam logic [PAIR_IDX_W-1:0] PAIR_MASK = 10'd255;
  localparam int unsigned WORD_W = $bits(ant16_t);
  localparam int unsigned RAM_SEQ_W = 4;

  // Read regions, in the order a read walks them
  localparam logic [1:0] R_EXT = 2'd0;
  localparam logic [1:0] R_OCC = 2'd1;
  localparam logic [1:0] R_PILOT = 2'd2;
  localparam logic [1:0] R_DATA = 2'd3;

  localparam logic [1:0] B_FREE = 2'd0;
  localparam logic [1:0] B_FILL = 2'd1;
  localparam logic [1:0] B_FULL = 2'd2;

  typedef logic signed [TONE_W-1:0] tone_t;

  carrier_t carrier;
  logic [1:0] bank_release;
  train_t train;
  ytone_t ytone;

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
      .i_track       ('0),
      .i_wptr        ('0),
      .i_refresh_busy(1'b0),
      .o_train       (train),
      .o_ytone       (ytone),
      .o_hold_cycles ()
  );

  // Reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  //--------------------------------------------------------------------------
  // Tone plan of the air interface page, written out independently
  //--------------------------------------------------------------------------
  function automatic logic is_pilot(input tone_t k);
    logic hit;
    hit = 1'b0;
    for (int j = 0; j < N_PILOT / 2; j++) begin
      if (k == tone_t'(17 + 30 * j) || k == -tone_t'(17 + 30 * j)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic is_occupied(input tone_t k);
    return (k >= 2 && k <= tone_t'(K_MAX)) || (k <= -2 && k >= -tone_t'(K_MAX));
  endfunction

  function automatic logic is_data(input tone_t k);
    return is_occupied(k) && !is_pilot(k);
  endfunction

  function automatic tone_t pilot_tone(input logic [PILOT_IDX_W-1:0] p);
    return (p < PILOT_IDX_W'(N_PILOT / 2)) ? -tone_t'(PILOT_TOP) + tone_t'(30) * tone_t'(p)
        : tone_t'(17) + tone_t'(30) * (tone_t'(p) - tone_t'(N_PILOT / 2));
  endfunction

  // LTF2, MLTF1 to MLTF4, MID and the unused codes past MID read as training
  function automatic logic [1:0] first_region(input kind_e kind);
    case (kind)
      KIND_LTF1: return R_EXT;
      KIND_HDR, KIND_DATA: return R_PILOT;
      default: return R_OCC;
    endcase
  endfunction

  function automatic tone_t first_tone(input kind_e kind);
    case (kind)
      KIND_LTF1: return -tone_t'(K_MAX + 16);
      KIND_HDR, KIND_DATA: return -tone_t'(PILOT_TOP);
      default: return -tone_t'(K_MAX);
    endcase
  endfunction

  function automatic logic is_last(input logic [1:0] region, input tone_t k);
    case (region)
      R_EXT:   return k == tone_t'(K_MAX + 16);
      R_OCC:   return k == tone_t'(K_MAX - 1);
      R_PILOT: return 1'b0;
      default: return k == tone_t'(K_MAX);
    endcase
  endfunction

  function automatic logic [1:0] next_region(input logic [1:0] region, input tone_t k);
    return (region == R_PILOT && k == tone_t'(PILOT_TOP)) ? R_DATA : region;
  endfunction

  function automatic tone_t next_tone(input logic [1:0] region, input tone_t k);
    case (region)
      R_EXT: return k + tone_t'(2);
      R_OCC: return (k == -tone_t'(3)) ? tone_t'(2) : k + tone_t'(2);
      R_PILOT: begin
        if (k == tone_t'(PILOT_TOP)) return -tone_t'(K_MAX);
        return (k == -tone_t'(17)) ? tone_t'(17) : k + tone_t'(30);
      end
      default: begin
        if (is_data(k + tone_t'(1))) return k + tone_t'(1);
        if (is_data(k + tone_t'(2))) return k + tone_t'(2);
        if (is_data(k + tone_t'(3))) return k + tone_t'(3);
        return k + tone_t'(4);
      end
    endcase
  endfunction

  function automatic logic live(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && ctx[ppdu[0]].ppdu == ppdu && !ctx[ppdu[0]].aborted;
  endfunction

  function automatic logic [BIN_IDX_W-1:0] bin_of(input tone_t k, input logic signed [1:0] shift);
    return BIN_IDX_W'(k + tone_t'(16) * tone_t'(shift)) & BIN_MASK;
  endfunction

  // Word that the RAM stand-in hands back for a bin of a symbol: the address
  // in the half, the half, and the symbol number
  function automatic logic [PAIR_IDX_W+RAM_SEQ_W-1:0] word_of(input logic [BIN_IDX_W-1:0] bin,
                                                              input logic [SEQ_W-1:0] seq);
    return {seq, bin[0], bin[BIN_IDX_W-1:1]};
  endfunction

  //--------------------------------------------------------------------------
  // Writer: symbols go to the banks in turn and each opens only with the
  // bank's credit, which reset and a release pulse set and an opening takes,
  // as the feeder starts a window's feed. Its pairs may then come at any
  // pace, as a flush delivers them. Every word carries the symbol number and
  // its half, which the RAM stand-in hands back on each read.
  //--------------------------------------------------------------------------
  logic [1:0] bank_r[2];
  logic [1:0] credit_r;
  logic [1:0] release_r;
  tag_t bank_tag_r[2];
  logic wr_bank_r;
  logic [SEQ_W-1:0] wr_seq_r;
  logic [PPDU_W-1:0] wr_ppdu_r;
  logic [SEQ_W-1:0] fft_seq;
  logic symbol_opens;
  logic [WORD_W-1:0] fft_word[2];

  assign fft_word[0] = i_fft.y[0];
  assign fft_word[1] = i_fft.y[1];
  assign symbol_opens = i_fft.valid && bank_r[wr_bank_r] != B_FILL;
  assign fft_seq = symbol_opens ? wr_seq_r + 1'b1 : wr_seq_r;

  always_comb begin
    if (i_rst_n && i_fft.valid) begin
      assume ((i_fft.pair & ~PAIR_MASK) == '0);
      assume (fft_word[0][RAM_SEQ_W-1:0] == {fft_seq, 1'b0});
      assume (fft_word[1][RAM_SEQ_W-1:0] == {fft_seq, 1'b1});
      assume (i_fft.tag.offset == OFFSET_W'(fft_seq));
      if (symbol_opens) begin
        assume (credit_r[wr_bank_r]);
        assume (i_fft.tag.ppdu == wr_ppdu_r || i_fft.tag.ppdu == wr_ppdu_r + 1'b1);
      end else begin
        assume (i_fft.tag == bank_tag_r[wr_bank_r]);
      end
    end
  end

  // CFO verdicts: one per PPDU, after its LTF1 has been read out. A verdict
  // is held while its entry keeps the PPDU live and is lost for good after.
  logic [1:0] ltf1_read_r;
  logic [PPDU_W-1:0] ltf1_ppdu_r[2];
  logic [1:0] icfo_known_r;
  logic [PPDU_W-1:0] icfo_ppdu_r[2];
  logic signed [1:0] icfo_shift_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      icfo_known_r <= '0;
      ltf1_read_r  <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (i_icfo.valid && i_icfo.ppdu[0] == 1'(e)) begin
          icfo_known_r[e] <= 1'b1;
          icfo_ppdu_r[e]  <= i_icfo.ppdu;
          icfo_shift_r[e] <= i_icfo.shift;
        end else if (!live(i_ctx, icfo_ppdu_r[e])) begin
          icfo_known_r[e] <= 1'b0;
        end
      end
      if (train.valid && train.last && train.tag.kind == KIND_LTF1) begin
        ltf1_read_r[train.tag.ppdu[0]] <= 1'b1;
        ltf1_ppdu_r[train.tag.ppdu[0]] <= train.tag.ppdu;
      end
    end
  end

  always_comb begin
    if (i_rst_n && i_icfo.valid) begin
      assume (i_icfo.shift != 2'sb10);
      assume (ltf1_read_r[i_icfo.ppdu[0]] && ltf1_ppdu_r[i_icfo.ppdu[0]] == i_icfo.ppdu);
      for (int b = 0; b < 2; b++) begin
        if (bank_r[b] != B_FREE && bank_tag_r[b].ppdu[0] == i_icfo.ppdu[0]) begin
          assume (bank_tag_r[b].ppdu == i_icfo.ppdu);
        end
      end
      if (icfo_known_r[i_icfo.ppdu[0]] && icfo_ppdu_r[i_icfo.ppdu[0]] == i_icfo.ppdu) begin
        assume (i_icfo.shift == icfo_shift_r[i_icfo.ppdu[0]]);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Reference reader: banks in turn, a symbol held from its first bin until
  // its last tone is issued or its PPDU is found dead
  //--------------------------------------------------------------------------
  logic rd_bank_r;
  logic rd_open_r;
  tag_t rd_tag;
  logic rd_full;
  logic rd_dead;
  logic [1:0] rd_region_r;
  tone_t rd_tone_r;
  logic [PILOT_IDX_W-1:0] rd_pidx_r;
  logic [SEQ_W-1:0] rd_seq;
  logic signed [1:0] rd_shift;
  logic rd_end;

  logic issue;
  logic issue_pair;
  logic [1:0] issue_region;
  tone_t issue_tone;
  logic [PILOT_IDX_W-1:0] issue_pidx;
  logic issue_first;
  logic issue_last;
  logic [BIN_IDX_W-1:0] issue_bin0;
  logic [BIN_IDX_W-1:0] issue_bin1;
  logic [BIN_IDX_W-1:0] issue_even;
  logic [BIN_IDX_W-1:0] issue_odd;
  logic [1:0] half_en[2];
  logic [PAIR_IDX_W-1:0] half_addr[2][2];
  logic [1:0] read_en;

  assign rd_tag = bank_tag_r[rd_bank_r];
  assign rd_full = bank_r[rd_bank_r] == B_FULL;
  assign rd_dead = rd_full && !live(i_ctx, rd_tag.ppdu);
  assign rd_seq = SEQ_W'(rd_tag.offset);
  assign rd_shift = (rd_tag.kind == KIND_LTF1) ? 2'sd0 : icfo_shift_r[rd_tag.ppdu[0]];

  // The bank RAM ports show every read the buffer issues
  assign half_en[0][0] = u_dut.g_bank[0].g_half[0].u_ram.i_en && !u_dut.g_bank[0].g_half[0].u_ram.i_we;
  assign half_en[0][1] = u_dut.g_bank[0].g_half[1].u_ram.i_en && !u_dut.g_bank[0].g_half[1].u_ram.i_we;
  assign half_en[1][0] = u_dut.g_bank[1].g_half[0].u_ram.i_en && !u_dut.g_bank[1].g_half[0].u_ram.i_we;
  assign half_en[1][1] = u_dut.g_bank[1].g_half[1].u_ram.i_en && !u_dut.g_bank[1].g_half[1].u_ram.i_we;
  assign half_addr[0][0] = u_dut.g_bank[0].g_half[0].u_ram.i_addr;
  assign half_addr[0][1] = u_dut.g_bank[0].g_half[1].u_ram.i_addr;
  assign half_addr[1][0] = u_dut.g_bank[1].g_half[0].u_ram.i_addr;
  assign half_addr[1][1] = u_dut.g_bank[1].g_half[1].u_ram.i_addr;
  assign read_en[0] = |half_en[0];
  assign read_en[1] = |half_en[1];
  assign issue = |read_en;
  assign issue_region = 2'(u_dut.seq_r);
  assign issue_pair = issue_region == R_EXT || issue_region == R_OCC;
  assign issue_bin0 = bin_of(issue_tone, rd_shift);
  assign issue_bin1 = bin_of(issue_tone + tone_t'(1), rd_shift);
  assign issue_even = issue_bin0[0] ? issue_bin1 : issue_bin0;
  assign issue_odd = issue_bin0[0] ? issue_bin0 : issue_bin1;
  assign issue_tone = u_dut.tone_r;
  assign issue_pidx = u_dut.pidx_r;
  assign issue_first = !rd_open_r;
  assign issue_last = is_last(issue_region, issue_tone);
  assign rd_end = rd_dead || (issue && issue_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r[0] <= B_FREE;
      bank_r[1] <= B_FREE;
      credit_r  <= 2'b11;
      release_r <= 2'b00;
      wr_bank_r <= 1'b0;
      wr_seq_r  <= '0;
      wr_ppdu_r <= '0;
      rd_bank_r <= 1'b0;
      rd_open_r <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        release_r[b] <= rd_end && rd_bank_r == 1'(b);
        if (release_r[b]) begin
          credit_r[b] <= 1'b1;
        end else if (symbol_opens && wr_bank_r == 1'(b)) begin
          credit_r[b] <= 1'b0;
        end
      end
      if (rd_end) begin
        bank_r[rd_bank_r] <= B_FREE;
        rd_bank_r <= !rd_bank_r;
        rd_open_r <= 1'b0;
      end else if (issue) begin
        rd_open_r <= 1'b1;
      end
      if (i_fft.valid) begin
        bank_r[wr_bank_r] <= i_fft.last ? B_FULL : B_FILL;
        bank_tag_r[wr_bank_r] <= i_fft.tag;
        wr_seq_r <= fft_seq;
        wr_ppdu_r <= i_fft.tag.ppdu;
        if (i_fft.last) begin
          wr_bank_r <= !wr_bank_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_region_r <= issue_region;
      rd_tone_r   <= issue_tone;
      rd_pidx_r   <= issue_pidx;
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------
  logic check;

  assign check = i_rst_n && started_r;

  // A bank is released by one pulse per symbol, in the cycle after its read
  // ends or its symbol is found dead, so a writer that keeps the credit rule
  // never reaches a bank that holds a symbol (the flush case included)
  always_comb begin
    if (check) begin
      assert (bank_release == release_r);
      if (i_fft.valid) begin
        assert (bank_r[wr_bank_r] != B_FULL);
        assert (bank_r[wr_bank_r] == B_FILL || bank_r[wr_bank_r] == B_FREE);
      end
    end
  end

  // Each read takes the oldest held symbol, once, tone by tone in the plan
  always_comb begin
    if (check && issue) begin
      assert (read_en[rd_bank_r] && !read_en[!rd_bank_r]);
      assert (rd_full && !rd_dead);
      assert (!(i_fft.valid && wr_bank_r == rd_bank_r));
      if (issue_first) begin
        assert (issue_region == first_region(rd_tag.kind));
        assert (issue_tone == first_tone(rd_tag.kind));
        assert (issue_region != R_PILOT || issue_pidx == '0);
      end else begin
        assert (issue_region == next_region(rd_region_r, rd_tone_r));
        assert (issue_tone == next_tone(rd_region_r, rd_tone_r));
        assert (issue_region != R_PILOT || issue_pidx == rd_pidx_r + 1'b1);
      end
      assert (u_dut.issue_last == issue_last);
      if (rd_tag.kind != KIND_LTF1) begin
        assert (icfo_known_r[rd_tag.ppdu[0]] && icfo_ppdu_r[rd_tag.ppdu[0]] == rd_tag.ppdu);
      end
      if (issue_pair) begin
        assert (half_en[rd_bank_r] == 2'b11);
        assert (half_addr[rd_bank_r][0] == issue_even[BIN_IDX_W-1:1]);
        assert (half_addr[rd_bank_r][1] == issue_odd[BIN_IDX_W-1:1]);
      end else begin
        assert (half_en[rd_bank_r] == (issue_bin0[0] ? 2'b10 : 2'b01));
        assert (half_addr[rd_bank_r][issue_bin0[0]] == issue_bin0[BIN_IDX_W-1:1]);
      end
    end
  end

  // Outputs: each issued tone two cycles later, from its own symbol
  logic [1:0] out_valid_r;
  logic [1:0] out_train_r;
  logic [1:0] out_first_r;
  logic [1:0] out_last_r;
  logic [1:0] out_pilot_r;
  tone_t out_tone_r[2];
  tag_t out_tag_r[2];
  logic [SEQ_W-1:0] out_seq_r[2];
  logic [BIN_IDX_W-1:0] out_bin0_r[2];
  logic [BIN_IDX_W-1:0] out_bin1_r[2];
  logic [WORD_W-1:0] out_word;
  logic [WORD_W-1:0] out_word1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= {out_valid_r[0], issue};
    end
    out_train_r <= {out_train_r[0], issue_region == R_EXT || issue_region == R_OCC};
    out_first_r <= {out_first_r[0], issue_first};
    out_last_r  <= {out_last_r[0], issue_last};
    out_pilot_r <= {out_pilot_r[0], issue_region == R_PILOT};
    out_tone_r  <= '{issue_tone, out_tone_r[0]};
    out_tag_r   <= '{rd_tag, out_tag_r[0]};
    out_seq_r   <= '{rd_seq, out_seq_r[0]};
    out_bin0_r  <= '{issue_bin0, out_bin0_r[0]};
    out_bin1_r  <= '{issue_bin1, out_bin1_r[0]};
  end

  assign out_word  = train.valid ? train.y[0] : ytone.y;
  assign out_word1 = train.y[1];

  always_comb begin
    if (check) begin
      assert (train.valid == (out_valid_r[1] && out_train_r[1]));
      assert (ytone.valid == (out_valid_r[1] && !out_train_r[1]));
      if (train.valid || ytone.valid) begin
        assert ((train.valid ? train.tone : ytone.tone) == out_tone_r[1]);
        assert ((train.valid ? train.first : ytone.first) == out_first_r[1]);
        assert ((train.valid ? train.last : ytone.last) == out_last_r[1]);
        assert ((train.valid ? train.tag : ytone.tag) == out_tag_r[1]);
        assert (out_word[PAIR_IDX_W+RAM_SEQ_W-1:0] == word_of(out_bin0_r[1], out_seq_r[1]));
      end
      if (train.valid) begin
        assert (out_word1[PAIR_IDX_W+RAM_SEQ_W-1:0] == word_of(out_bin1_r[1], out_seq_r[1]));
      end
      if (ytone.valid) begin
        assert (ytone.pilot == out_pilot_r[1]);
      end
    end
  end

  // Read gate of the unit page. A reader that waits on a full symbol of a
  // live PPDU starts in the next cycle exactly when the gate is open: LTF1
  // at once, HDR on the verdict and hdr_done, DATA 0 on the verdict and
  // mimo_done, DATA j M (j >= 1) on the verdict and mid_done >= j, every
  // other symbol on the verdict.
  function automatic logic gate_of(input tag_t tag, input ctx_t ctx, input wflag_t wflag,
                                   input logic verdict);
    logic after_mid;
    logic [DSYM_W-1:0] count;
    logic open;
    case (ctx.hdr.mid_period)
      MID_16: begin
        after_mid = tag.dsym % 16 == 0;
        count = tag.dsym / 16;
      end
      MID_32: begin
        after_mid = tag.dsym % 32 == 0;
        count = tag.dsym / 32;
      end
      MID_64: begin
        after_mid = tag.dsym % 64 == 0;
        count = tag.dsym / 64;
      end
      default: begin
        after_mid = 1'b0;
        count = '0;
      end
    endcase
    open = verdict;
    if (tag.kind == KIND_LTF1) begin
      open = 1'b1;
    end else if (tag.kind == KIND_HDR) begin
      open = verdict && wflag.hdr_done[tag.ppdu[0]];
    end else if (tag.kind == KIND_DATA && tag.dsym == '0) begin
      open = verdict && wflag.mimo_done[tag.ppdu[0]];
    end else if (tag.kind == KIND_DATA && after_mid) begin
      open = verdict && DSYM_W'(wflag.mid_done[tag.ppdu[0]]) >= count;
    end
    return open;
  endfunction

  logic waiting_r;
  logic gate_r;

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n && u_dut.read_state_r == 0 && rd_full && !rd_dead;
    gate_r <= gate_of(
        rd_tag,
        i_ctx[rd_tag.ppdu[0]],
        i_wflag,
        icfo_known_r[rd_tag.ppdu[0]] && icfo_ppdu_r[rd_tag.ppdu[0]] == rd_tag.ppdu
    );
  end

  always_comb begin
    if (check && waiting_r) begin
      assert ((u_dut.read_state_r == 1) == gate_r);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants that make the proof inductive
  //--------------------------------------------------------------------------
  logic [PAIR_IDX_W+RAM_SEQ_W-1:0] ram_word[2][2];

  assign ram_word[0][0] = u_dut.g_bank[0].g_half[0].u_ram.rdata_r[PAIR_IDX_W+RAM_SEQ_W-1:0];
  assign ram_word[0][1] = u_dut.g_bank[0].g_half[1].u_ram.rdata_r[PAIR_IDX_W+RAM_SEQ_W-1:0];
  assign ram_word[1][0] = u_dut.g_bank[1].g_half[0].u_ram.rdata_r[PAIR_IDX_W+RAM_SEQ_W-1:0];
  assign ram_word[1][1] = u_dut.g_bank[1].g_half[1].u_ram.rdata_r[PAIR_IDX_W+RAM_SEQ_W-1:0];

  always_comb begin
    if (check) begin
      // The channel update is off here
      assert (!u_dut.track_on_r && !u_dut.hold_on_r && u_dut.flight_r == '0);
      assert (u_dut.wr_bank_r == wr_bank_r && u_dut.rd_bank_r == rd_bank_r);
      assert (u_dut.icfo_known_r == icfo_known_r);
      for (int e = 0; e < 2; e++) begin
        if (icfo_known_r[e]) begin
          assert (icfo_ppdu_r[e][0] == 1'(e));
          assert (u_dut.icfo_ppdu_r[e] == icfo_ppdu_r[e] && u_dut.icfo_shift_r[e] == icfo_shift_r[e]);
        end
      end
      for (int b = 0; b < 2; b++) begin
        assert (2'(u_dut.bank_state_r[b]) == bank_r[b]);
        if (bank_r[b] != B_FREE) begin
          assert (u_dut.bank_tag_r[b] == bank_tag_r[b]);
        end
      end
      assert (u_dut.g_bank[0].g_half[0].u_ram.seq_r == {SEQ_W'(bank_tag_r[0].offset), 1'b0}
          || bank_r[0] == B_FREE);
      assert (u_dut.g_bank[0].g_half[1].u_ram.seq_r == {SEQ_W'(bank_tag_r[0].offset), 1'b1}
          || bank_r[0] == B_FREE);
      assert (u_dut.g_bank[1].g_half[0].u_ram.seq_r == {SEQ_W'(bank_tag_r[1].offset), 1'b0}
          || bank_r[1] == B_FREE);
      assert (u_dut.g_bank[1].g_half[1].u_ram.seq_r == {SEQ_W'(bank_tag_r[1].offset), 1'b1}
          || bank_r[1] == B_FREE);
      for (int b = 0; b < 2; b++) begin
        assert (u_dut.o_bank_release[b] == release_r[b]);
        assert (!credit_r[b] || (bank_r[b] == B_FREE && !release_r[b]));
        assert (bank_r[b] != B_FREE || credit_r[b] || release_r[b]);
        assert (!release_r[b] || bank_r[b] == B_FREE);
      end
      assert (bank_r[wr_bank_r] != B_FILL || SEQ_W'(bank_tag_r[wr_bank_r].offset) == wr_seq_r);
      assert (bank_r[!wr_bank_r] != B_FILL);
      assert (bank_r[0] != 2'd3 && bank_r[1] != 2'd3);
      assert (bank_r[wr_bank_r] != B_FULL || bank_r[!wr_bank_r] == B_FULL);
      assert (bank_r[rd_bank_r] != B_FREE || bank_r[!rd_bank_r] == B_FREE);
      assert (bank_r[!wr_bank_r] != B_FREE || rd_bank_r == wr_bank_r);
      if (bank_r[!wr_bank_r] == B_FULL) begin
        assert (SEQ_W'(bank_tag_r[!wr_bank_r].offset)
            == (bank_r[wr_bank_r] == B_FILL ? wr_seq_r - 1'b1 : wr_seq_r));
        assert (rd_bank_r == (bank_r[wr_bank_r] == B_FULL ? wr_bank_r : !wr_bank_r));
      end
      if (bank_r[wr_bank_r] == B_FULL) begin
        assert (SEQ_W'(bank_tag_r[wr_bank_r].offset) == wr_seq_r - 1'b1);
      end
      assert ((u_dut.read_state_r == 1) == rd_open_r || (u_dut.read_state_r == 1 && u_dut.first_r));
      if (u_dut.read_state_r == 1) begin
        assert (rd_full);
        assert (u_dut.first_r == !rd_open_r);
        assert (u_dut.offset_r == tone_t'(16) * tone_t'(rd_shift));
        assert (rd_tag.kind == KIND_LTF1
            || (icfo_known_r[rd_tag.ppdu[0]] && icfo_ppdu_r[rd_tag.ppdu[0]] == rd_tag.ppdu));
        if (u_dut.first_r) begin
          assert (issue_region == first_region(rd_tag.kind));
          assert (issue_tone == first_tone(rd_tag.kind));
          assert (u_dut.pidx_r == '0);
          assert (u_dut.next_pilot_r == -tone_t'(PILOT_TOP));
        end else begin
          assert (issue_region == next_region(rd_region_r, rd_tone_r));
          assert (issue_tone == next_tone(rd_region_r, rd_tone_r));
          assert (!is_last(rd_region_r, rd_tone_r));
          // The data pass counts its own pilots from 0
          assert (rd_region_r != R_PILOT
              || u_dut.pidx_r == (issue_region == R_PILOT ? rd_pidx_r + 1'b1 : '0));
          assert (rd_region_r == first_region(
              rd_tag.kind
          ) || (rd_region_r == R_DATA && first_region(
              rd_tag.kind
          ) == R_PILOT));
        end
        case (issue_region)
          R_EXT: begin
            assert (issue_tone >= -tone_t'(K_MAX + 16) && issue_tone <= tone_t'(K_MAX + 16));
            assert (issue_tone[0]);
          end
          R_OCC: begin
            assert (is_occupied(issue_tone) && is_occupied(issue_tone + tone_t'(1)));
            assert (issue_tone[0] == (issue_tone < 0));
          end
          R_PILOT: begin
            assert (u_dut.pidx_r < PILOT_IDX_W'(N_PILOT));
            assert (issue_tone == pilot_tone(u_dut.pidx_r));
            assert (u_dut.next_pilot_r == -tone_t'(PILOT_TOP));
          end
          default: begin
            assert (is_data(issue_tone));
            assert (u_dut.next_pilot_r > issue_tone);
            assert (is_pilot(u_dut.next_pilot_r) || u_dut.next_pilot_r == tone_t'(PILOT_TOP + 30));
            for (int j = 0; j < N_PILOT / 2; j++) begin
              assert (!(issue_tone < tone_t'(17 + 30 * j) && tone_t'(17 + 30 * j) < u_dut.next_pilot_r));
              assert (!(issue_tone < -tone_t'(17 + 30 * j) && -tone_t'(17 + 30 * j) < u_dut.next_pilot_r));
            end
          end
        endcase
      end
      assert (u_dut.issued_valid_r == out_valid_r[0]);
      if (out_valid_r[0]) begin
        assert (u_dut.issued_tone_r == out_tone_r[0]);
        assert (u_dut.issued_tag_r == out_tag_r[0]);
        assert (u_dut.issued_first_r == out_first_r[0]);
        assert (u_dut.issued_last_r == out_last_r[0]);
        assert (u_dut.issued_train_r == out_train_r[0]);
        assert (u_dut.issued_pilot_r == out_pilot_r[0]);
        assert (u_dut.issued_odd_r == out_bin0_r[0][0]);
        assert (ram_word[u_dut.issued_bank_r][out_bin0_r[0][0]] == word_of(
            out_bin0_r[0], out_seq_r[0]
        ));
        if (u_dut.issued_train_r) begin
          assert (ram_word[u_dut.issued_bank_r][out_bin1_r[0][0]] ==
                  word_of(out_bin1_r[0], out_seq_r[0]));
        end
      end
    end
  end

endmodule
