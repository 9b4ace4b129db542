// Three-tone smoother (1/4, 1/2, 1/4) over N_CH channels for tone pairs
module ane_chest_smooth
  import ane_pkg::*;
  import ane_chest_pkg::*;
#(
    parameter int unsigned N_CH  = 4,
    parameter int unsigned IN_W  = 18,
    parameter int unsigned FRAC  = 1,
    parameter int unsigned OUT_W = 16
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic                         i_first,
    input  logic                         i_last,
    input  logic signed [    TONE_W-1:0] i_tone,
    input  logic signed [      IN_W-1:0] i_re    [N_LANES][N_CH],
    input  logic signed [      IN_W-1:0] i_im    [N_LANES][N_CH],
    input  logic                         i_enable,
    input  logic        [TONE_MAX_W-1:0] i_k_max,
    output logic                         o_valid,
    output logic                         o_first,
    output logic                         o_last,
    output logic signed [    TONE_W-1:0] o_tone,
    output logic signed [     OUT_W-1:0] o_re    [N_LANES][N_CH],
    output logic signed [     OUT_W-1:0] o_im    [N_LANES][N_CH]
);
  localparam int unsigned SUM_W = IN_W + 2;
  localparam int unsigned SHIFT = FRAC + 2;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (SHIFT - 1);
  localparam logic signed [OUT_W-1:0] OUT_MAX = signed'({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam logic signed [OUT_W-1:0] OUT_MIN = signed'({1'b1, {(OUT_W - 1) {1'b0}}});

  function automatic logic signed [OUT_W-1:0] scale(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    shifted = (sum + ROUND) >>> SHIFT;
    if (shifted > SUM_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (shifted < SUM_W'(OUT_MIN)) begin
      return OUT_MIN;
    end
    return OUT_W'(shifted);
  endfunction

  logic                      hold_r;
  logic                      hold_nxt;
  logic                      flush_r;
  logic                      flush_nxt;
  logic                      emit;
  logic                      center_first_r;
  logic signed [ TONE_W-1:0] center_tone_r;
  logic signed [   IN_W-1:0] center_re_r    [N_LANES] [N_CH];
  logic signed [   IN_W-1:0] center_im_r    [N_LANES] [N_CH];
  logic signed [   IN_W-1:0] left_re_r      [   N_CH];
  logic signed [   IN_W-1:0] left_im_r      [   N_CH];
  logic        [N_LANES-1:0] use_neighbours;
  logic                      out_valid_r;
  logic                      out_first_r;
  logic                      out_last_r;
  logic signed [ TONE_W-1:0] out_tone_r;
  logic signed [  OUT_W-1:0] out_re_r       [N_LANES] [N_CH];
  logic signed [  OUT_W-1:0] out_im_r       [N_LANES] [N_CH];

  // Emit the held pair when the next one arrives, or at the flush one cycle
  // after a symbol's last pair. The lower tone's left neighbour is the upper
  // tone of the previous pair, so only the upper tone waits for the next pair.
  // Segment ends and a disabled smoother leave the tone alone.
  assign emit = flush_r || (i_valid && !i_first && hold_r);
  assign use_neighbours[0] = i_enable && !is_band_edge(center_tone_r, i_k_max);
  assign use_neighbours[1] = i_enable && !flush_r && !is_band_edge(
      center_tone_r + TONE_W'(1), i_k_max
  );

  always_comb begin
    hold_nxt  = hold_r;
    flush_nxt = 1'b0;
    if (i_valid) begin
      hold_nxt  = 1'b1;
      flush_nxt = i_last;
    end else if (flush_r) begin
      hold_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      flush_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      flush_r <= flush_nxt;
      out_valid_r <= emit;
    end
  end

  // Window
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      center_first_r <= i_first;
      center_tone_r <= i_tone;
      center_re_r <= i_re;
      center_im_r <= i_im;
      left_re_r <= center_re_r[1];
      left_im_r <= center_im_r[1];
    end
  end

  // Weighted sums
  always_ff @(posedge i_clk) begin
    out_first_r <= center_first_r;
    out_last_r  <= flush_r;
    out_tone_r  <= center_tone_r;
    for (int unsigned c = 0; c < N_CH; c++) begin
      if (use_neighbours[0]) begin
        out_re_r[0][c] <= scale(
            SUM_W'(left_re_r[c]) + (SUM_W'(center_re_r[0][c]) <<< 1) + SUM_W'(center_re_r[1][c])
        );
        out_im_r[0][c] <= scale(
            SUM_W'(left_im_r[c]) + (SUM_W'(center_im_r[0][c]) <<< 1) + SUM_W'(center_im_r[1][c])
        );
      end else begin
        out_re_r[0][c] <= scale(SUM_W'(center_re_r[0][c]) <<< 2);
        out_im_r[0][c] <= scale(SUM_W'(center_im_r[0][c]) <<< 2);
      end
      if (use_neighbours[1]) begin
        out_re_r[1][c] <= scale(
            SUM_W'(center_re_r[0][c]) + (SUM_W'(center_re_r[1][c]) <<< 1) + SUM_W'(i_re[0][c])
        );
        out_im_r[1][c] <= scale(
            SUM_W'(center_im_r[0][c]) + (SUM_W'(center_im_r[1][c]) <<< 1) + SUM_W'(i_im[0][c])
        );
      end else begin
        out_re_r[1][c] <= scale(SUM_W'(center_re_r[1][c]) <<< 2);
        out_im_r[1][c] <= scale(SUM_W'(center_im_r[1][c]) <<< 2);
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_last = out_last_r;
  assign o_tone = out_tone_r;
  assign o_re = out_re_r;
  assign o_im = out_im_r;

  // Assertions
`ifndef SYNTHESIS
  // A new symbol may not start in the flush cycle of the last one
  a_no_input_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !i_valid)
  else $error("ane_chest_smooth: input in the flush cycle");

  // Ascending pairs, so the upper tone's right neighbour is the next input
  a_pairs_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first && hold_r |-> i_tone > center_tone_r)
  else $error("ane_chest_smooth: pair at tone %0d after %0d", i_tone, center_tone_r);
`endif

endmodule
