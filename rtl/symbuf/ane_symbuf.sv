// Symbol buffer: two banks of one symbol, each split into an even-bin and an
// odd-bin half, so the FFT writes a pair of bins per cycle in bit-reversed
// order and the reader takes either an ascending pair of tones (training
// symbols and midambles, to the estimator) or one tone (HDR and DATA, pilots
// first, to the detector). The PPDU's integer CFO is added to the bin, the
// reader waits for the CFO verdict, the weight flags and the midamble count,
// pauses between reads on request, and pulses o_bank_release when a bank's
// read ends or its symbol is dropped. With the channel update on, a DATA
// read issues each tone in a cycle of its own parity, adds every pilot to the
// data pass and holds a tone until the previous symbol's refresh of it has
// been written, and training reads wait for the refresh loop to drain.
module ane_symbuf
  import ane_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the bandwidth matters to the reader
    /* verilator lint_off UNUSEDSIGNAL */
    input  carrier_t                  i_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fft_out_t                  i_fft,
    output logic         [       1:0] o_bank_release,
    input  ctx_table_t                i_ctx,
    input  icfo_t                     i_icfo,
    input  wflag_t                    i_wflag,
    input  logic                      i_pause,
    // Only the enable matters to the reader
    /* verilator lint_off UNUSEDSIGNAL */
    input  track_table_t              i_track,
    /* verilator lint_on UNUSEDSIGNAL */
    input  refresh_ptr_t              i_wptr,
    input  logic                      i_refresh_busy,
    output train_t                    o_train,
    output ytone_t                    o_ytone,
    output logic         [APB_DW-1:0] o_hold_cycles
);

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned N_HALVES = 2;
  localparam int unsigned N_CTX = $bits(ctx_table_t) / $bits(ctx_t);
  localparam int unsigned HALF_DEPTH = FFT_N_MAX / 2;
  localparam int unsigned READ_STAGES = 2;
  localparam int unsigned PILOTS_W = 7;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned WORD_W = $bits(ant16_t);
  localparam int unsigned CFO_STEP = ICFO_TONES;
  localparam int unsigned GUARD_TONES = ICFO_TONES;
  localparam int signed DC_LOW = -2;
  localparam int signed DC_HIGH = 2;
  localparam int signed PAIR_DC_LOW = -3;
  localparam int signed PILOT_GAP = PILOT_STEP;
  localparam int signed PILOT_DC_GAP = 2 * PILOT_FIRST;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILL,
    BANK_FULL
  } bank_state_e;

  typedef enum logic {
    READ_WAIT,
    READ_RUN
  } read_state_e;

  typedef enum logic [1:0] {
    SEQ_EXTENDED,
    SEQ_OCCUPIED,
    SEQ_PILOTS,
    SEQ_DATA
  } seq_e;

  typedef logic signed [TONE_W-1:0] tone_t;

  // Carrier numerology
  tone_t k_max;
  tone_t pilot_low;
  logic [PILOT_IDX_W-1:0] pilot_last;
  logic [PILOT_IDX_W-1:0] pilot_mid;
  logic [BIN_IDX_W-1:0] bin_mask;
  logic [PAIR_IDX_W-1:0] pair_mask;

  always_comb begin
    logic [PILOTS_W-1:0] pilots;
    pilots = n_pilots(i_carrier.bw);
    k_max = tone_t'(tone_max(i_carrier.bw));
    pilot_low = -tone_t'(PILOT_FIRST + PILOT_STEP * ((int'(pilots) >> 1) - 1));
    pilot_last = PILOT_IDX_W'(pilots - 1'b1);
    pilot_mid = PILOT_IDX_W'((pilots >> 1) - 1'b1);
    bin_mask = BIN_IDX_W'(fft_size(i_carrier.bw) - 1'b1);
    pair_mask = PAIR_IDX_W'(bin_mask >> 1);
  end

  // Bank states
  bank_state_e bank_state_r[N_BANKS];
  tag_t bank_tag_r[N_BANKS];
  logic wr_bank_r;
  logic rd_bank_r;
  logic release_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= 1'b0;
    end else if (i_fft.valid && i_fft.last) begin
      wr_bank_r <= !wr_bank_r;
    end
  end

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank_state
    logic write_here;
    assign write_here = i_fft.valid && wr_bank_r == 1'(b);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_state_r[b] <= BANK_FREE;
      end else if (write_here && i_fft.last) begin
        bank_state_r[b] <= BANK_FULL;
      end else if (write_here) begin
        bank_state_r[b] <= BANK_FILL;
      end else if (release_bank && rd_bank_r == 1'(b)) begin
        bank_state_r[b] <= BANK_FREE;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_here) begin
        bank_tag_r[b] <= i_fft.tag;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_bank_release[b] <= 1'b0;
      end else begin
        o_bank_release[b] <= release_bank && rd_bank_r == 1'(b);
      end
    end
  end

  // Integer CFO verdict per context entry. A verdict is dropped once its entry
  // no longer holds the PPDU live, because the 8-bit number comes round again
  // and a later PPDU of that number must wait for its own verdict.
  logic [N_CTX-1:0] icfo_known_r;
  logic [N_CTX-1:0] icfo_known_nxt;
  logic [PPDU_W-1:0] icfo_ppdu_r[N_CTX];
  logic signed [SHIFT_W-1:0] icfo_shift_r[N_CTX];

  always_comb begin
    for (int e = 0; e < N_CTX; e++) begin
      logic entry_kept;
      entry_kept = i_ctx[e].valid && !i_ctx[e].aborted && i_ctx[e].ppdu == icfo_ppdu_r[e];
      icfo_known_nxt[e] = (i_icfo.valid && i_icfo.ppdu[0] == 1'(e))
          || (icfo_known_r[e] && entry_kept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      icfo_known_r <= '0;
    end else begin
      icfo_known_r <= icfo_known_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_icfo.valid) begin
      icfo_ppdu_r[i_icfo.ppdu[0]]  <= i_icfo.ppdu;
      icfo_shift_r[i_icfo.ppdu[0]] <= i_icfo.shift;
    end
  end

  // Start and drop conditions of the bank in turn
  tag_t rd_tag;
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t rd_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_entry;
  logic rd_full;
  logic rd_drop;
  logic verdict_known;
  logic gate_open;

  always_comb begin
    rd_tag = bank_tag_r[rd_bank_r];
    rd_entry = rd_tag.ppdu[0];
    rd_ctx = i_ctx[rd_entry];
    rd_full = bank_state_r[rd_bank_r] == BANK_FULL;
    rd_drop = !rd_ctx.valid || rd_ctx.aborted || rd_ctx.ppdu != rd_tag.ppdu;
    verdict_known = icfo_known_r[rd_entry] && icfo_ppdu_r[rd_entry] == rd_tag.ppdu;
  end

  // Midambles before a data symbol, floor(dsym / M), and whether the last
  // of them comes right before it
  logic [MID_CNT_W-1:0] mids_before;
  logic mid_boundary;
  logic mid_ready;

  always_comb begin
    logic [2:0] period_log2;
    logic [DSYM_W-1:0] phase;
    period_log2 = mid_log2(rd_ctx.hdr.mid_period);
    phase = rd_tag.dsym & ~(DSYM_W'('1) << period_log2);
    mids_before = rd_ctx.hdr.mid_period == MID_NONE ? '0 : MID_CNT_W'(rd_tag.dsym >> period_log2);
    mid_boundary = mids_before != '0 && phase == '0;
    mid_ready = i_wflag.mid_done[rd_entry] >= mids_before;
  end

  // Read gate
  always_comb begin
    case (rd_tag.kind)
      KIND_LTF1: gate_open = 1'b1;
      KIND_HDR:  gate_open = verdict_known && i_wflag.hdr_done[rd_entry];
      KIND_DATA: begin
        if (rd_tag.dsym == '0) begin
          gate_open = verdict_known && i_wflag.mimo_done[rd_entry];
        end else if (mid_boundary) begin
          gate_open = verdict_known && mid_ready;
        end else begin
          gate_open = verdict_known;
        end
      end
      // LTF2, MLTF1 to MLTF4 and MID
      default:   gate_open = verdict_known;
    endcase
  end

  // Channel update state of the read. The refresh pointer is registered, so
  // a tone waits one cycle longer than the pointer needs, never less.
  logic cycle_odd_r;
  logic track_on_r;
  logic hold_on_r;
  logic [DSYM_W-1:0] hold_dsym_r;
  refresh_ptr_t wptr_r;
  logic [READ_STAGES-1:0] flight_r;
  logic train_blocked;
  logic slot_open;
  logic refreshed;
  logic held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_odd_r <= 1'b0;
      wptr_r <= '0;
    end else begin
      cycle_odd_r <= !cycle_odd_r;
      wptr_r <= i_wptr;
    end
  end

  // The updater raises i_refresh_busy only once a tone has left o_ytone, so
  // we cover the data-pass tones in our own read stages.
  assign train_blocked = (i_refresh_busy || flight_r != '0) && rd_tag.kind != KIND_HDR
      && rd_tag.kind != KIND_DATA;

  // Tone sequencer. Training reads step by pairs, so tone_r is the lower tone.
  read_state_e read_state_r;
  seq_e seq_r;
  tone_t tone_r;
  tone_t next_pilot_r;
  tone_t offset_r;
  logic [PILOT_IDX_W-1:0] pidx_r;
  logic first_r;
  logic issue;
  logic issue_last;
  logic issue_pair;
  logic data_pilot;
  logic start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[READ_STAGES-2:0], issue && track_on_r && seq_r == SEQ_DATA};
    end
  end

  // Tone k of the previous symbol is refreshed once the pointer has passed it
  always_comb begin
    slot_open = !track_on_r || cycle_odd_r == tone_r[0];
    refreshed = wptr_r.valid && wptr_r.ppdu == rd_tag.ppdu && (wptr_r.dsym > hold_dsym_r
        || (wptr_r.dsym == hold_dsym_r && wptr_r.tone >= tone_r));
    held = hold_on_r && !refreshed;
    data_pilot = track_on_r && seq_r == SEQ_DATA && tone_r == next_pilot_r;
  end

  assign start = read_state_r == READ_WAIT && rd_full && !rd_drop && gate_open && !train_blocked;
  assign issue = read_state_r == READ_RUN && !rd_drop && !i_pause && slot_open && !held;
  assign issue_pair = seq_r == SEQ_EXTENDED || seq_r == SEQ_OCCUPIED;

  always_comb begin
    case (seq_r)
      SEQ_EXTENDED: issue_last = tone_r == k_max + tone_t'(GUARD_TONES);
      SEQ_OCCUPIED: issue_last = tone_r == k_max - tone_t'(1);
      SEQ_PILOTS: issue_last = 1'b0;
      default: issue_last = tone_r == k_max;
    endcase
  end

  assign release_bank = (read_state_r == READ_WAIT && rd_full && rd_drop)
    || (read_state_r == READ_RUN && (rd_drop || (issue && issue_last)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_WAIT;
      rd_bank_r <= 1'b0;
      seq_r <= SEQ_EXTENDED;
      tone_r <= '0;
      next_pilot_r <= '0;
      offset_r <= '0;
      pidx_r <= '0;
      first_r <= 1'b0;
      track_on_r <= 1'b0;
      hold_on_r <= 1'b0;
      hold_dsym_r <= '0;
    end else if (release_bank) begin
      read_state_r <= READ_WAIT;
      rd_bank_r <= !rd_bank_r;
    end else if (start) begin
      read_state_r <= READ_RUN;
      first_r <= 1'b1;
      pidx_r <= '0;
      track_on_r <= rd_tag.kind == KIND_DATA && i_track[rd_entry].enable;
      hold_on_r <= rd_tag.kind == KIND_DATA && i_track[rd_entry].enable && rd_tag.dsym != '0
          && !mid_boundary;
      hold_dsym_r <= rd_tag.dsym - 1'b1;
      next_pilot_r <= pilot_low;
      offset_r <= rd_tag.kind == KIND_LTF1 ? '0
          : tone_t'(CFO_STEP) * tone_t'(icfo_shift_r[rd_entry]);
      case (rd_tag.kind)
        KIND_LTF1: begin
          seq_r  <= SEQ_EXTENDED;
          tone_r <= -(k_max + tone_t'(GUARD_TONES));
        end
        KIND_HDR, KIND_DATA: begin
          seq_r  <= SEQ_PILOTS;
          tone_r <= pilot_low;
        end
        // LTF2, MLTF1 to MLTF4 and MID
        default: begin
          seq_r  <= SEQ_OCCUPIED;
          tone_r <= -k_max;
        end
      endcase
    end else if (issue) begin
      first_r <= 1'b0;
      case (seq_r)
        SEQ_EXTENDED: begin
          tone_r <= tone_r + tone_t'(2);
        end
        SEQ_OCCUPIED: begin
          tone_r <= tone_r == tone_t'(PAIR_DC_LOW) ? tone_t'(DC_HIGH) : tone_r + tone_t'(2);
        end
        SEQ_PILOTS: begin
          pidx_r <= pidx_r + 1'b1;
          if (pidx_r == pilot_last) begin
            seq_r  <= SEQ_DATA;
            tone_r <= -k_max;
            pidx_r <= '0;
          end else begin
            tone_r <= tone_r + tone_t'(pidx_r == pilot_mid ? PILOT_DC_GAP : PILOT_GAP);
          end
        end
        default: begin
          // Step over the pilot or the DC gap without a bubble. With the
          // update on the pilots are read again, counted in pidx_r.
          if (data_pilot) begin
            pidx_r <= pidx_r + 1'b1;
            next_pilot_r <= next_pilot_r
              + tone_t'(next_pilot_r == -tone_t'(PILOT_FIRST) ? PILOT_DC_GAP : PILOT_GAP);
          end
          if (tone_r == tone_t'(DC_LOW)) begin
            tone_r <= tone_t'(DC_HIGH);
          end else if (track_on_r) begin
            tone_r <= tone_r + tone_t'(1);
          end else if (tone_r + tone_t'(1) == next_pilot_r) begin
            tone_r <= tone_r + tone_t'(2);
            next_pilot_r <= next_pilot_r
              + tone_t'(next_pilot_r == -tone_t'(PILOT_FIRST) ? PILOT_DC_GAP : PILOT_GAP);
          end else begin
            tone_r <= tone_r + tone_t'(1);
          end
        end
      endcase
    end
  end

  // Half addresses. The offset is a multiple of 16, so a pair keeps its
  // parity: an odd lower bin takes its upper bin from the next even word,
  // which wraps to word 0 at the top of the FFT.
  logic [BIN_IDX_W-1:0] rd_bin;
  logic rd_odd;
  logic [PAIR_IDX_W-1:0] rd_addr[N_HALVES];
  logic [N_HALVES-1:0] rd_half;

  always_comb begin
    rd_bin = BIN_IDX_W'(tone_r + offset_r) & bin_mask;
    rd_odd = rd_bin[0];
    rd_addr[1] = rd_bin[BIN_IDX_W-1:1];
    rd_addr[0] = (rd_bin[BIN_IDX_W-1:1] + PAIR_IDX_W'(rd_odd)) & pair_mask;
    rd_half = issue_pair ? 2'b11 : {rd_odd, !rd_odd};
  end

  // Bank RAMs, even bins in half 0 and odd bins in half 1
  logic [WORD_W-1:0] rdata[N_BANKS][N_HALVES];

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic write_here;
    assign write_here = i_fft.valid && wr_bank_r == 1'(b);

    for (genvar h = 0; h < N_HALVES; h++) begin : g_half
      logic read_here;
      assign read_here = issue && rd_bank_r == 1'(b) && rd_half[h];

      ane_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (write_here || read_here),
          .i_we   (write_here),
          .i_addr (write_here ? i_fft.pair : rd_addr[h]),
          .i_wdata(i_fft.y[h]),
          .o_rdata(rdata[b][h])
      );
    end
  end

  // Read pipeline: RAM cycle, then output register
  logic issued_valid_r;
  logic issued_train_r;
  logic issued_bank_r;
  logic issued_odd_r;
  logic issued_first_r;
  logic issued_last_r;
  logic issued_pilot_r;
  logic [PILOT_IDX_W-1:0] issued_pidx_r;
  tone_t issued_tone_r;
  tag_t issued_tag_r;
  logic [WORD_W-1:0] word_even;
  logic [WORD_W-1:0] word_odd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_valid_r <= 1'b0;
    end else begin
      issued_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    issued_train_r <= issue_pair;
    issued_bank_r  <= rd_bank_r;
    issued_odd_r   <= rd_odd;
    issued_first_r <= first_r;
    issued_last_r  <= issue_last;
    issued_pilot_r <= seq_r == SEQ_PILOTS || data_pilot;
    issued_pidx_r  <= seq_r == SEQ_PILOTS || data_pilot ? pidx_r : '0;
    issued_tone_r  <= tone_r;
    issued_tag_r   <= rd_tag;
  end

  assign word_even = rdata[issued_bank_r][0];
  assign word_odd  = rdata[issued_bank_r][1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_train.valid <= 1'b0;
      o_ytone.valid <= 1'b0;
    end else begin
      o_train.valid <= issued_valid_r && issued_train_r;
      o_ytone.valid <= issued_valid_r && !issued_train_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_train.first <= issued_first_r;
    o_train.last <= issued_last_r;
    o_train.tone <= issued_tone_r;
    o_train.y[0] <= issued_odd_r ? word_odd : word_even;
    o_train.y[1] <= issued_odd_r ? word_even : word_odd;
    o_train.tag <= issued_tag_r;
    o_ytone.first <= issued_first_r;
    o_ytone.last <= issued_last_r;
    o_ytone.pilot <= issued_pilot_r;
    o_ytone.pidx <= issued_pidx_r;
    o_ytone.tone <= issued_tone_r;
    o_ytone.y <= issued_odd_r ? word_odd : word_even;
    o_ytone.tag <= issued_tag_r;
  end

  // Cycles held by the refresh pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold_cycles <= '0;
    end else if (read_state_r == READ_RUN && !rd_drop && !i_pause && held) begin
      o_hold_cycles <= o_hold_cycles + 1'b1;
    end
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

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fft.valid |-> bank_state_r[wr_bank_r] != BANK_FULL)
  else $error("ane_symbuf: FFT write into a full bank");

  a_read_full_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> bank_state_r[rd_bank_r] == BANK_FULL)
  else $error("ane_symbuf: read from a bank that is not full");

  // Weight gate
  a_hdr_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && rd_tag.kind == KIND_HDR |-> i_wflag.hdr_done[rd_entry])
  else $error("ane_symbuf: HDR read of PPDU %0d began before its header pass ended", rd_tag.ppdu);

  a_data_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && rd_tag.kind == KIND_DATA && rd_tag.dsym == '0 |-> i_wflag.mimo_done[rd_entry])
  else $error("ane_symbuf: DATA 0 read of PPDU %0d began before its MIMO pass ended", rd_tag.ppdu);

  a_mid_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && rd_tag.kind == KIND_DATA && mid_boundary |-> i_wflag.mid_done[rd_entry] >= mids_before)
  else
    $error(
        "ane_symbuf: DATA %0d read of PPDU %0d began with %0d midamble passes ended",
        rd_tag.dsym,
        rd_tag.ppdu,
        i_wflag.mid_done[rd_entry]
    );

  // A flag that is clear during a read means that another pass may be
  // writing the weights the detector is about to use for this symbol. After
  // the first midamble the count stands for the MIMO flag, which a midamble
  // pass may clear.
  a_hdr_pass_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && rd_tag.kind == KIND_HDR |-> i_wflag.hdr_done[rd_entry])
  else $error("ane_symbuf: header flag of PPDU %0d clear during its HDR read", rd_tag.ppdu);

  a_data_pass_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && rd_tag.kind == KIND_DATA && mids_before == '0 |-> i_wflag.mimo_done[rd_entry])
  else $error("ane_symbuf: MIMO flag of PPDU %0d clear in DATA %0d", rd_tag.ppdu, rd_tag.dsym);

  a_mid_pass_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && rd_tag.kind == KIND_DATA |-> i_wflag.mid_done[rd_entry] >= mids_before)
  else
    $error(
        "ane_symbuf: %0d midamble passes of PPDU %0d ended in DATA %0d",
        i_wflag.mid_done[rd_entry],
        rd_tag.ppdu,
        rd_tag.dsym
    );

  a_issue_with_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && rd_tag.kind != KIND_LTF1 |-> icfo_known_r[rd_entry] && icfo_ppdu_r[rd_entry] == rd_tag.ppdu)
  else $error("ane_symbuf: PPDU %0d read without its own CFO verdict", rd_tag.ppdu);

  a_no_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fft.valid && issue |-> wr_bank_r != rd_bank_r)
  else $error("ane_symbuf: write and read on the same bank");

  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fft.valid |-> i_fft.tag.kind <= KIND_MID)
  else $error("ane_symbuf: symbol of unknown kind %0d", i_fft.tag.kind);

  a_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fft.valid |-> (i_fft.pair & ~pair_mask) == '0)
  else $error("ane_symbuf: pair %0d outside the FFT size", i_fft.pair);

  a_pause_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_state_r == READ_RUN && i_pause |-> !issue)
  else $error("ane_symbuf: tone issued during a pause");

  a_pair_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && issue_pair |-> rd_odd == tone_r[0])
  else $error("ane_symbuf: pair at tone %0d lost its bin parity", tone_r);

  // Read order: each read steps up from the one before, within a region
  tone_t sva_prev_tone_r;
  seq_e  sva_prev_seq_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      sva_prev_tone_r <= tone_r;
      sva_prev_seq_r  <= seq_r;
    end
  end

  a_pair_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !first_r && issue_pair |-> seq_r == sva_prev_seq_r
    && (tone_r == sva_prev_tone_r + tone_t'(2) || (seq_r == SEQ_OCCUPIED
    && sva_prev_tone_r == tone_t'(PAIR_DC_LOW) && tone_r == tone_t'(DC_HIGH))))
  else $error("ane_symbuf: pair %0d does not follow %0d", tone_r, sva_prev_tone_r);

  a_tone_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !first_r && !issue_pair && seq_r == sva_prev_seq_r |-> tone_r > sva_prev_tone_r
    && tone_r - sva_prev_tone_r <= (seq_r == SEQ_PILOTS ? tone_t'(PILOT_DC_GAP) : tone_t'(4)))
  else $error("ane_symbuf: tone %0d does not follow %0d", tone_r, sva_prev_tone_r);

  a_data_after_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !first_r && seq_r != sva_prev_seq_r |-> sva_prev_seq_r == SEQ_PILOTS
    && seq_r == SEQ_DATA && sva_prev_tone_r == -pilot_low && tone_r == -k_max)
  else $error("ane_symbuf: read left the pilots early or late");

  a_read_ends_at_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && issue_last |-> tone_r == k_max + (seq_r == SEQ_EXTENDED ? tone_t'(GUARD_TONES)
    : seq_r == SEQ_OCCUPIED ? -tone_t'(1) : tone_t'(0)))
  else $error("ane_symbuf: read ended at tone %0d", tone_r);

  // Channel update rules, checked against the live tag, flags and pointer
  refresh_ptr_t sva_wptr_r;
  logic sva_hold_due;
  logic sva_refreshed;

  always_ff @(posedge i_clk) begin
    sva_wptr_r <= i_wptr;
  end

  always_comb begin
    sva_hold_due = rd_tag.kind == KIND_DATA && i_track[rd_entry].enable && rd_tag.dsym != '0
        && !mid_boundary;
    sva_refreshed = sva_wptr_r.valid && sva_wptr_r.ppdu == rd_tag.ppdu
        && (sva_wptr_r.dsym >= rd_tag.dsym || (sva_wptr_r.dsym + 1'b1 == rd_tag.dsym
        && sva_wptr_r.tone >= tone_r));
  end

  a_slot_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && rd_tag.kind == KIND_DATA && i_track[rd_entry].enable |-> cycle_odd_r == tone_r[0])
  else $error("ane_symbuf: tone %0d issued in a cycle of the other parity", tone_r);

  a_read_after_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_past_valid_r && issue && sva_hold_due |-> sva_refreshed)
  else
    $error(
        "ane_symbuf: tone %0d of DATA %0d of PPDU %0d read before its refresh",
        tone_r,
        rd_tag.dsym,
        rd_tag.ppdu
    );

  a_train_after_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && rd_tag.kind != KIND_HDR && rd_tag.kind != KIND_DATA |-> !i_refresh_busy)
  else $error("ane_symbuf: training read of PPDU %0d began with a refresh in flight", rd_tag.ppdu);

  a_update_pass_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !first_r && track_on_r && seq_r == SEQ_DATA && sva_prev_seq_r == SEQ_DATA
    |-> tone_r == sva_prev_tone_r + tone_t'(1)
    || (sva_prev_tone_r == tone_t'(DC_LOW) && tone_r == tone_t'(DC_HIGH)))
  else $error("ane_symbuf: data pass tone %0d does not follow %0d", tone_r, sva_prev_tone_r);

  a_update_mode_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> track_on_r == (rd_tag.kind == KIND_DATA && i_track[rd_entry].enable))
  else $error("ane_symbuf: update setting of PPDU %0d changed during a read", rd_tag.ppdu);

  // Bank rule: a bank is released once per symbol, only when full, and the
  // feeder's credit (set by reset and by a release, taken by the first write
  // of a symbol) never lets a symbol into a bank that holds one
  logic [N_BANKS-1:0] sva_credit_r;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank_check
    logic opens;
    assign opens = i_fft.valid && wr_bank_r == 1'(b) && bank_state_r[b] == BANK_FREE;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sva_credit_r[b] <= 1'b1;
      end else if (o_bank_release[b]) begin
        sva_credit_r[b] <= 1'b1;
      end else if (opens) begin
        sva_credit_r[b] <= 1'b0;
      end
    end

    a_open_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) opens |-> sva_credit_r[b])
    else $error("ane_symbuf: symbol written into bank %0d before its release", b);

    a_release_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_bank && rd_bank_r == 1'(b) |-> bank_state_r[b] == BANK_FULL)
    else $error("ane_symbuf: release of bank %0d, which holds no symbol", b);

    a_release_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_release[b] |-> bank_state_r[b] == BANK_FREE && !sva_credit_r[b])
    else $error("ane_symbuf: release pulse of bank %0d is not the symbol's only one", b);

    a_credit_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_credit_r[b] |-> bank_state_r[b] == BANK_FREE)
    else $error("ane_symbuf: bank %0d holds a symbol while the feeder has its credit", b);

    a_read_bank_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_state_r == READ_RUN && rd_bank_r == 1'(b) |-> !sva_credit_r[b] && !o_bank_release[b])
    else $error("ane_symbuf: bank %0d under read shows released", b);
  end
`endif

endmodule
