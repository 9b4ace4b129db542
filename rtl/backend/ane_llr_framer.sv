// Turns the demapper's soft bits into the LLR and header request streams.
// Each stream has its own packer and 128-beat FIFO, and the output takes one
// beat from each active stream in turn. Header tones go through a packer and
// FIFO of their own that hold a whole request. Beats of dead PPDUs are dropped
// at the FIFO heads, and a PPDU that dies after a beat has left is closed
// with one abort beat.
module ane_llr_framer
  import ane_pkg::*;
  import ane_framer_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  carrier_t                   i_carrier,
    input  llr_rec_t                   i_llr,
    input  ctx_table_t                 i_ctx,
    input  abort_t                     i_abort,
    output logic                       o_pause,
    output logic                       o_llr_tvalid,
    output logic       [   BEAT_W-1:0] o_llr_tdata,
    output logic       [BEAT_LLRS-1:0] o_llr_tkeep,
    output llr_user_t                  o_llr_tuser,
    output logic                       o_llr_tlast,
    input  logic                       i_llr_tready,
    output logic                       o_hdr_tvalid,
    output logic       [   BEAT_W-1:0] o_hdr_tdata,
    output logic       [BEAT_LLRS-1:0] o_hdr_tkeep,
    output logic                       o_hdr_tlast,
    output logic       [   PPDU_W-1:0] o_hdr_tuser,
    input  logic                       i_hdr_tready,
    output logic                       o_hdr_done,
    output logic       [   PPDU_W-1:0] o_hdr_done_ppdu,
    output logic                       o_ppdu_done,
    output logic       [   PPDU_W-1:0] o_ppdu_done_ppdu
);

  // Tones that may still arrive after o_pause rises. The tracker holds a
  // symbol's data tones for 248 cycles while it measures the pilots, so the
  // reader (2), detector (10), tracker (248), demapper (9) and the pause
  // register together leave up to 270 tones on their way here.
  localparam int unsigned TONES_IN_FLIGHT = 278;
  localparam int unsigned PAUSE_SLACK = 4;
  localparam int unsigned PAUSE_FREE = (TONES_IN_FLIGHT * MAX_BITS + BEAT_LLRS - 1) / BEAT_LLRS
      + PAUSE_SLACK;
  localparam int unsigned FIFO_DEPTH = FRAMER_FIFO_DEPTH;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] PAUSE_LEVEL = LEVEL_W'(FIFO_DEPTH - PAUSE_FREE);
  localparam int unsigned HDR_FIFO_DEPTH = 64;
  localparam int unsigned HDR_LEVEL_W = $clog2(HDR_FIFO_DEPTH + 1);
  localparam int unsigned HDR_BEAT_W = 6;

  typedef logic [1:0] stream_t;

  function automatic logic [BEAT_LLRS-1:0] keep_of(input logic [COUNT_W-1:0] count);
    return (count >= COUNT_W'(BEAT_LLRS)) ? '1 : BEAT_LLRS'((49'(1'b1) << count) - 49'(1'b1));
  endfunction

  // Live means the context entry holds the PPDU and no abort has hit it.
  function automatic logic alive(input ctx_table_t ctx, input logic abort_valid,
                                 input logic [PPDU_W-1:0] abort_ppdu,
                                 input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu) && !ctx[ppdu[0]].aborted
        && !(abort_valid && (abort_ppdu == ppdu));
  endfunction

  logic [1:0] rec_n_ss_m1;
  logic rec_alive;
  logic in_hdr_r;
  logic in_data_r;
  logic in_first_r;
  logic in_last_r;
  logic [3:0] in_n_bits_r;
  llr_tone_t [N_SS_MAX-1:0] in_llr_r;
  beat_info_t in_info_r;

  logic [N_SS_MAX-1:0] pack_valid;
  beat_t [N_SS_MAX-1:0] pack_beat;
  logic [N_SS_MAX-1:0] fifo_ready;
  logic [N_SS_MAX-1:0] head_valid;
  beat_t [N_SS_MAX-1:0] head;
  logic [N_SS_MAX-1:0] head_alive;
  logic [N_SS_MAX-1:0] pop;
  logic [LEVEL_W-1:0] level[N_SS_MAX];
  logic [N_SS_MAX-1:0] near_full;
  logic pause_r;

  logic hdr_pack_valid;
  beat_t hdr_pack_beat;
  logic hdr_fifo_ready;
  logic hdr_head_valid;
  beat_t hdr_head;
  logic hdr_head_alive;
  logic hdr_pop;
  logic [HDR_LEVEL_W-1:0] hdr_level;

  // Input stage
  assign rec_n_ss_m1 = i_ctx[i_llr.tag.ppdu[0]].hdr.n_ss_m1;
  assign rec_alive   = i_llr.valid && alive(i_ctx, i_abort.valid, i_abort.ppdu, i_llr.tag.ppdu);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_hdr_r  <= 1'b0;
      in_data_r <= 1'b0;
    end else begin
      in_hdr_r  <= rec_alive && (i_llr.tag.kind == KIND_HDR);
      in_data_r <= rec_alive && (i_llr.tag.kind == KIND_DATA);
    end
  end

  always_ff @(posedge i_clk) begin
    in_first_r <= i_llr.first;
    in_last_r <= i_llr.last;
    in_n_bits_r <= i_llr.n_bits;
    in_llr_r <= i_llr.llr;
    in_info_r.ppdu <= i_llr.tag.ppdu;
    in_info_r.dsym <= i_llr.tag.dsym;
    in_info_r.n_ss_m1 <= (i_llr.tag.kind == KIND_DATA) ? rec_n_ss_m1 : '0;
    in_info_r.last_sym <= i_llr.tag.last;
  end

  // Stream packers and FIFOs
  logic [N_SS_MAX-1:0] in_active;

  assign in_active = N_SS_MAX'((5'b00010 << in_info_r.n_ss_m1) - 1'b1);

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_stream
    ane_llr_packer u_packer (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (in_data_r && in_active[s]),
        .i_first (in_first_r),
        .i_last  (in_last_r),
        .i_n_bits(in_n_bits_r),
        .i_llr   (in_llr_r[s]),
        .i_info  (in_info_r),
        .o_valid (pack_valid[s]),
        .o_beat  (pack_beat[s])
    );

    ane_fifo #(
        .WIDTH(BEAT_ENTRY_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pack_valid[s]),
        .o_ready(fifo_ready[s]),
        .i_data (pack_beat[s]),
        .o_valid(head_valid[s]),
        .i_ready(pop[s]),
        .o_data (head[s]),
        .o_level(level[s])
    );

    assign head_alive[s] = alive(i_ctx, i_abort.valid, i_abort.ppdu, head[s].info.ppdu);
    assign near_full[s]  = level[s] > PAUSE_LEVEL;
  end

  // Reader pause
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r <= 1'b0;
    end else begin
      pause_r <= |near_full;
    end
  end

  assign o_pause = pause_r;

  // Header packer and FIFO
  ane_llr_packer u_hdr_packer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (in_hdr_r),
      .i_first (in_first_r),
      .i_last  (in_last_r),
      .i_n_bits(in_n_bits_r),
      .i_llr   (in_llr_r[0]),
      .i_info  (in_info_r),
      .o_valid (hdr_pack_valid),
      .o_beat  (hdr_pack_beat)
  );

  ane_fifo #(
      .WIDTH(BEAT_ENTRY_W),
      .DEPTH(HDR_FIFO_DEPTH)
  ) u_hdr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hdr_pack_valid),
      .o_ready(hdr_fifo_ready),
      .i_data (hdr_pack_beat),
      .o_valid(hdr_head_valid),
      .i_ready(hdr_pop),
      .o_data (hdr_head),
      .o_level(hdr_level)
  );

  assign hdr_head_alive = alive(i_ctx, i_abort.valid, i_abort.ppdu, hdr_head.info.ppdu);

  wire unused_inputs;

  assign unused_inputs = ^{i_carrier.ant_mask, i_abort.reason, hdr_level};

  //--------------------------------------------------------------------------
  // LLR output
  //--------------------------------------------------------------------------
  stream_t rr_r;
  stream_t rr_nxt;
  logic open_r;
  logic open_nxt;
  logic [PPDU_W-1:0] open_ppdu_r;
  logic [PPDU_W-1:0] open_ppdu_nxt;
  logic open_dead;
  logic out_free;
  logic load_abort;
  logic load_beat;
  beat_t rr_head;
  logic llr_valid_r;
  logic [BEAT_W-1:0] llr_data_r;
  logic [BEAT_LLRS-1:0] llr_keep_r;
  llr_user_t llr_user_r;
  logic llr_last_r;
  logic llr_accept;

  assign rr_head = head[rr_r];
  assign out_free = !llr_valid_r || i_llr_tready;
  assign open_dead = open_r && !alive(i_ctx, i_abort.valid, i_abort.ppdu, open_ppdu_r);
  assign load_abort = out_free && open_dead;
  assign load_beat = out_free && !open_dead && head_valid[rr_r] && head_alive[rr_r];
  assign llr_accept = llr_valid_r && i_llr_tready;

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_pop
    localparam stream_t STREAM = 2'(unsigned'(s));

    assign pop[s] = (load_beat && (rr_r == STREAM)) || (head_valid[s] && !head_alive[s]);
  end

  always_comb begin
    rr_nxt = rr_r;
    open_nxt = open_r;
    open_ppdu_nxt = open_ppdu_r;
    if (load_abort) begin
      rr_nxt   = '0;
      open_nxt = 1'b0;
    end else if (load_beat) begin
      rr_nxt = (rr_r == rr_head.info.n_ss_m1) ? '0 : rr_r + 1'b1;
      open_nxt = !(rr_head.info.last_sym && rr_head.last_beat && (rr_r == rr_head.info.n_ss_m1));
      open_ppdu_nxt = rr_head.info.ppdu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
      open_r <= 1'b0;
      open_ppdu_r <= '0;
      llr_valid_r <= 1'b0;
    end else begin
      rr_r <= rr_nxt;
      open_r <= open_nxt;
      open_ppdu_r <= open_ppdu_nxt;
      if (load_abort || load_beat) begin
        llr_valid_r <= 1'b1;
      end else if (i_llr_tready) begin
        llr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_abort) begin
      llr_data_r <= '0;
      llr_keep_r <= '0;
      llr_user_r <= '0;
      llr_user_r.abort <= 1'b1;
      llr_user_r.ppdu <= open_ppdu_r;
    end else if (load_beat) begin
      llr_data_r <= rr_head.data;
      llr_keep_r <= keep_of(rr_head.count);
      llr_user_r.dsym <= rr_head.info.dsym;
      llr_user_r.ppdu <= rr_head.info.ppdu;
      llr_user_r.abort <= 1'b0;
      llr_user_r.last_sym <= rr_head.info.last_sym;
      llr_user_r.first_sym <= (rr_head.info.dsym == '0);
      llr_user_r.last_beat <= rr_head.last_beat;
      llr_user_r.first_beat <= rr_head.first_beat;
      llr_user_r.stream <= rr_r;
    end
  end

  // TLAST is reset like the valid, so that the port is known from reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_last_r <= 1'b0;
    end else if (load_abort) begin
      llr_last_r <= 1'b1;
    end else if (load_beat) begin
      llr_last_r <= rr_head.info.last_sym && rr_head.last_beat && (rr_r == rr_head.info.n_ss_m1);
    end
  end

  assign o_llr_tvalid = llr_valid_r;
  assign o_llr_tdata  = llr_data_r;
  assign o_llr_tkeep  = llr_keep_r;
  assign o_llr_tuser  = llr_user_r;
  assign o_llr_tlast  = llr_last_r;

  //--------------------------------------------------------------------------
  // Header request output
  //--------------------------------------------------------------------------
  logic [HDR_BEAT_W-1:0] hdr_beats;
  logic [COUNT_W-1:0] hdr_last_count;
  logic req_open_r;
  logic [PPDU_W-1:0] req_ppdu_r;
  logic [HDR_BEAT_W-1:0] req_beat_r;
  logic req_dead;
  logic pad_last;
  logic hdr_free;
  logic load_pad;
  logic load_hdr;
  logic hdr_valid_r;
  logic [BEAT_W-1:0] hdr_data_r;
  logic [BEAT_LLRS-1:0] hdr_keep_r;
  logic hdr_last_r;
  logic [PPDU_W-1:0] hdr_user_r;
  logic hdr_accept;

  // Request length: one soft bit per data tone
  always_comb begin
    hdr_beats = HDR_BEAT_W'(39);
    hdr_last_count = COUNT_W'(32);
    case (i_carrier.bw)
      BW_80: begin
        hdr_beats = HDR_BEAT_W'(10);
        hdr_last_count = COUNT_W'(32);
      end
      BW_160: begin
        hdr_beats = HDR_BEAT_W'(20);
        hdr_last_count = COUNT_W'(16);
      end
      BW_320, BW_RSVD: begin
        hdr_beats = HDR_BEAT_W'(39);
        hdr_last_count = COUNT_W'(32);
      end
      default: ;
    endcase
  end

  assign hdr_free = !hdr_valid_r || i_hdr_tready;
  assign req_dead = req_open_r && !alive(i_ctx, i_abort.valid, i_abort.ppdu, req_ppdu_r);
  assign pad_last = (req_beat_r == hdr_beats - 1'b1);
  assign load_pad = hdr_free && req_dead;
  assign load_hdr = hdr_free && !req_dead && hdr_head_valid && hdr_head_alive;
  assign hdr_pop = load_hdr || (hdr_head_valid && !hdr_head_alive);
  assign hdr_accept = hdr_valid_r && i_hdr_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_open_r  <= 1'b0;
      req_ppdu_r  <= '0;
      req_beat_r  <= '0;
      hdr_valid_r <= 1'b0;
    end else begin
      if (load_pad) begin
        req_open_r <= !pad_last;
        req_beat_r <= req_beat_r + 1'b1;
      end else if (load_hdr) begin
        req_open_r <= !hdr_head.last_beat;
        req_ppdu_r <= hdr_head.info.ppdu;
        req_beat_r <= hdr_head.first_beat ? HDR_BEAT_W'(1) : req_beat_r + 1'b1;
      end
      if (load_pad || load_hdr) begin
        hdr_valid_r <= 1'b1;
      end else if (i_hdr_tready) begin
        hdr_valid_r <= 1'b0;
      end
    end
  end

  // Padding replaces the rest of a request whose PPDU died after it started.
  always_ff @(posedge i_clk) begin
    if (load_pad) begin
      hdr_data_r <= '0;
      hdr_keep_r <= pad_last ? keep_of(hdr_last_count) : '1;
      hdr_user_r <= req_ppdu_r;
    end else if (load_hdr) begin
      hdr_data_r <= hdr_head.data;
      hdr_keep_r <= keep_of(hdr_head.count);
      hdr_user_r <= hdr_head.info.ppdu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_last_r <= 1'b0;
    end else if (load_pad) begin
      hdr_last_r <= pad_last;
    end else if (load_hdr) begin
      hdr_last_r <= hdr_head.last_beat;
    end
  end

  assign o_hdr_tvalid = hdr_valid_r;
  assign o_hdr_tdata  = hdr_data_r;
  assign o_hdr_tkeep  = hdr_keep_r;
  assign o_hdr_tlast  = hdr_last_r;
  assign o_hdr_tuser  = hdr_user_r;

  // Header done
  logic hdr_done_r;
  logic [PPDU_W-1:0] hdr_done_ppdu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_done_r <= 1'b0;
      hdr_done_ppdu_r <= '0;
    end else begin
      hdr_done_r <= hdr_accept && hdr_last_r;
      if (hdr_accept && hdr_last_r) begin
        hdr_done_ppdu_r <= hdr_user_r;
      end
    end
  end

  assign o_hdr_done = hdr_done_r;
  assign o_hdr_done_ppdu = hdr_done_ppdu_r;

  //--------------------------------------------------------------------------
  // PPDU done
  //--------------------------------------------------------------------------
  logic [1:0] done_flag_r;
  logic [PPDU_W-1:0] done_flag_ppdu_r[2];
  logic [1:0] quiet_done;
  logic close_done;
  logic quiet_pick;
  logic done_r;
  logic done_nxt;
  logic [PPDU_W-1:0] done_ppdu_r;
  logic [PPDU_W-1:0] done_ppdu_nxt;

  // An aborted entry with no beat committed to the port is closed here.
  for (genvar k = 0; k < 2; k++) begin : g_quiet
    logic issued;
    logic owed;

    assign issued = done_flag_r[k] && (done_flag_ppdu_r[k] == i_ctx[k].ppdu);
    assign owed = (open_r && (open_ppdu_r == i_ctx[k].ppdu))
        || (llr_valid_r && (llr_user_r.ppdu == i_ctx[k].ppdu));
    assign quiet_done[k] = i_ctx[k].valid && i_ctx[k].aborted && !issued && !owed;
  end

  assign close_done = llr_accept && llr_last_r;
  assign quiet_pick = !quiet_done[0];

  always_comb begin
    done_nxt = 1'b0;
    done_ppdu_nxt = done_ppdu_r;
    if (close_done) begin
      done_nxt = 1'b1;
      done_ppdu_nxt = llr_user_r.ppdu;
    end else if (|quiet_done && !done_r) begin
      done_nxt = 1'b1;
      done_ppdu_nxt = i_ctx[quiet_pick].ppdu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      done_ppdu_r <= '0;
      done_flag_r <= '0;
      done_flag_ppdu_r[0] <= '0;
      done_flag_ppdu_r[1] <= '0;
    end else begin
      done_r <= done_nxt;
      done_ppdu_r <= done_ppdu_nxt;
      for (int unsigned k = 0; k < 2; k++) begin
        if (done_nxt && (done_ppdu_nxt[0] == 1'(unsigned'(k)))) begin
          done_flag_r[k] <= 1'b1;
          done_flag_ppdu_r[k] <= done_ppdu_nxt;
        end else if (!i_ctx[k].valid) begin
          done_flag_r[k] <= 1'b0;
        end
      end
    end
  end

  assign o_ppdu_done = done_r;
  assign o_ppdu_done_ppdu = done_ppdu_r;

  // Assertions
`ifndef SYNTHESIS
  logic [TONE_W-1:0] tone_count_r;
  logic in_symbol_r;
  logic live_symbol_r;
  logic [10:0] symbol_tones;
  logic [10:0] data_tones;
  logic [3:0] stream_bits;
  logic llr_stalled;
  logic hdr_stalled;
  logic [BEAT_W+BEAT_LLRS+LLR_USER_W:0] llr_beat;
  logic [BEAT_W+BEAT_LLRS+PPDU_W:0] hdr_beat;
  stream_t expect_stream_r;
  logic [15:0] stream_llrs_r[N_SS_MAX];
  logic [15:0] keep_ones;
  logic [N_SS_MAX-1:0] in_stream_symbol_r;
  logic [1:0] llr_n_ss_m1;
  logic [15:0] expect_llrs;
  logic out_ctx_live;

  // Input tone count per symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_count_r  <= '0;
      in_symbol_r   <= 1'b0;
      live_symbol_r <= 1'b0;
    end else if (i_llr.valid) begin
      tone_count_r <= (i_llr.last || i_llr.first) ? ((i_llr.first && !i_llr.last) ? TONE_W'(1) : '0)
          : tone_count_r + 1'b1;
      in_symbol_r <= !i_llr.last;
      live_symbol_r <= i_llr.first ? rec_alive : live_symbol_r && rec_alive;
    end
  end

  // Upstream units may cut a dead PPDU's symbol short, so only live symbols are counted.
  assign symbol_tones = 11'(tone_count_r) + 1'b1;
  assign data_tones   = n_data_tones(i_carrier.bw);
  assign stream_bits  = bits_per_tone(i_ctx[llr_user_r.ppdu[0]].hdr.modulation);

  a_tone_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_llr.valid && !i_llr.first) |-> in_symbol_r)
  else $error("ane_llr_framer: tone outside a symbol");

  a_tone_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rec_alive && i_llr.last && live_symbol_r) |-> (symbol_tones == data_tones))
  else $error("ane_llr_framer: symbol with a wrong number of tones");

  a_hdr_bpsk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_llr.valid && i_llr.tag.kind == KIND_HDR) |-> (i_llr.n_bits == 4'd1))
  else $error("ane_llr_framer: header tone with more than one soft bit");

  // FIFOs never overflow
  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_fifo_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pack_valid[s] |-> fifo_ready[s])
    else $error("ane_llr_framer: stream FIFO overflow");
  end

  a_hdr_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_pack_valid |-> hdr_fifo_ready)
  else $error("ane_llr_framer: header FIFO overflow");

  // Round robin and beats per stream and symbol
  assign keep_ones = 16'(unsigned'($countones(llr_keep_r)));
  assign llr_n_ss_m1 = i_ctx[llr_user_r.ppdu[0]].hdr.n_ss_m1;
  assign out_ctx_live = i_ctx[llr_user_r.ppdu[0]].valid
      && (i_ctx[llr_user_r.ppdu[0]].ppdu == llr_user_r.ppdu);
  assign expect_llrs = 16'(data_tones) * 16'(stream_bits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_stream_r <= '0;
      in_stream_symbol_r <= '0;
      for (int unsigned s = 0; s < N_SS_MAX; s++) begin
        stream_llrs_r[s] <= '0;
      end
    end else if (llr_accept) begin
      if (llr_user_r.abort || llr_last_r) begin
        expect_stream_r <= '0;
        in_stream_symbol_r <= '0;
        for (int unsigned s = 0; s < N_SS_MAX; s++) begin
          stream_llrs_r[s] <= '0;
        end
      end else begin
        expect_stream_r <= (llr_user_r.stream == llr_n_ss_m1) ? '0 : llr_user_r.stream + 1'b1;
        in_stream_symbol_r[llr_user_r.stream] <= !llr_user_r.last_beat;
        stream_llrs_r[llr_user_r.stream] <= llr_user_r.last_beat ? '0
            : stream_llrs_r[llr_user_r.stream] + keep_ones;
      end
    end
  end

  // Symbol order: each PPDU starts at data symbol 0 and counts up by one
  logic [PPDU_W-1:0] last_ppdu_r;
  logic [DSYM_W-1:0] last_dsym_r;
  logic ppdu_open_r;
  logic symbol_start;

  assign symbol_start = llr_accept && !llr_user_r.abort && llr_user_r.first_beat
      && (llr_user_r.stream == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ppdu_r <= '0;
      last_dsym_r <= '0;
      ppdu_open_r <= 1'b0;
    end else if (llr_accept) begin
      ppdu_open_r <= !llr_last_r;
      last_ppdu_r <= llr_user_r.ppdu;
      if (symbol_start) begin
        last_dsym_r <= llr_user_r.dsym;
      end
    end
  end

  a_symbol_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      symbol_start |-> ((ppdu_open_r && llr_user_r.ppdu == last_ppdu_r)
      ? (llr_user_r.dsym == last_dsym_r + 1'b1) : (llr_user_r.dsym == '0)))
  else $error("ane_llr_framer: data symbol out of order");

  a_one_open_ppdu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (llr_accept && ppdu_open_r) |-> (llr_user_r.ppdu == last_ppdu_r))
  else $error("ane_llr_framer: beat of a new PPDU before the last one was closed");

  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (llr_accept && !llr_user_r.abort) |-> (llr_user_r.stream == expect_stream_r))
  else $error("ane_llr_framer: beat out of round-robin order");

  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (llr_accept && !llr_user_r.abort)
      |-> (llr_user_r.first_beat == !in_stream_symbol_r[llr_user_r.stream]))
  else $error("ane_llr_framer: first-beat flag out of place");

  a_symbol_llrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (llr_accept && !llr_user_r.abort && llr_user_r.last_beat && out_ctx_live)
      |-> (stream_llrs_r[llr_user_r.stream] + keep_ones == expect_llrs))
  else $error("ane_llr_framer: wrong number of soft bits in a symbol");

  // AXI4-Stream stability
  assign llr_stalled = o_llr_tvalid && !i_llr_tready;
  assign hdr_stalled = o_hdr_tvalid && !i_hdr_tready;
  assign llr_beat = {o_llr_tdata, o_llr_tkeep, o_llr_tuser, o_llr_tlast};
  assign hdr_beat = {o_hdr_tdata, o_hdr_tkeep, o_hdr_tuser, o_hdr_tlast};

  a_llr_stable_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && llr_stalled |=> o_llr_tvalid)
  else $error("ane_llr_framer: LLR beat changed under backpressure");

  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && llr_stalled |=> $stable(
      llr_beat
  ))
  else $error("ane_llr_framer: LLR beat changed under backpressure");

  a_hdr_stable_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && hdr_stalled |=> o_hdr_tvalid)
  else $error("ane_llr_framer: header beat changed under backpressure");

  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && hdr_stalled |=> $stable(
      hdr_beat
  ))
  else $error("ane_llr_framer: header beat changed under backpressure");

  a_abort_beat_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_llr_tvalid && o_llr_tuser.abort) |-> (o_llr_tlast && o_llr_tkeep == '0))
  else $error("ane_llr_framer: malformed abort beat");

  // An abort beat closes the PPDU open on the port, so a PPDU gets one at most
  a_abort_beat_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (llr_accept && llr_user_r.abort) |-> (ppdu_open_r && llr_user_r.ppdu == last_ppdu_r))
  else $error("ane_llr_framer: abort beat for a PPDU that is not open on the port");

  // Every live head that leaves a stream FIFO goes onto the port
  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_pop_check
    a_live_head_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pop[s] && head_alive[s]) |-> (load_beat && rr_r == 2'(unsigned'(s))))
    else $error("ane_llr_framer: live beat dropped from stream %0d", s);
  end

  // A done without a TLAST is owed nothing: aborted, not open and not on the port
  a_quiet_done_owes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (done_nxt && !close_done) |-> (i_ctx[done_ppdu_nxt[0]].aborted
      && !(open_r && open_ppdu_r == done_ppdu_nxt)
      && !(llr_valid_r && llr_user_r.ppdu == done_ppdu_nxt)))
  else $error("ane_llr_framer: PPDU %0d done with a beat still owed", done_ppdu_nxt);
`endif

endmodule
