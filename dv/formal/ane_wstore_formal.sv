// Formal harness of the weight ping-pong: the write gates of both weight
// former lanes, the weight store with its even and odd halves and the
// detector's read gate, with a context table that keeps the sequencer's
// rules (PPDU numbers in turn, an entry reused only after it was freed, the
// aborted bit sticky). The lanes are driven independently, which is more
// than the estimator does. A model of the symbol buffer's reader adds the
// rule within one PPDU: its bank is written only while training is read.
// With WSTORE_REFRESH defined, a refresh writer puts the refresh record of
// a data read on the store's write port REFRESH_LAT cycles after the read.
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
    input logic        [1:0] i_abort,
    input logic        [1:0] i_go,
    input logic        [1:0] i_train,
    input logic              i_refresh
);

  localparam int unsigned WFORM_END = WFORM_LAT - 1;
  // Weight former stages that hold a record, the output register last
  localparam int unsigned N_STAGES = WFORM_END + 1;

  ctx_table_t ctx_r;
  wwr_lanes_t wwr;
  wrd_t wrd;
  wrec_t wrec;
  wflag_t wflag;
  eq_t eq;
  wwr_lanes_t wwr_store;
  logic [1:0] refresh_busy;
  logic [1:0] free;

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
      .i_wwr  (wwr_store),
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
  assign free  = i_free & ~refresh_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      next_ppdu_r <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (free[e]) begin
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
  logic rd_data_r;

  always_ff @(posedge i_clk) begin
    ctx_d_r <= i_rst_n ? ctx_r : '0;
    rd_data_r <= i_ytone.tag.kind == KIND_DATA;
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

  // Lane ends per bank since its latest first record
  wflag_t wflag_d_r;
  wwr_lanes_t wwr_d_r;
  logic [1:0] ended_r[2];
  logic [1:0] ended_d_r[2];
  logic [1:0] reassigned;
  logic [1:0] reassigned_d_r;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      reassigned[e] = ctx_r[e].valid && (!ctx_d_r[e].valid || ctx_d_r[e].ppdu != ctx_r[e].ppdu);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wflag_d_r <= '0;
      reassigned_d_r <= '0;
      wwr_d_r[0].valid <= 1'b0;
      wwr_d_r[1].valid <= 1'b0;
      ended_r[0] <= '0;
      ended_r[1] <= '0;
      ended_d_r[0] <= '0;
      ended_d_r[1] <= '0;
    end else begin
      wflag_d_r <= wflag;
      reassigned_d_r <= reassigned;
      wwr_d_r <= wwr;
      ended_d_r <= ended_r;
      for (int b = 0; b < 2; b++) begin
        logic [1:0] ended;
        ended = ended_r[b];
        if (reassigned[b]) begin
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

  // Pass flags rise only with a last record of their pass once both lanes
  // have written their last record since the bank's latest first record. The
  // midamble count steps then, and it is cleared, as the MIMO flag is, by a
  // new PPDU or a first record of a header or MIMO pass. A midamble pass
  // leaves the header and MIMO flags alone.
  always_comb begin
    if (check) begin
      for (int b = 0; b < 2; b++) begin
        logic [1:0] last_hdr;
        logic [1:0] last_mimo;
        logic [1:0] last_mid;
        logic [1:0] first_only;
        logic [1:0] first_ppdu;
        logic [1:0] first_mid;
        logic first_hdr;
        logic [MID_CNT_W-1:0] count;
        for (int l = 0; l < N_LANES; l++) begin
          logic here;
          here = wwr_d_r[l].valid && wwr_d_r[l].bank == 1'(b);
          last_hdr[l] = here && wwr_d_r[l].last && wwr_d_r[l].pass == PASS_HDR;
          last_mimo[l] = here && wwr_d_r[l].last && wwr_d_r[l].pass == PASS_MIMO;
          last_mid[l] = here && wwr_d_r[l].last && wwr_d_r[l].pass == PASS_MID;
          first_only[l] = here && wwr_d_r[l].first && !wwr_d_r[l].last;
          first_ppdu[l] = here && wwr_d_r[l].first && wwr_d_r[l].pass != PASS_MID;
          first_mid[l] = here && wwr_d_r[l].first && wwr_d_r[l].pass == PASS_MID;
        end
        first_hdr = (first_only[0] && wwr_d_r[0].pass == PASS_HDR)
            || (first_only[1] && wwr_d_r[1].pass == PASS_HDR);
        if (wflag.hdr_done[b] && !wflag_d_r.hdr_done[b]) begin
          assert (last_hdr != '0 && ended_r[b] == 2'b11);
        end
        if (wflag.mimo_done[b] && !wflag_d_r.mimo_done[b]) begin
          assert (last_mimo != '0 && ended_r[b] == 2'b11);
        end
        count = (reassigned_d_r[b] || first_ppdu != '0) ? '0 : wflag_d_r.mid_done[b];
        if (last_mid != '0 && ended_r[b] == 2'b11) count = count + 1'b1;
        assert (wflag.mid_done[b] == count);
        if ((first_only & first_ppdu) != '0 && (last_hdr | last_mimo) == '0) begin
          assert (!wflag.mimo_done[b] && wflag.mid_done[b] == '0);
          assert (!first_hdr || !wflag.hdr_done[b]);
        end
        if (first_mid != '0 && first_ppdu == '0 && !reassigned_d_r[b]
            && (last_hdr | last_mimo) == '0) begin
          assert (wflag.hdr_done[b] == wflag_d_r.hdr_done[b]);
          assert (wflag.mimo_done[b] == wflag_d_r.mimo_done[b]);
        end
      end
    end
  end

  // Reader model. The symbol buffer reads one symbol at a time, so each
  // PPDU goes through training phases in turn (the header pass, the MIMO
  // pass, then one per midamble), each followed by a data phase that
  // starts only when the read gate sees that pass's flag or count. In a
  // training phase the lanes send one pass of the phase's kind in step,
  // first to last, as the estimator does, and no HDR or DATA tone is read.
  // Records of PPDUs that are not live carry the number of one of the last
  // 128 PPDUs. follows_r says that every input so far kept these rules, and
  // the properties below hold while it does.
  localparam logic PH_TRAIN = 1'b0;
  localparam logic PH_DATA = 1'b1;
  localparam int unsigned TRAIN_W = 6;
  localparam logic [TRAIN_W-1:0] TRAIN_LAST = 6'd32;
  localparam logic [1:0] LANE_IDLE = 2'd0;
  localparam logic [1:0] LANE_OPEN = 2'd1;
  localparam logic [1:0] LANE_ENDED = 2'd2;
  // Ages of a lane's first, last and latest record of the phase: a record
  // that entered a cycles ago sits at stage a, and past N_STAGES it has
  // been written
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_WRITTEN = AGE_W'(N_STAGES + 1);

  logic [N_LANES-1:0][1:0][AGE_W-1:0] first_age_r;
  logic [N_LANES-1:0][1:0][AGE_W-1:0] last_age_r;
  logic [N_LANES-1:0][1:0][AGE_W-1:0] latest_age_r;

  logic [1:0] phase_r;
  logic [1:0][TRAIN_W-1:0] train_r;
  logic [N_LANES-1:0][1:0][1:0] lane_r;
  logic follows_r;
  logic slot_r;
  logic [1:0] data_seen_r;
  logic [1:0] gate_open;
  logic follows;

  function automatic pass_e train_pass(input logic [TRAIN_W-1:0] train);
    return (train == '0) ? PASS_HDR : (train == 6'd1) ? PASS_MIMO : PASS_MID;
  endfunction

  function automatic logic recent(input logic [PPDU_W-1:0] next, input logic [PPDU_W-1:0] ppdu,
                                  input int unsigned slack);
    logic [PPDU_W-1:0] distance;
    distance = next - ppdu;
    return distance != '0 && 32'(distance) <= 128 + slack;
  endfunction

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic flag;
      if (train_r[e] == '0) begin
        flag = wflag.hdr_done[e];
      end else if (train_r[e] == 6'd1) begin
        flag = wflag.mimo_done[e];
      end else begin
        flag = TRAIN_W'(wflag.mid_done[e]) >= train_r[e] - 6'd1;
      end
      gate_open[e] = phase_r[e] == PH_TRAIN && lane_r[0][e] == LANE_ENDED
          && lane_r[1][e] == LANE_ENDED && flag;
    end

    follows = 1'b1;
    if (i_pinv[0].side.valid != i_pinv[1].side.valid || i_pinv[0].side.valid
        && (i_pinv[0].side.pass != i_pinv[1].side.pass
        || i_pinv[0].side.first != i_pinv[1].side.first
        || i_pinv[0].side.last != i_pinv[1].side.last
        || i_pinv[0].side.ppdu != i_pinv[1].side.ppdu)) begin
      follows = 1'b0;
    end
    for (int l = 0; l < N_LANES; l++) begin
      mside_t side;
      side = i_pinv[l].side;
      if (side.valid) begin
        if (live(ctx_r, side.ppdu)) begin
          if (phase_r[side.ppdu[0]] != PH_TRAIN || side.pass != train_pass(
                  train_r[side.ppdu[0]]
              )) begin
            follows = 1'b0;
          end
          if (lane_r[l][side.ppdu[0]] == LANE_IDLE && !side.first) follows = 1'b0;
          if (lane_r[l][side.ppdu[0]] == LANE_OPEN && side.first) follows = 1'b0;
          if (lane_r[l][side.ppdu[0]] == LANE_ENDED) follows = 1'b0;
        end else if (!recent(next_ppdu_r, side.ppdu, 0)) begin
          follows = 1'b0;
        end
      end
    end
    if (i_ytone.valid && (i_ytone.tag.kind == KIND_HDR || i_ytone.tag.kind == KIND_DATA) && live(
            ctx_r, i_ytone.tag.ppdu
        ) && phase_r[i_ytone.tag.ppdu[0]] != PH_DATA) begin
      follows = 1'b0;
    end
`ifdef WSTORE_REFRESH
    // Parity rule on data tones, and no header tone after the first data
    // tone of a PPDU
    if (i_ytone.valid && live(ctx_r, i_ytone.tag.ppdu)) begin
      if (i_ytone.tag.kind == KIND_DATA && i_ytone.tone[0] != slot_r) follows = 1'b0;
      if (i_ytone.tag.kind == KIND_HDR && data_seen_r[i_ytone.tag.ppdu[0]]) follows = 1'b0;
    end
`endif
  end

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == AGE_WRITTEN) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      train_r <= '0;
      lane_r <= '0;
      first_age_r <= {(N_LANES * 2) {AGE_WRITTEN}};
      last_age_r <= {(N_LANES * 2) {AGE_WRITTEN}};
      latest_age_r <= {(N_LANES * 2) {AGE_WRITTEN}};
      follows_r <= 1'b1;
    end else begin
      follows_r <= follows_r && follows;
      for (int l = 0; l < N_LANES; l++) begin
        for (int e = 0; e < 2; e++) begin
          mside_t side;
          side = i_pinv[l].side;
          first_age_r[l][e]  <= older(first_age_r[l][e]);
          last_age_r[l][e]   <= older(last_age_r[l][e]);
          latest_age_r[l][e] <= older(latest_age_r[l][e]);
          if (side.valid && live(ctx_r, side.ppdu) && side.ppdu[0] == 1'(e)) begin
            latest_age_r[l][e] <= AGE_W'(1);
            if (side.first) first_age_r[l][e] <= AGE_W'(1);
            if (side.last) last_age_r[l][e] <= AGE_W'(1);
            if (side.last) begin
              lane_r[l][e] <= LANE_ENDED;
            end else if (side.first) begin
              lane_r[l][e] <= LANE_OPEN;
            end
          end
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (alloc && next_ppdu_r[0] == 1'(e)) begin
          phase_r[e]   <= PH_TRAIN;
          train_r[e]   <= '0;
          lane_r[0][e] <= LANE_IDLE;
          lane_r[1][e] <= LANE_IDLE;
        end else if (i_go[e] && gate_open[e]) begin
          phase_r[e] <= PH_DATA;
        end else if (i_train[e] && phase_r[e] == PH_DATA && train_r[e] != TRAIN_LAST) begin
          phase_r[e]   <= PH_TRAIN;
          train_r[e]   <= train_r[e] + 1'b1;
          lane_r[0][e] <= LANE_IDLE;
          lane_r[1][e] <= LANE_IDLE;
        end
      end
    end
  end

  // Records in the weight formers, the output register last
  logic   [N_LANES-1:0][N_STAGES:1] st_valid;
  mside_t [N_LANES-1:0][N_STAGES:1] st_side;

  for (genvar l = 0; l < N_LANES; l++) begin : g_stage_lane
    for (genvar k = 1; k < N_STAGES; k++) begin : g_stage
      assign st_valid[l][k] = g_lane[l].u_wform.valid_pipe_r[k-1];
      assign st_side[l][k]  = g_lane[l].u_wform.side_s[k];
    end

    always_comb begin
      st_valid[l][N_STAGES] = wwr[l].valid;
      st_side[l][N_STAGES] = '0;
      st_side[l][N_STAGES].valid = wwr[l].valid;
      st_side[l][N_STAGES].pass = wwr[l].pass;
      st_side[l][N_STAGES].first = wwr[l].first;
      st_side[l][N_STAGES].last = wwr[l].last;
      st_side[l][N_STAGES].ppdu = wwr[l].ppdu;
    end
  end

  // A lane's records of an entry's PPDU still to be written, and whether it
  // has written one in this phase
  logic [N_LANES-1:0][1:0] pending;
  logic [N_LANES-1:0][1:0] wrote;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      for (int e = 0; e < 2; e++) begin
        pending[l][e] = lane_r[l][e] != LANE_IDLE && latest_age_r[l][e] != AGE_WRITTEN;
        wrote[l][e]   = lane_r[l][e] != LANE_IDLE && first_age_r[l][e] == AGE_WRITTEN;
      end
    end
  end

  logic model_check;

  assign model_check = check && follows_r;

  // Within a PPDU, writes come only in a training phase and never meet a
  // data read of the bank, which is what makes the midamble's write in
  // place safe
  always_comb begin
    if (model_check) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (wwr[l].valid) begin
          assert (phase_r[wwr[l].bank] == PH_TRAIN);
        end
        if (wrd.valid) begin
          assert (!(wwr[l].valid && wwr[l].bank == wrd.bank));
          assert (!(pass_open_r[l][wrd.bank] && pass_ppdu_r[l][wrd.bank] == rd_ppdu_r));
          assert (!(wwr[l].valid && wwr[l].pass == PASS_MID && wwr[l].bank == wrd.bank));
        end
      end
    end
  end

  // Invariants of the reader model
  always_comb begin
    if (model_check) begin
      // Lanes in step
      for (int k = 1; k <= N_STAGES; k++) begin
        assert (st_valid[0][k] == st_valid[1][k]);
        if (st_valid[0][k]) begin
          assert (st_side[0][k].pass == st_side[1][k].pass);
          assert (st_side[0][k].first == st_side[1][k].first);
          assert (st_side[0][k].last == st_side[1][k].last);
          assert (st_side[0][k].ppdu == st_side[1][k].ppdu);
        end
      end
      for (int e = 0; e < 2; e++) begin
        assert (lane_r[0][e] == lane_r[1][e]);
        assert (first_age_r[0][e] == first_age_r[1][e]);
        assert (last_age_r[0][e] == last_age_r[1][e]);
        assert (latest_age_r[0][e] == latest_age_r[1][e]);
      end
      for (int l = 0; l < N_LANES; l++) begin
        for (int e = 0; e < 2; e++) begin
          assert (first_age_r[l][e] != '0 && first_age_r[l][e] <= AGE_WRITTEN);
          assert (last_age_r[l][e] != '0 && last_age_r[l][e] <= AGE_WRITTEN);
          assert (latest_age_r[l][e] != '0 && latest_age_r[l][e] <= AGE_WRITTEN);
        end
        if (wwr[l].valid) begin
          assert (wwr[l].ppdu == wr_ppdu_r[l]);
        end
        for (int k = 1; k <= N_STAGES; k++) begin
          if (st_valid[l][k]) begin
            assert (recent(next_ppdu_r, st_side[l][k].ppdu, k));
          end
          if (st_valid[l][k] && live(ctx_r, st_side[l][k].ppdu)) begin
            logic e;
            e = st_side[l][k].ppdu[0];
            assert (phase_r[e] == PH_TRAIN && lane_r[l][e] != LANE_IDLE);
            assert (st_side[l][k].pass == train_pass(train_r[e]));
            assert (32'(first_age_r[l][e]) >= k && 32'(latest_age_r[l][e]) <= k);
            assert (st_side[l][k].first == (32'(first_age_r[l][e]) == k));
            if (lane_r[l][e] == LANE_ENDED) begin
              assert (32'(last_age_r[l][e]) <= k);
              assert (st_side[l][k].last == (32'(last_age_r[l][e]) == k));
            end else begin
              assert (!st_side[l][k].last);
            end
          end
        end
      end

      for (int e = 0; e < 2; e++) begin
        if (ctx_r[e].valid && !ctx_r[e].aborted) begin
          logic complete;
          complete = lane_r[0][e] == LANE_ENDED && lane_r[1][e] == LANE_ENDED
              && !pending[0][e] && !pending[1][e];
          for (int l = 0; l < N_LANES; l++) begin
            assert (lane_r[l][e] != 2'd3);
            // The first, the last and the latest record of a lane, where
            // they are still in flight
            for (int k = 1; k <= N_STAGES; k++) begin
              logic here;
              here = st_valid[l][k] && st_side[l][k].ppdu == ctx_r[e].ppdu;
              if (lane_r[l][e] != LANE_IDLE) begin
                if (32'(first_age_r[l][e]) == k || 32'(latest_age_r[l][e]) == k) assert (here);
              end
              if (lane_r[l][e] == LANE_ENDED && 32'(last_age_r[l][e]) == k) begin
                assert (here);
              end
            end
            if (lane_r[l][e] != LANE_IDLE) begin
              assert (latest_age_r[l][e] <= first_age_r[l][e]);
            end
            if (lane_r[l][e] == LANE_ENDED) begin
              assert (latest_age_r[l][e] == last_age_r[l][e]);
            end
            if (ended_r[e][l] && (wrote[0][e] || wrote[1][e])) begin
              assert (lane_r[l][e] == LANE_ENDED && !pending[l][e]);
            end
            if (pass_open_r[l][e] && pass_ppdu_r[l][e] == ctx_r[e].ppdu) begin
              assert (phase_r[e] == PH_TRAIN && (pending[l][e] || lane_r[l][e] != LANE_ENDED));
            end
          end
          if (phase_r[e] == PH_DATA) begin
            assert (complete);
          end
          assert (train_r[e] <= TRAIN_LAST);
          if (!reassigned[e]) begin
            if (train_r[e] == '0) begin
              assert (!wflag.mimo_done[e] && wflag.mid_done[e] == '0);
              if (phase_r[e] == PH_TRAIN) begin
                assert (!wflag.hdr_done[e] || complete);
              end else begin
                assert (wflag.hdr_done[e]);
              end
            end else if (train_r[e] == 6'd1) begin
              assert (wflag.mid_done[e] == '0);
              if (phase_r[e] == PH_TRAIN) begin
                assert (!wflag.mimo_done[e] || complete);
              end else begin
                assert (wflag.mimo_done[e]);
              end
            end else if (phase_r[e] == PH_TRAIN) begin
              assert (TRAIN_W'(wflag.mid_done[e]) == train_r[e] - 6'd2
                      || (TRAIN_W'(wflag.mid_done[e]) == train_r[e] - 6'd1 && complete));
            end else begin
              assert (TRAIN_W'(wflag.mid_done[e]) == train_r[e] - 6'd1);
            end
          end else begin
            assert (phase_r[e] == PH_TRAIN && train_r[e] == '0);
            assert (lane_r[0][e] == LANE_IDLE && lane_r[1][e] == LANE_IDLE);
          end
        end
      end
    end
  end

  // Refresh writer
`ifdef WSTORE_REFRESH
  // A refresh record reaches the store a fixed odd number of cycles after
  // the weight read of its tone, 347 at the top and 5 here. The context
  // table frees no entry while a refresh of its PPDU is in flight, and a
  // record that would meet a pass write is not presented, because the lane
  // mux never lets the two share a lane.
  localparam int unsigned REFRESH_LAT = 5;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [PPDU_W-1:0] ppdu;
    logic signed [TONE_W-1:0] tone;
  } refresh_t;

  refresh_t [REFRESH_LAT:1] refresh_r;
  logic [N_LANES-1:0] refresh_land;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
      data_seen_r <= '0;
      for (int j = 1; j <= REFRESH_LAT; j++) refresh_r[j].valid <= 1'b0;
    end else begin
      slot_r <= !slot_r;
      for (int e = 0; e < 2; e++) begin
        if (alloc && next_ppdu_r[0] == 1'(e)) begin
          data_seen_r[e] <= 1'b0;
        end else if (i_ytone.valid && i_ytone.tag.kind == KIND_DATA && live(
                ctx_r, i_ytone.tag.ppdu
            ) && i_ytone.tag.ppdu[0] == 1'(e)) begin
          data_seen_r[e] <= 1'b1;
        end
      end
      refresh_r[1].valid <= wrd.valid && rd_data_r && i_refresh;
      for (int j = 2; j <= REFRESH_LAT; j++) refresh_r[j].valid <= refresh_r[j-1].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    refresh_r[1].bank <= wrd.bank;
    refresh_r[1].ppdu <= rd_ppdu_r;
    refresh_r[1].tone <= wrd.tone;
    for (int j = 2; j <= REFRESH_LAT; j++) begin
      refresh_r[j].bank <= refresh_r[j-1].bank;
      refresh_r[j].ppdu <= refresh_r[j-1].ppdu;
      refresh_r[j].tone <= refresh_r[j-1].tone;
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      refresh_busy[e] = (i_ytone.valid && i_ytone.tag.kind == KIND_DATA
          && i_ytone.tag.ppdu[0] == 1'(e)) || (wrd.valid && rd_data_r && wrd.bank == 1'(e));
      for (int j = 1; j <= REFRESH_LAT; j++) begin
        if (refresh_r[j].valid && refresh_r[j].bank == 1'(e)) refresh_busy[e] = 1'b1;
      end
    end
    wwr_store = wwr;
    for (int l = 0; l < N_LANES; l++) begin
      refresh_land[l] = refresh_r[REFRESH_LAT].valid && refresh_r[REFRESH_LAT].tone[0] == 1'(l)
          && !wwr[0].valid && !wwr[1].valid;
      if (refresh_land[l]) begin
        wwr_store[l] = '0;
        wwr_store[l].valid = 1'b1;
        wwr_store[l].pass = PASS_REFRESH;
        wwr_store[l].bank = refresh_r[REFRESH_LAT].bank;
        wwr_store[l].ppdu = refresh_r[REFRESH_LAT].ppdu;
        wwr_store[l].tone = refresh_r[REFRESH_LAT].tone;
      end
    end
  end

  // A refresh write lands in its own PPDU's bank, which no pass of another
  // PPDU holds open and no read of another PPDU reads, and never on the half
  // being read
  always_comb begin
    if (check) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (refresh_land[l]) begin
          assert (wwr_store[l].bank == wwr_store[l].ppdu[0]);
          assert (ctx_r[wwr_store[l].bank].valid
                  && ctx_r[wwr_store[l].bank].ppdu == wwr_store[l].ppdu);
          for (int m = 0; m < N_LANES; m++) begin
            assert (!(pass_open_r[m][wwr_store[l].bank]
                      && pass_ppdu_r[m][wwr_store[l].bank] != wwr_store[l].ppdu));
          end
          if (wrd.valid && wrd.bank == wwr_store[l].bank) begin
            assert (rd_ppdu_r == wwr_store[l].ppdu);
          end
        end
      end
    end
    if (model_check) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (refresh_land[l]) begin
          assert (wwr_store[l].tone[0] == 1'(l));
          for (int m = 0; m < N_LANES; m++) begin
            assert (!(pass_open_r[m][wwr_store[l].bank] && live(ctx_r, wwr_store[l].ppdu)));
          end
          if (wrd.valid && wrd.bank == wwr_store[l].bank) begin
            assert (wrd.tone[0] != 1'(l));
          end
        end
      end
      // No half of a bank is written and read in one cycle
      assert (!(u_wstore.g_bank[0].g_half[0].write_here && u_wstore.g_bank[0].g_half[0].read_here));
      assert (!(u_wstore.g_bank[0].g_half[1].write_here && u_wstore.g_bank[0].g_half[1].read_here));
      assert (!(u_wstore.g_bank[1].g_half[0].write_here && u_wstore.g_bank[1].g_half[0].read_here));
      assert (!(u_wstore.g_bank[1].g_half[1].write_here && u_wstore.g_bank[1].g_half[1].read_here));
    end
  end

  // Invariants of the refresh writer
  always_comb begin
    if (check) begin
      if (wrd.valid && rd_data_r) begin
        assert (ctx_r[wrd.bank].valid && ctx_r[wrd.bank].ppdu == rd_ppdu_r);
      end
      for (int j = 1; j <= REFRESH_LAT; j++) begin
        if (refresh_r[j].valid) begin
          assert (refresh_r[j].bank == refresh_r[j].ppdu[0]);
          assert (ctx_r[refresh_r[j].bank].valid
                  && ctx_r[refresh_r[j].bank].ppdu == refresh_r[j].ppdu);
        end
      end
    end
    if (model_check) begin
      if (wrd.valid && rd_data_r) begin
        assert (wrd.tone[0] != slot_r && data_seen_r[wrd.bank]);
      end
      if (wrd.valid && !rd_data_r) begin
        assert (!data_seen_r[wrd.bank]);
      end
      // A training phase that follows a refresh's read has not yet written
      // its first record
      if (wrd.valid && rd_data_r) begin
        assert (phase_r[wrd.bank] == PH_DATA
                || (lane_r[0][wrd.bank] == LANE_IDLE && lane_r[1][wrd.bank] == LANE_IDLE));
      end
      for (int e = 0; e < 2; e++) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (live(
                  ctx_r, ctx_r[e].ppdu
              ) && pass_open_r[l][e] && pass_ppdu_r[l][e] == ctx_r[e].ppdu) begin
            assert (lane_r[l][e] != LANE_IDLE && first_age_r[l][e] == AGE_WRITTEN);
          end
        end
      end
      for (int j = 1; j <= REFRESH_LAT; j++) begin
        if (refresh_r[j].valid) begin
          assert (refresh_r[j].tone[0] == (slot_r ^ 1'(j % 2) ^ 1'b1));
          assert (data_seen_r[refresh_r[j].bank]);
          for (int l = 0; l < N_LANES; l++) begin
            assert (phase_r[refresh_r[j].bank] == PH_DATA
                    || lane_r[l][refresh_r[j].bank] == LANE_IDLE
                    || 32'(first_age_r[l][refresh_r[j].bank]) <= j);
          end
        end
      end
    end
  end
`else
  assign slot_r = 1'b0;
  assign data_seen_r = '0;
  assign refresh_busy = '0;
  assign wwr_store = wwr;
`endif

  // Invariants that make the proof inductive
  always_comb begin
    if (check) begin
      for (int b = 0; b < 2; b++) begin
        assert (u_wstore.ended_r[b] == ended_r[b]);
        assert (u_wstore.entry_valid_r[b] == ctx_d_r[b].valid);
        if (ctx_d_r[b].valid) begin
          assert (u_wstore.entry_ppdu_r[b] == ctx_d_r[b].ppdu);
        end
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
