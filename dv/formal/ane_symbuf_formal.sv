// Formal harness of the symbol buffer at 512 points. The FFT writer is free
// but keeps the feeder's bank rule, and context, CFO verdicts, flags and
// pause are free within the rules of the interface page.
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

  localparam int unsigned SEQ_W = 4;
  localparam int unsigned N_PILOT = 16;
  localparam int signed K_MAX = 241;
  localparam int signed PILOT_TOP = 17 + 30 * (N_PILOT / 2 - 1);
  localparam logic [BIN_IDX_W-1:0] BIN_MASK = 11'd511;
  localparam int unsigned WORD_W = $bits(ant16_t);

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
  logic [1:0] bank_busy;
  train_t train;
  ytone_t ytone;

  assign carrier.bw = BW_80;
  assign carrier.ant_mask = '1;

  ane_symbuf u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_carrier  (carrier),
      .i_fft      (i_fft),
      .o_bank_busy(bank_busy),
      .i_ctx      (i_ctx),
      .i_icfo     (i_icfo),
      .i_wflag    (i_wflag),
      .i_pause    (i_pause),
      .o_train    (train),
      .o_ytone    (ytone)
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
      R_EXT: return k == tone_t'(K_MAX + 16);
      R_PILOT: return 1'b0;
      default: return k == tone_t'(K_MAX);
    endcase
  endfunction

  function automatic logic [1:0] next_region(input logic [1:0] region, input tone_t k);
    return (region == R_PILOT && k == tone_t'(PILOT_TOP)) ? R_DATA : region;
  endfunction

  function automatic tone_t next_tone(input logic [1:0] region, input tone_t k);
    case (region)
      R_EXT: return k + tone_t'(1);
      R_OCC: return (k == -tone_t'(2)) ? tone_t'(2) : k + tone_t'(1);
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

  //--------------------------------------------------------------------------
  // Writer: symbols go to the banks in turn and each opens only on a bank
  // that the buffer shows free, as the feeder holds a window's last sample
  // until then. Its bins may then come at any pace, as a flush delivers
  // them. Every word carries the symbol number, which the RAM stand-in
  // hands back on each read.
  //--------------------------------------------------------------------------
  logic [1:0] bank_r[2];
  tag_t bank_tag_r[2];
  logic wr_bank_r;
  logic [SEQ_W-1:0] wr_seq_r;
  logic [PPDU_W-1:0] wr_ppdu_r;
  logic [SEQ_W-1:0] fft_seq;
  logic symbol_opens;
  logic [WORD_W-1:0] fft_word;

  assign fft_word = i_fft.y;
  assign symbol_opens = i_fft.valid && bank_r[wr_bank_r] != B_FILL;
  assign fft_seq = symbol_opens ? wr_seq_r + 1'b1 : wr_seq_r;

  always_comb begin
    if (i_rst_n && i_fft.valid) begin
      assume ((i_fft.bin & ~BIN_MASK) == '0);
      assume (fft_word[SEQ_W-1:0] == fft_seq);
      assume (i_fft.tag.offset == OFFSET_W'(fft_seq));
      if (symbol_opens) begin
        assume (!bank_busy[wr_bank_r]);
        assume (i_fft.tag.ppdu == wr_ppdu_r || i_fft.tag.ppdu == wr_ppdu_r + 1'b1);
      end else begin
        assume (i_fft.tag == bank_tag_r[wr_bank_r]);
      end
    end
  end

  // CFO verdicts: one per PPDU, after its LTF1 has been read out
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
      if (i_icfo.valid) begin
        icfo_known_r[i_icfo.ppdu[0]] <= 1'b1;
        icfo_ppdu_r[i_icfo.ppdu[0]]  <= i_icfo.ppdu;
        icfo_shift_r[i_icfo.ppdu[0]] <= i_icfo.shift;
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
  logic [1:0] issue_region;
  tone_t issue_tone;
  logic [PILOT_IDX_W-1:0] issue_pidx;
  logic issue_first;
  logic issue_last;
  logic [1:0] read_en;

  assign rd_tag = bank_tag_r[rd_bank_r];
  assign rd_full = bank_r[rd_bank_r] == B_FULL;
  assign rd_dead = rd_full && !live(i_ctx, rd_tag.ppdu);
  assign rd_seq = SEQ_W'(rd_tag.offset);
  assign rd_shift = (rd_tag.kind == KIND_LTF1) ? 2'sd0 : icfo_shift_r[rd_tag.ppdu[0]];

  // The bank RAM ports show every read the buffer issues
  assign read_en[0] = u_dut.g_bank[0].u_ram.i_en && !u_dut.g_bank[0].u_ram.i_we;
  assign read_en[1] = u_dut.g_bank[1].u_ram.i_en && !u_dut.g_bank[1].u_ram.i_we;
  assign issue = |read_en;
  assign issue_region = 2'(u_dut.seq_r);
  assign issue_tone = u_dut.tone_r;
  assign issue_pidx = u_dut.pidx_r;
  assign issue_first = !rd_open_r;
  assign issue_last = is_last(issue_region, issue_tone);
  assign rd_end = rd_dead || (issue && issue_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r[0] <= B_FREE;
      bank_r[1] <= B_FREE;
      wr_bank_r <= 1'b0;
      wr_seq_r <= '0;
      wr_ppdu_r <= '0;
      rd_bank_r <= 1'b0;
      rd_open_r <= 1'b0;
    end else begin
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
      rd_tone_r <= issue_tone;
      rd_pidx_r <= issue_pidx;
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------
  logic check;

  assign check = i_rst_n && started_r;

  // A bank holding a symbol shows busy until the symbol's read is over, so
  // the writer never reaches it (the flush case included)
  always_comb begin
    if (check) begin
      assert (bank_busy[0] == (bank_r[0] != B_FREE));
      assert (bank_busy[1] == (bank_r[1] != B_FREE));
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
      if (read_en[rd_bank_r]) begin
        assert ((rd_bank_r ? u_dut.g_bank[1].u_ram.i_addr : u_dut.g_bank[0].u_ram.i_addr)
            == (BIN_IDX_W'(issue_tone + tone_t'(16) * tone_t'(rd_shift)) & BIN_MASK));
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
  logic [BIN_IDX_W-1:0] out_bin_r[2];
  logic [WORD_W-1:0] out_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= {out_valid_r[0], issue};
    end
    out_train_r <= {out_train_r[0], issue_region == R_EXT || issue_region == R_OCC};
    out_first_r <= {out_first_r[0], issue_first};
    out_last_r <= {out_last_r[0], issue_last};
    out_pilot_r <= {out_pilot_r[0], issue_region == R_PILOT};
    out_tone_r <= '{issue_tone, out_tone_r[0]};
    out_tag_r <= '{rd_tag, out_tag_r[0]};
    out_seq_r <= '{rd_seq, out_seq_r[0]};
    out_bin_r <= '{BIN_IDX_W'(issue_tone + tone_t'(16) * tone_t'(rd_shift)) & BIN_MASK,
                  out_bin_r[0]};
  end

  assign out_word = train.valid ? train.y : ytone.y;

  always_comb begin
    if (check) begin
      assert (train.valid == (out_valid_r[1] && out_train_r[1]));
      assert (ytone.valid == (out_valid_r[1] && !out_train_r[1]));
      if (train.valid || ytone.valid) begin
        assert ((train.valid ? train.tone : ytone.tone) == out_tone_r[1]);
        assert ((train.valid ? train.first : ytone.first) == out_first_r[1]);
        assert ((train.valid ? train.last : ytone.last) == out_last_r[1]);
        assert ((train.valid ? train.tag : ytone.tag) == out_tag_r[1]);
        assert (out_word[BIN_IDX_W-1:0] == out_bin_r[1]);
        assert (out_word[BIN_IDX_W+:SEQ_W] == out_seq_r[1]);
      end
      if (ytone.valid) begin
        assert (ytone.pilot == out_pilot_r[1]);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Invariants that make the proof inductive
  //--------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      assert (u_dut.wr_bank_r == wr_bank_r && u_dut.rd_bank_r == rd_bank_r);
      assert (u_dut.icfo_known_r == icfo_known_r);
      for (int e = 0; e < 2; e++) begin
        if (icfo_known_r[e]) begin
          assert (u_dut.icfo_ppdu_r[e] == icfo_ppdu_r[e] && u_dut.icfo_shift_r[e] == icfo_shift_r[e]);
        end
      end
      for (int b = 0; b < 2; b++) begin
        assert (2'(u_dut.bank_state_r[b]) == bank_r[b]);
        if (bank_r[b] != B_FREE) begin
          assert (u_dut.bank_tag_r[b] == bank_tag_r[b]);
        end
      end
      assert (u_dut.g_bank[0].u_ram.seq_r == SEQ_W'(bank_tag_r[0].offset) || bank_r[0] == B_FREE);
      assert (u_dut.g_bank[1].u_ram.seq_r == SEQ_W'(bank_tag_r[1].offset) || bank_r[1] == B_FREE);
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
        assert (u_dut.shift_r == rd_shift);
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
          assert (rd_region_r != R_PILOT || u_dut.pidx_r == rd_pidx_r + 1'b1);
          assert (rd_region_r == first_region(rd_tag.kind)
              || (rd_region_r == R_DATA && first_region(rd_tag.kind) == R_PILOT));
        end
        case (issue_region)
          R_EXT: assert (issue_tone >= -tone_t'(K_MAX + 16) && issue_tone <= tone_t'(K_MAX + 16));
          R_OCC: assert (is_occupied(issue_tone));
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
        if (u_dut.issued_bank_r) begin
          assert (u_dut.g_bank[1].u_ram.rdata_r[BIN_IDX_W-1:0] == out_bin_r[0]);
          assert (u_dut.g_bank[1].u_ram.rdata_r[BIN_IDX_W+:SEQ_W] == out_seq_r[0]);
        end else begin
          assert (u_dut.g_bank[0].u_ram.rdata_r[BIN_IDX_W-1:0] == out_bin_r[0]);
          assert (u_dut.g_bank[0].u_ram.rdata_r[BIN_IDX_W+:SEQ_W] == out_seq_r[0]);
        end
      end
    end
  end

endmodule
