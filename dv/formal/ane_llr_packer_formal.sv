// Formal harness of one soft-bit packer. Every soft bit carries its own
// position in the symbol (mod 256), so order, loss and duplication all show
// up as a wrong value in some slot of some beat.
module ane_llr_packer_formal
  import ane_pkg::*;
  import ane_framer_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input logic       i_first,
    input logic       i_last,
    input logic [3:0] i_n_bits,
    input llr_tone_t  i_llr,
    input beat_info_t i_info
);

  localparam int unsigned TOTAL_W = 13;
  localparam int unsigned ID_W = 2;
  localparam logic [5:0] FILL_MAX = 6'(BEAT_LLRS);

  logic o_valid;
  beat_t o_beat;

  ane_llr_packer u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_first (i_first),
      .i_last  (i_last),
      .i_n_bits(i_n_bits),
      .i_llr   (i_llr),
      .i_info  (i_info),
      .o_valid (o_valid),
      .o_beat  (o_beat)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    assume (i_rst_n == started_r);
  end

  //--------------------------------------------------------------------------
  // Tones: symbols of at least two tones, 1 to 12 soft bits each. A symbol
  // may be cut short by the next first tone, as for a dead PPDU.
  //--------------------------------------------------------------------------
  logic in_open_r;
  logic [ID_W-1:0] in_id_r;
  logic [TOTAL_W-1:0] in_total_r;
  logic [TOTAL_W-1:0] in_base;
  logic [ID_W-1:0] in_id;
  logic [TOTAL_W-1:0] ended_total_r;
  logic [ID_W-1:0] ended_id_r;
  logic ended_r;
  logic [1:0] ended_age_r;

  assign in_base = i_first ? '0 : in_total_r;
  assign in_id = i_first ? in_id_r + 1'b1 : in_id_r;

  always_comb begin
    if (i_rst_n && i_valid) begin
      assume (i_n_bits >= 4'd1 && i_n_bits <= 4'(MAX_BITS));
      assume (i_first || in_open_r);
      assume (!(i_first && i_last));
      assume (i_info.dsym[ID_W-1:0] == in_id);
      for (int b = 0; b < MAX_BITS; b++) begin
        if (4'(b) < i_n_bits) begin
          assume (i_llr[b] == LLR_W'(in_base + TOTAL_W'(b)));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r <= 1'b0;
      in_id_r <= '0;
      in_total_r <= '0;
      ended_r <= 1'b0;
    end else begin
      if (i_valid) begin
        in_open_r <= !i_last;
        in_id_r <= in_id;
        in_total_r <= in_base + TOTAL_W'(i_n_bits);
      end
      if (i_valid && i_last) begin
        ended_r <= 1'b1;
        ended_total_r <= in_base + TOTAL_W'(i_n_bits);
        ended_id_r <= in_id;
        ended_age_r <= '0;
      end else if (o_valid && o_beat.last_beat) begin
        ended_r <= 1'b0;
      end else if (ended_r && ended_age_r != 2'd3) begin
        ended_age_r <= ended_age_r + 1'b1;
      end
    end
  end

  // Symbol lengths stay below the counter range
  always_comb begin
    assume (in_total_r < TOTAL_W'(6000));
  end

  //--------------------------------------------------------------------------
  // Beats
  //--------------------------------------------------------------------------
  logic out_open_r;
  logic [ID_W-1:0] out_id_r;
  logic [TOTAL_W-1:0] out_total_r;
  logic [TOTAL_W-1:0] out_base;
  logic [ID_W-1:0] out_id;

  assign out_id = o_beat.info.dsym[ID_W-1:0];
  assign out_base = o_beat.first_beat ? '0 : out_total_r;

  // A symbol cut short by a new first tone sends nothing after that cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
      out_total_r <= '0;
    end else begin
      if (o_valid) begin
        out_open_r <= !o_beat.last_beat;
        out_id_r <= out_id;
        out_total_r <= out_base + TOTAL_W'(o_beat.count);
      end
      if (i_valid && i_first && in_open_r) begin
        out_open_r <= 1'b0;
      end
    end
  end

  // Soft bits of the open input symbol already in beats
  logic [TOTAL_W-1:0] committed;
  logic [TOTAL_W-1:0] ended_committed;

  assign committed = (o_valid && out_id == in_id_r) ? out_base + TOTAL_W'(o_beat.count)
      : (out_open_r && out_id_r == in_id_r) ? out_total_r : '0;
  assign ended_committed = (o_valid && out_id == ended_id_r) ? out_base + TOTAL_W'(o_beat.count)
      : (out_open_r && out_id_r == ended_id_r) ? out_total_r : '0;

  // Packer state against the soft bits taken, which makes the proof inductive
  always_comb begin
    if (i_rst_n && started_r) begin
      assert (u_dut.fill_r < FILL_MAX);
      if (in_open_r) begin
        assert (!u_dut.defer_r);
        assert (TOTAL_W'(u_dut.fill_r) == in_total_r - committed);
        assert (u_dut.first_pending_r == (committed == '0));
        for (int j = 0; j < BEAT_LLRS; j++) begin
          if (j < int'(u_dut.fill_r)) begin
            assert (u_dut.part_r[LLR_W*j+:LLR_W] == LLR_W'(committed + TOTAL_W'(j)));
          end else begin
            assert (u_dut.part_r[LLR_W*j+:LLR_W] == '0);
          end
        end
      end else if (u_dut.defer_r) begin
        assert (ended_r && !u_dut.first_pending_r);
        assert (u_dut.info_r.dsym[ID_W-1:0] == ended_id_r);
        assert (TOTAL_W'(u_dut.fill_r) == ended_total_r - ended_committed);
        assert (u_dut.fill_r != '0);
        for (int j = 0; j < BEAT_LLRS; j++) begin
          if (j < int'(u_dut.fill_r)) begin
            assert (u_dut.part_r[LLR_W*j+:LLR_W] == LLR_W'(ended_committed + TOTAL_W'(j)));
          end else begin
            assert (u_dut.part_r[LLR_W*j+:LLR_W] == '0);
          end
        end
      end else begin
        assert (u_dut.fill_r == '0 && u_dut.part_r == '0 && !u_dut.first_pending_r);
      end
      if (ended_r && !u_dut.defer_r) begin
        assert (o_valid && o_beat.last_beat && out_id == ended_id_r);
      end
      assert (!(ended_r && in_open_r && in_id_r == ended_id_r));
      if (out_open_r) begin
        assert ((in_open_r && out_id_r == in_id_r) || (ended_r && out_id_r == ended_id_r));
      end
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      if (o_valid) begin
        assert (o_beat.count >= 1 && o_beat.count <= COUNT_W'(BEAT_LLRS));
        assert (o_beat.last_beat || o_beat.count == COUNT_W'(BEAT_LLRS));
        if (!o_beat.first_beat) begin
          assert (out_open_r && out_id == out_id_r);
        end
        // Beats come from tones already taken, in order, each slot once
        assert (out_base + TOTAL_W'(o_beat.count) <= ((ended_r && ended_id_r == out_id)
            ? ended_total_r : in_total_r));
        assert (out_id == in_id_r || (ended_r && out_id == ended_id_r));
        for (int j = 0; j < BEAT_LLRS; j++) begin
          if (COUNT_W'(j) < o_beat.count) begin
            assert (o_beat.data[LLR_W*j+:LLR_W] == LLR_W'(out_base + TOTAL_W'(j)));
          end else begin
            assert (o_beat.data[LLR_W*j+:LLR_W] == '0);
          end
        end
        // The last beat closes a symbol that ended, with every soft bit out
        if (o_beat.last_beat) begin
          assert (ended_r && out_id == ended_id_r);
          assert (out_base + TOTAL_W'(o_beat.count) == ended_total_r);
        end
      end
      // A symbol that ended gets its last beat within two cycles
      assert (!(ended_r && ended_age_r >= 2'd2));
    end
  end

endmodule
