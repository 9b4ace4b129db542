// Packs one stream's soft bits into beats of 48. A tone's bits are shifted to
// the fill position and merged with the partial beat, and whatever runs past
// slot 47 becomes the start of the next beat. A tone that both ends the
// symbol and straddles a beat boundary leaves a short last beat, which goes
// out in the following cycle.
module ane_llr_packer
  import ane_pkg::*;
  import ane_framer_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic             i_first,
    input  logic             i_last,
    input  logic       [3:0] i_n_bits,
    input  llr_tone_t        i_llr,
    input  beat_info_t       i_info,
    output logic             o_valid,
    output beat_t            o_beat
);

  localparam int unsigned SLOTS = BEAT_LLRS + MAX_BITS;
  localparam int unsigned FILL_W = $clog2(BEAT_LLRS);
  localparam int unsigned TOTAL_W = $clog2(SLOTS);
  localparam logic [TOTAL_W-1:0] FULL = TOTAL_W'(BEAT_LLRS);

  logic [MAX_BITS*LLR_W-1:0] llr_masked;
  logic [FILL_W-1:0] start;
  logic [TOTAL_W-1:0] total;
  logic [SLOTS*LLR_W-1:0] placed;
  logic [BEAT_W-1:0] merged;
  logic [BEAT_W-1:0] spill;
  logic complete;
  logic first_beat;

  logic [BEAT_W-1:0] part_r;
  logic [BEAT_W-1:0] part_nxt;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic first_pending_r;
  logic first_pending_nxt;
  logic defer_r;
  logic defer_nxt;
  beat_info_t info_r;
  logic out_valid_r;
  logic out_valid_nxt;
  beat_t out_beat_r;
  beat_t out_beat_nxt;

  // Place the tone
  for (genvar b = 0; b < MAX_BITS; b++) begin : g_mask
    assign llr_masked[LLR_W*b+:LLR_W] = (4'(unsigned'(b)) < i_n_bits) ? unsigned'(i_llr[b]) : '0;
  end

  assign start = i_first ? '0 : fill_r;
  assign total = start + TOTAL_W'(i_n_bits);
  assign placed = (SLOTS * LLR_W)'(llr_masked) << {start, 3'b000};
  assign merged = placed[BEAT_W-1:0] | (i_first ? '0 : part_r);
  assign spill = BEAT_W'(placed[SLOTS*LLR_W-1:BEAT_W]);
  assign complete = (total >= FULL);
  assign first_beat = i_first || first_pending_r;

  always_comb begin
    part_nxt = part_r;
    fill_nxt = fill_r;
    first_pending_nxt = first_pending_r;
    defer_nxt = 1'b0;
    out_valid_nxt = 1'b0;
    out_beat_nxt = out_beat_r;

    // Short last beat held back from the cycle before
    if (defer_r) begin
      out_valid_nxt = 1'b1;
      out_beat_nxt.info = info_r;
      out_beat_nxt.first_beat = 1'b0;
      out_beat_nxt.last_beat = 1'b1;
      out_beat_nxt.count = fill_r;
      out_beat_nxt.data = part_r;
      part_nxt = '0;
      fill_nxt = '0;
    end

    if (i_valid) begin
      if (complete) begin
        out_valid_nxt = 1'b1;
        out_beat_nxt.info = i_info;
        out_beat_nxt.first_beat = first_beat;
        out_beat_nxt.data = merged;
        out_beat_nxt.count = COUNT_W'(BEAT_LLRS);
        out_beat_nxt.last_beat = i_last && (total == FULL);
        part_nxt = spill;
        fill_nxt = total - FULL;
        first_pending_nxt = 1'b0;
        defer_nxt = i_last && (total != FULL);
      end else if (i_last) begin
        out_valid_nxt = 1'b1;
        out_beat_nxt.info = i_info;
        out_beat_nxt.first_beat = first_beat;
        out_beat_nxt.data = merged;
        out_beat_nxt.count = total;
        out_beat_nxt.last_beat = 1'b1;
        part_nxt = '0;
        fill_nxt = '0;
        first_pending_nxt = 1'b0;
      end else begin
        part_nxt = merged;
        fill_nxt = total;
        first_pending_nxt = first_beat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      first_pending_r <= 1'b0;
      defer_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      fill_r <= fill_nxt;
      first_pending_r <= first_pending_nxt;
      defer_r <= defer_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  // Slots past the fill level stay zero, so partial beats need no masking.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= '0;
    end else begin
      part_r <= part_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      info_r <= i_info;
    end
    out_beat_r <= out_beat_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

  // Assertions
`ifndef SYNTHESIS
  a_tone_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_n_bits != '0) && (i_n_bits <= 4'(MAX_BITS)))
  else $error("ane_llr_packer: tone width out of range");

  a_first_after_defer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (defer_r && i_valid) |-> i_first)
  else $error("ane_llr_packer: tone of the same symbol after its last tone");

  a_one_beat_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_r |-> !(i_valid && (complete || i_last)))
  else $error("ane_llr_packer: two beats in one cycle");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_beat.count != '0) && (o_beat.count <= COUNT_W'(BEAT_LLRS)))
  else $error("ane_llr_packer: beat count out of range");

  // The merge ORs new bits into the partial beat, so its empty slots must be zero
  logic [BEAT_W-1:0] empty_slots;

  assign empty_slots = {BEAT_W{1'b1}} << (int'(fill_r) * LLR_W);

  a_empty_slots_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (part_r & empty_slots) == '0)
  else $error("ane_llr_packer: partial beat holds bits past its fill level");

  // Soft bits in and out per symbol: a symbol's last beat closes it with every bit
  logic [15:0] sva_in_bits_r;
  logic [15:0] sva_end_bits_r;
  logic [15:0] sva_out_bits_r;
  logic sva_out_open_r;
  logic [15:0] sva_out_base;

  assign sva_out_base = o_beat.first_beat ? '0 : sva_out_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_in_bits_r  <= '0;
      sva_out_bits_r <= '0;
      sva_out_open_r <= 1'b0;
    end else begin
      if (i_valid) begin
        sva_in_bits_r <= (i_first ? '0 : sva_in_bits_r) + 16'(i_n_bits);
      end
      if (i_valid && i_last) begin
        sva_end_bits_r <= (i_first ? '0 : sva_in_bits_r) + 16'(i_n_bits);
      end
      if (o_valid) begin
        sva_out_bits_r <= sva_out_base + 16'(o_beat.count);
        sva_out_open_r <= !o_beat.last_beat;
      end
      if (i_valid && i_first && !defer_r) begin
        sva_out_open_r <= 1'b0;
      end
    end
  end

  a_beat_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !o_beat.first_beat) |-> sva_out_open_r)
  else $error("ane_llr_packer: beat continues a symbol that is not open");

  a_full_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !o_beat.last_beat) |-> (o_beat.count == COUNT_W'(BEAT_LLRS)))
  else $error("ane_llr_packer: short beat before the end of a symbol");

  a_no_bit_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && o_beat.last_beat) |-> (sva_out_base + 16'(o_beat.count) == sva_end_bits_r))
  else $error("ane_llr_packer: symbol closed with soft bits lost or repeated");
`endif

endmodule
