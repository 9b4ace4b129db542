// The feeder cuts each descriptor's window out of the ingress buffer,
// derotates it and pushes it into the FFT as pairs x[n], x[n + N/2]. A
// descriptor waits in a one-entry slot while we compute its start phases and
// watch its window fill. At each symbol boundary we start that window if its
// symbol-buffer bank has a credit, drop it, or push the symbol in the FFT out
// with N/2 dummy pairs. A window starts once its sample N/2 is written and
// every pair then waits for its second sample, so the feed ends just after
// the window's last sample.
module ane_feeder
  import ane_pkg::*;
  import ane_fft_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  carrier_t                       i_carrier,
    input  logic                           i_desc_valid,
    input  desc_t                          i_desc,
    output logic                           o_desc_ready,
    input  logic        [      SCNT_W-1:0] i_wr_cnt,
    output logic                           o_rd_valid,
    output logic        [      SCNT_W-1:0] o_rd_cnt,
    input  logic                           i_rd_ready,
    input  logic                           i_rd_data_valid,
    input  ant12_pair_t                    i_rd_data,
    output logic                           o_keep_valid,
    output logic        [      SCNT_W-1:0] o_keep_cnt,
    input  logic        [SYMBUF_BANKS-1:0] i_bank_release,
    input  ctx_table_t                     i_ctx,
    output fft_in_t                        o_fft,
    output logic                           o_idle
);

  localparam int unsigned SAMPLE_DEPTH = 16;
  localparam int unsigned PREFILL = 8;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned NCO_ITER = 16;
  localparam int unsigned NCO_CYCLES = 2 + NCO_ITER + 3;
  localparam int unsigned DRAIN_CYCLES = NCO_CYCLES + FFT_PIPE_CYCLES + 4;
  localparam int unsigned QUIET_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned IDX_W = PAIR_IDX_W;
  localparam int unsigned RESERVE_W = $clog2(SAMPLE_DEPTH + 1);
  localparam int unsigned LEVEL_W = $clog2(SAMPLE_DEPTH + 1);
  localparam int unsigned K_W = OFFSET_W + 2;
  localparam int unsigned K_LO_W = 12;
  localparam int unsigned HI_PROD_W = NCO_W - K_LO_W;
  localparam int unsigned BACKOFF_SHIFT = 6;
  localparam int unsigned PHASE_CYCLES = 4;
  localparam int unsigned LASTS_W = 2;

  typedef enum logic [1:0] {
    ST_BOUNDARY,
    ST_READ,
    ST_FLUSH
  } state_e;

  typedef struct packed {
    logic [NCO_W-1:0] phase0;
    logic [NCO_W-1:0] phase_half;
    logic [NCO_W-1:0] cfo;
    tag_t             tag;
  } info_t;

  typedef struct packed {
    logic        first;
    logic        last;
    logic        dummy;
    ant12_pair_t s;
  } entry_t;

  typedef struct packed {
    logic first;
    logic last;
    logic dummy;
  } mark_t;

  // A context is live while its entry holds this PPDU and is not aborted
  function automatic logic ctx_live(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu) && !ctx[ppdu[0]].aborted;
  endfunction

  logic [$clog2(INFO_DEPTH+1)-1:0] info_level;

  // Every antenna is fed whatever the mask
  wire unused_mask;

  assign unused_mask = ^{i_carrier.ant_mask, info_level};

  // Size
  logic [FFT_LOG2_W-1:0] log2n_r;
  logic [    SCNT_W-1:0] size_r;
  logic [    SCNT_W-1:0] half_r;
  logic [    SCNT_W-1:0] half_inc_r;
  logic [     IDX_W-1:0] last_pair_r;

  // The size follows the carrier through reset, so it is right from the first cycle after it.
  always_ff @(posedge i_clk) begin
    log2n_r <= fft_log2(i_carrier.bw);
    size_r <= SCNT_W'(fft_size(i_carrier.bw));
    half_r <= SCNT_W'(fft_size(i_carrier.bw) >> 1);
    half_inc_r <= SCNT_W'(fft_size(i_carrier.bw) >> 1) + 1'b1;
    last_pair_r <= IDX_W'((fft_size(i_carrier.bw) >> 1) - 1'b1);
  end

  // Descriptor slot
  logic                           take;
  logic                           desc_ready_r;
  logic                           next_valid_r;
  logic                           next_valid_nxt;
  desc_t                          next_r;
  logic                           next_complete_r;
  logic                           next_half_r;
  logic                           next_live;
  logic        [      SCNT_W-1:0] window_end_r;
  logic        [      SCNT_W-1:0] half_start_r;
  logic        [      SCNT_W-1:0] half_start_inc_r;
  logic        [      SCNT_W-1:0] fill_margin;
  logic        [      SCNT_W-1:0] half_margin;
  logic        [PHASE_CYCLES-1:0] phase_pipe_r;
  logic                           phase_done_r;
  logic signed [         K_W-1:0] k_r;
  logic        [       NCO_W-1:0] prod_lo_r;
  logic        [   HI_PROD_W-1:0] prod_hi_r;
  logic        [       NCO_W-1:0] half_step_r;
  logic        [       NCO_W-1:0] phase0_r;
  logic        [       NCO_W-1:0] phase_half_r;
  logic                           leave_slot;

  assign o_desc_ready = desc_ready_r;
  assign take = i_desc_valid && desc_ready_r;
  assign next_live = ctx_live(i_ctx, next_r.tag.ppdu);
  assign next_valid_nxt = take || (next_valid_r && !leave_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      desc_ready_r <= 1'b0;
    end else begin
      next_valid_r <= next_valid_nxt;
      desc_ready_r <= !next_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      next_r <= i_desc;
      window_end_r <= i_desc.start_cnt + size_r;
      half_start_r <= i_desc.start_cnt + half_r;
      half_start_inc_r <= i_desc.start_cnt + half_inc_r;
      k_r <= signed'(K_W'(i_desc.tag.offset)) - signed'(K_W'(size_r >> BACKOFF_SHIFT));
    end
  end

  // Window may start once its sample N/2 is written, complete once all N are
  assign half_margin = half_start_r - i_wr_cnt;
  assign fill_margin = i_wr_cnt - window_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_half_r <= 1'b0;
      next_complete_r <= 1'b0;
    end else begin
      next_half_r <= next_valid_r && !take && half_margin[SCNT_W-1];
      next_complete_r <= next_valid_r && !take && !fill_margin[SCNT_W-1];
    end
  end

  // Start phases cfo * (offset - N/64) and N/2 samples on, one multiply per stage
  always_ff @(posedge i_clk) begin
    prod_lo_r <= next_r.cfo * NCO_W'(unsigned'(k_r[K_LO_W-1:0]));
    prod_hi_r <= next_r.cfo[HI_PROD_W-1:0] * unsigned'(HI_PROD_W'(signed'(k_r[K_W-1:K_LO_W])));
    half_step_r <= next_r.cfo << (log2n_r - 1'b1);
    phase0_r <= prod_lo_r + {prod_hi_r, K_LO_W'(0)};
    phase_half_r <= phase0_r + half_step_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_pipe_r <= '0;
      phase_done_r <= 1'b0;
    end else begin
      phase_pipe_r <= {phase_pipe_r[PHASE_CYCLES-2:0], take};
      if (take) begin
        phase_done_r <= 1'b0;
      end else if (phase_pipe_r[PHASE_CYCLES-1]) begin
        phase_done_r <= 1'b1;
      end
    end
  end

  // Bank credits
  // A credit returns with the release of its bank and goes with the start of
  // a real window. Real windows take banks 0, 1, 0, 1 from reset, as the
  // symbol buffer writes them.
  logic [SYMBUF_BANKS-1:0] credit_r;
  logic                    real_bank_r;
  logic                    start_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '1;
      real_bank_r <= 1'b0;
    end else begin
      for (int bank = 0; bank < SYMBUF_BANKS; bank++) begin
        if (i_bank_release[bank]) begin
          credit_r[bank] <= 1'b1;
        end else if (start_window && (int'(real_bank_r) == bank)) begin
          credit_r[bank] <= 1'b0;
        end
      end
      if (start_window) begin
        real_bank_r <= !real_bank_r;
      end
    end
  end

  // Symbol boundary decision
  state_e state_r;
  logic   at_boundary;
  logic   hold_real_r;
  logic   next_settling;
  logic   next_ready;
  logic   drop;
  logic   start_flush;
  logic   info_ready;

  assign at_boundary = (state_r == ST_BOUNDARY);
  assign next_settling = next_valid_r ? !phase_done_r : i_desc_valid;
  assign drop = at_boundary && next_valid_r && !next_live;

  // A window that would push a symbol out must be complete, so it goes in at
  // full rate. Any other window streams from its sample N/2.
  assign next_ready = next_valid_r && phase_done_r && next_live && credit_r[real_bank_r]
      && (hold_real_r ? next_complete_r : next_half_r);

  assign start_window = at_boundary && next_ready && info_ready;
  assign start_flush = at_boundary && hold_real_r && !next_settling && !drop && !next_ready;
  assign leave_slot = drop || start_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_real_r <= 1'b0;
    end else if (start_window) begin
      hold_real_r <= 1'b1;
    end else if (start_flush) begin
      hold_real_r <= 1'b0;
    end
  end

  // Request issue
  logic  [    IDX_W-1:0] idx_r;
  logic  [   SCNT_W-1:0] rd_cnt_r;
  logic  [   SCNT_W-1:0] rd_high_r;
  logic  [   SCNT_W-1:0] rd_high_inc_r;
  logic  [   SCNT_W-1:0] stay_margin;
  logic  [   SCNT_W-1:0] step_margin;
  logic                  written_r;
  logic  [RESERVE_W-1:0] reserved_r;
  logic                  can_issue;
  logic                  last_idx;
  logic                  read_open;
  logic                  issue;
  logic                  window_done;
  mark_t                 issue_mark;
  logic                  pop;

  assign can_issue = (reserved_r < RESERVE_W'(SAMPLE_DEPTH));
  assign last_idx = (idx_r == last_pair_r);
  assign read_open = (state_r == ST_READ) && can_issue && written_r;
  assign o_rd_valid = read_open;
  assign o_rd_cnt = rd_cnt_r;
  assign issue = (can_issue && (state_r == ST_FLUSH)) || (read_open && i_rd_ready);
  assign window_done = issue && last_idx;
  assign issue_mark = '{first: (idx_r == '0), last: last_idx, dummy: (state_r == ST_FLUSH)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_BOUNDARY;
      idx_r <= '0;
      rd_cnt_r <= '0;
      rd_high_r <= '0;
      rd_high_inc_r <= SCNT_W'(1);
    end else if (start_window) begin
      state_r <= ST_READ;
      idx_r <= '0;
      rd_cnt_r <= next_r.start_cnt;
      rd_high_r <= half_start_r;
      rd_high_inc_r <= half_start_inc_r;
    end else if (start_flush) begin
      state_r <= ST_FLUSH;
      idx_r   <= '0;
    end else if (issue) begin
      idx_r <= idx_r + 1'b1;
      rd_cnt_r <= rd_cnt_r + 1'b1;
      rd_high_r <= rd_high_inc_r;
      rd_high_inc_r <= rd_high_inc_r + 1'b1;
      if (window_done) begin
        state_r <= ST_BOUNDARY;
      end
    end
  end

  // Second sample of the pair at rd_high_r written, from the write count of
  // one cycle earlier. The next count has its own register, so one
  // subtractor sits in front of written_r instead of an increment followed by
  // a subtract.
  assign stay_margin = rd_high_r - i_wr_cnt;
  assign step_margin = rd_high_inc_r - i_wr_cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else if (start_window) begin
      written_r <= 1'b1;
    end else if (issue) begin
      written_r <= step_margin[SCNT_W-1];
    end else begin
      written_r <= stay_margin[SCNT_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else if (issue != pop) begin
      reserved_r <= issue ? reserved_r + 1'b1 : reserved_r - 1'b1;
    end
  end

  // Read latency, with dummy requests riding along
  logic   [INGRESS_RD_LAT-1:0] ret_valid_r;
  mark_t                       ret_mark;
  logic                        push;
  entry_t                      push_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[INGRESS_RD_LAT-2:0], issue};
    end
  end

  ane_delay #(
      .WIDTH($bits(mark_t)),
      .DELAY(INGRESS_RD_LAT)
  ) u_mark_delay (
      .i_clk(i_clk),
      .i_d  (issue_mark),
      .o_q  (ret_mark)
  );

  assign push = ret_valid_r[INGRESS_RD_LAT-1];
  assign push_entry = '{
          first: ret_mark.first,
          last: ret_mark.last,
          dummy: ret_mark.dummy,
          s: ret_mark.dummy ? ant12_pair_t'('0) : i_rd_data
      };

  // Pair and window FIFOs
  logic                 sample_ready;
  logic                 sample_valid;
  entry_t               head;
  logic   [LEVEL_W-1:0] sample_level;
  logic   [LASTS_W-1:0] lasts_r;
  logic                 run_r;
  logic                 info_push;
  logic                 info_valid;
  logic                 info_pop;
  info_t                info_head;
  info_t                info_entry;

  ane_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(SAMPLE_DEPTH)
  ) u_sample_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(sample_ready),
      .i_data (push_entry),
      .o_valid(sample_valid),
      .i_ready(pop),
      .o_data (head),
      .o_level(sample_level)
  );

  assign info_push = start_window;
  assign info_entry = '{
          phase0: phase0_r,
          phase_half: phase_half_r,
          cfo: next_r.cfo,
          tag: next_r.tag
      };
  assign info_pop = pop && head.first && !head.dummy;

  ane_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(info_push),
      .o_ready(info_ready),
      .i_data (info_entry),
      .o_valid(info_valid),
      .i_ready(info_pop),
      .o_data (info_head),
      .o_level(info_level)
  );

  // Each window starts once PREFILL pairs wait, then runs one per cycle.
  assign pop = sample_valid && (run_r || (sample_level >= LEVEL_W'(PREFILL)) || (lasts_r != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      lasts_r <= '0;
    end else begin
      if (pop) begin
        run_r <= !head.last;
      end
      lasts_r <= lasts_r + LASTS_W'(push && push_entry.last) - LASTS_W'(pop && head.last);
    end
  end

  // Derotation
  tag_t        cur_tag_r;
  feed_side_t  nco_side_in;
  logic        nco_valid;
  ant16_pair_t nco_data;
  feed_side_t  nco_side;

  always_ff @(posedge i_clk) begin
    if (info_pop) begin
      cur_tag_r <= info_head.tag;
    end
  end

  assign nco_side_in = '{
          first: head.first,
          last: head.last,
          dummy: head.dummy,
          tag: info_pop ? info_head.tag : cur_tag_r
      };

  ane_nco #(
      .ITER(NCO_ITER)
  ) u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (pop),
      .i_load      (info_pop),
      .i_phase0    (info_head.phase0),
      .i_phase_half(info_head.phase_half),
      .i_step      (info_head.cfo),
      .i_data      (head.s),
      .i_side      (nco_side_in),
      .o_valid     (nco_valid),
      .o_data      (nco_data),
      .o_side      (nco_side)
  );

  // Outputs
  fft_in_t               fft_r;
  logic                  keep_valid_r;
  logic    [ SCNT_W-1:0] keep_cnt_r;
  logic    [QUIET_W-1:0] quiet_r;
  logic                  idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fft_r.valid <= 1'b0;
    end else begin
      fft_r.valid <= nco_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (nco_valid) begin
      fft_r.first <= nco_side.first;
      fft_r.last  <= nco_side.last;
      fft_r.dummy <= nco_side.dummy;
      fft_r.s     <= nco_data;
      fft_r.tag   <= nco_side.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_valid_r <= 1'b0;
      keep_cnt_r <= '0;
      quiet_r <= QUIET_W'(DRAIN_CYCLES);
      idle_r <= 1'b1;
    end else begin
      keep_valid_r <= (state_r == ST_READ) || next_valid_r;
      keep_cnt_r   <= (state_r == ST_READ) ? rd_cnt_r : next_r.start_cnt;
      if (pop) begin
        quiet_r <= '0;
      end else if (quiet_r != QUIET_W'(DRAIN_CYCLES)) begin
        quiet_r <= quiet_r + 1'b1;
      end
      idle_r <= at_boundary && !next_valid_r && !hold_real_r && (reserved_r == '0)
          && (quiet_r == QUIET_W'(DRAIN_CYCLES));
    end
  end

  assign o_fft = fft_r;
  assign o_keep_valid = keep_valid_r;
  assign o_keep_cnt = keep_cnt_r;
  assign o_idle = idle_r;

  // Assertions
`ifndef SYNTHESIS
  a_desc_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_desc_valid && !o_desc_ready) |=> i_desc_valid)
  else $error("ane_feeder: descriptor withdrawn before it was taken");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_desc_valid && !o_desc_ready) |=> $stable(
      i_desc
  ))
  else $error("ane_feeder: descriptor changed before it was taken");

  a_rd_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_cnt
  )))
  else $error("ane_feeder: read request dropped before it was taken");

  a_rd_data_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_data_valid == (push && !ret_mark.dummy))
  else $error("ane_feeder: ingress data out of step with the requests");

  a_sample_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> sample_ready)
  else $error("ane_feeder: sample FIFO overrun");

  a_window_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_pop |-> info_valid)
  else $error("ane_feeder: window started with no window record");

  a_bank_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_window |-> credit_r[real_bank_r])
  else $error("ane_feeder: window started into bank %0d without its credit", real_bank_r);

  for (genvar bank = 0; bank < SYMBUF_BANKS; bank++) begin : g_release_check
    a_release_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bank_release[bank] |-> !credit_r[bank])
    else $error("ane_feeder: release of bank %0d, which holds its credit", bank);
  end

  a_window_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_window |-> half_margin[SCNT_W-1])
  else $error("ane_feeder: window started before its sample N/2 was written");

  a_push_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_window && hold_real_r) |-> !fill_margin[SCNT_W-1])
  else $error("ane_feeder: incomplete window pushed out a symbol");

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid |-> (signed'(i_wr_cnt - rd_high_r) > 0))
  else $error("ane_feeder: read of pair %0d passes the write count %0d", o_rd_cnt, i_wr_cnt);

  a_next_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_high_inc_r == rd_high_r + 1'b1)
      && ((state_r != ST_READ) || (rd_high_r == rd_cnt_r + half_r)))
  else $error("ane_feeder: pair read counts out of step");

  a_size_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !o_idle |=> $stable(log2n_r))
  else $error("ane_feeder: FFT size changed while busy");
`endif

endmodule
