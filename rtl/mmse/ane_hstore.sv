// H store: the channel estimate of every occupied tone of the present PPDU,
// in an even-tone and an odd-tone half of 960 words, each word the 16 complex
// entries of one tone. The estimator's two lanes write the MIMO pass and every
// midamble pass, each lane into the half of its tone's parity, one cycle after
// the record. The channel update reads a tone's word and writes its refresh
// back into the half of the tone's parity, also one cycle after the record.
// A read names one pair word and the halves wanted, and the words come out
// HSTORE_RD_LAT cycles later. A write takes its half's port from a read in
// the same cycle, and that read is lost.
module ane_hstore
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Only H, the tone, the pass and valid of each record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrec_lanes_t i_hrec,
    input  hrec_t       i_refresh,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrd_t        i_hrd,
    output hwords_t     o_hwords
);

  localparam int unsigned HWORD_W = $bits(hmat_t);
  localparam logic signed [TONE_W-1:0] TONE_EDGE = 961;
  localparam logic signed [TONE_W-1:0] TONE_LOW = -961;

  // Write stage. The header pass has one stream and is not kept.
  logic [N_LANES-1:0] refresh_here;
  logic [N_LANES-1:0] wr_valid_r;
  logic [N_LANES-1:0] wr_refresh_r;
  logic [HALF_AW-1:0] wr_word_r[N_LANES];
  hmat_t wr_h_r[N_LANES];

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      refresh_here[l] = i_refresh.valid && i_refresh.tone[0] == 1'(l);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= '0;
      wr_refresh_r <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        wr_valid_r[l]   <= (i_hrec[l].valid && i_hrec[l].pass != PASS_HDR) || refresh_here[l];
        wr_refresh_r[l] <= refresh_here[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < N_LANES; l++) begin
      if (refresh_here[l]) begin
        wr_word_r[l] <= tone_word(i_refresh.tone);
        wr_h_r[l] <= i_refresh.h;
      end else if (i_hrec[l].valid) begin
        wr_word_r[l] <= tone_word(i_hrec[l].tone);
        wr_h_r[l] <= i_hrec[l].h;
      end
    end
  end

  // Halves, half h written by lane h
  logic [HWORD_W-1:0] rdata[N_LANES];
  logic [N_LANES-1:0] read_taken;

  for (genvar h = 0; h < N_LANES; h++) begin : g_half
    assign read_taken[h] = i_hrd.valid[h] && !wr_valid_r[h];

    ane_ram_sp #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(HWORD_W),
        .SHALLOW_TILES(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (wr_valid_r[h] || i_hrd.valid[h]),
        .i_we   (wr_valid_r[h]),
        .i_addr (wr_valid_r[h] ? wr_word_r[h] : i_hrd.word),
        .i_wdata(wr_h_r[h]),
        .o_rdata(rdata[h])
    );
  end

  // Words out
  logic  [N_LANES-1:0] rd_valid_r;
  logic  [N_LANES-1:0] out_valid_r;
  hmat_t [N_LANES-1:0] out_h_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= '0;
      out_valid_r <= '0;
    end else begin
      rd_valid_r  <= read_taken;
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < N_LANES; h++) begin
      if (rd_valid_r[h]) begin
        out_h_r[h] <= rdata[h];
      end
    end
  end

  assign o_hwords.valid = out_valid_r;
  assign o_hwords.h = out_h_r;

  // Assertions
`ifndef SYNTHESIS
  // The disable condition reads current values, so a check that looks back
  // also needs the reset high on every edge it reaches, which this counter
  // of edges since the reset tells.
  localparam int unsigned SVA_SETTLED_W = $clog2(HSTORE_RD_LAT + 1);

  logic [SVA_SETTLED_W-1:0] sva_settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_settled_r <= '0;
    end else if (sva_settled_r != SVA_SETTLED_W'(HSTORE_RD_LAT)) begin
      sva_settled_r <= sva_settled_r + 1'b1;
    end
  end

  initial begin
    assert (HSTORE_RD_LAT == 2)
    else $error("ane_hstore: read pipeline does not match HSTORE_RD_LAT");
  end

  a_read_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hrd.valid != '0 |-> 32'(i_hrd.word) < HALF_DEPTH)
  else $error("ane_hstore: read of word %0d past the store", i_hrd.word);

  for (genvar h = 0; h < N_LANES; h++) begin : g_half_check
    // The update keeps the read and the write-back of one half apart by
    // the parity of the cycle, and training passes run with no reads
    a_no_read_under_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_valid_r[h] && i_hrd.valid[h]))
    else $error("ane_hstore: read of half %0d lost to a write in the same cycle", h);

    a_refresh_clear_of_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_refresh_r[h] && i_hrd.valid[h]))
    else $error("ane_hstore: refresh write-back of half %0d met a read", h);

    a_read_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sva_settled_r == SVA_SETTLED_W'(HSTORE_RD_LAT) |-> (o_hwords.valid[h] == $past(
        read_taken[h], HSTORE_RD_LAT
    )))
    else $error("ane_hstore: half %0d words out of step with their reads", h);
  end

  a_refresh_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh.valid |-> !i_hrec[0].valid && !i_hrec[1].valid)
  else $error("ane_hstore: refresh of tone %0d with an estimator record", i_refresh.tone);

  a_refresh_tone_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh.valid |-> i_refresh.tone >= TONE_LOW && i_refresh.tone <= TONE_EDGE
      && (i_refresh.tone > 1 || i_refresh.tone < -1))
  else $error("ane_hstore: refresh of tone %0d outside the occupied range", i_refresh.tone);

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
    a_write_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hrec[l].valid |-> i_hrec[l].tone[0] == 1'(l))
    else $error("ane_hstore: lane %0d record of tone %0d", l, i_hrec[l].tone);

    a_write_tone_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hrec[l].valid |-> i_hrec[l].tone >= TONE_LOW && i_hrec[l].tone <= TONE_EDGE
        && (i_hrec[l].tone > 1 || i_hrec[l].tone < -1))
    else
      $error(
          "ane_hstore: lane %0d record of tone %0d outside the occupied range", l, i_hrec[l].tone
      );

    a_pass_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hrec[l].valid |-> i_hrec[l].pass inside {PASS_HDR, PASS_MIMO, PASS_MID})
    else $error("ane_hstore: lane %0d record of unknown pass %0d", l, i_hrec[l].pass);
  end
`endif

endmodule
