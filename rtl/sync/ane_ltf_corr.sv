// Sliding correlation of one antenna against REFS sign-quantized LTF
// references, which share the tap line. Every tap adds or subtracts the I and
// Q parts of its sample, so there are no multipliers, and a five-stage adder
// tree per reference sums the taps. Near the CFO wrap a second tail of each
// tree turns each group of eight taps by its own quarter turns before summing,
// which gives the correlation of the other hypothesis. All sums are divided by
// 4 on the way out.
module ane_ltf_corr
  import ane_pkg::*;
#(
    parameter int unsigned TAPS   = 256,
    parameter int unsigned GROUPS = TAPS / 8,
    parameter int unsigned OUT_W  = 20,
    parameter int unsigned REFS   = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  cs12_t                         i_sample,
    input  logic  [  REFS-1:0][ TAPS-1:0] i_neg_re,
    input  logic  [  REFS-1:0][ TAPS-1:0] i_neg_im,
    input  logic                          i_alt_en,
    input  logic  [GROUPS-1:0][      1:0] i_alt_rot,
    output logic                          o_valid,
    output logic  [  REFS-1:0][OUT_W-1:0] o_corr_re,
    output logic  [  REFS-1:0][OUT_W-1:0] o_corr_im,
    output logic  [  REFS-1:0][OUT_W-1:0] o_alt_re,
    output logic  [  REFS-1:0][OUT_W-1:0] o_alt_im
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned PAIRS = TAPS / 2;
  localparam int unsigned BLOCKS = GROUPS / 4;
  localparam int unsigned HALVES = BLOCKS / 4;
  localparam int unsigned TERM_W = SAMPLE_W + 2;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned GROUP_W = PAIR_W + 2;
  localparam int unsigned BLOCK_W = GROUP_W + 2;
  localparam int unsigned HALF_W = BLOCK_W + 2;
  localparam int unsigned SUM_W = HALF_W + 1;
  localparam int unsigned OUT_SHIFT = 2;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Tap line, newest sample in tap 0
  cs12_t taps_r[TAPS];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      taps_r[0] <= i_sample;
      for (int unsigned k = 1; k < TAPS; k++) begin
        taps_r[k] <= taps_r[k-1];
      end
    end
  end

  // Window seen by the tree, including the incoming sample
  cs12_t window[TAPS];

  always_comb begin
    window[0] = i_sample;
    for (int unsigned k = 1; k < TAPS; k++) begin
      window[k] = taps_r[k-1];
    end
  end

  // Sample times the conjugate of the reference sign
  function automatic term_t signed_part(input logic signed [SAMPLE_W-1:0] value,
                                        input logic negate);
    return negate ? -term_t'(value) : term_t'(value);
  endfunction

  function automatic term_t term_re(input cs12_t sample, input logic neg_re, input logic neg_im);
    return signed_part(sample.re, neg_re) + signed_part(sample.im, neg_im);
  endfunction

  function automatic term_t term_im(input cs12_t sample, input logic neg_re, input logic neg_im);
    return signed_part(sample.im, neg_re) - signed_part(sample.re, neg_im);
  endfunction

  // One tree per reference
  for (genvar r = 0; r < REFS; r++) begin : g_ref
    // Tree stage 1: tap pairs
    logic signed [PAIR_W-1:0] pair_re_r[PAIRS];
    logic signed [PAIR_W-1:0] pair_im_r[PAIRS];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < PAIRS; j++) begin
        pair_re_r[j] <= PAIR_W'(term_re(
            window[2*j], i_neg_re[r][2*j], i_neg_im[r][2*j]
        )) + PAIR_W'(term_re(
            window[2*j+1], i_neg_re[r][2*j+1], i_neg_im[r][2*j+1]
        ));
        pair_im_r[j] <= PAIR_W'(term_im(
            window[2*j], i_neg_re[r][2*j], i_neg_im[r][2*j]
        )) + PAIR_W'(term_im(
            window[2*j+1], i_neg_re[r][2*j+1], i_neg_im[r][2*j+1]
        ));
      end
    end

    // Tree stage 2: groups of eight taps
    group_t group_re_r[GROUPS];
    group_t group_im_r[GROUPS];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < GROUPS; j++) begin
        group_re_r[j] <= GROUP_W'(pair_re_r[4*j]) + GROUP_W'(pair_re_r[4*j+1])
            + GROUP_W'(pair_re_r[4*j+2]) + GROUP_W'(pair_re_r[4*j+3]);
        group_im_r[j] <= GROUP_W'(pair_im_r[4*j]) + GROUP_W'(pair_im_r[4*j+1])
            + GROUP_W'(pair_im_r[4*j+2]) + GROUP_W'(pair_im_r[4*j+3]);
      end
    end

    // Tree stage 3: blocks of four groups
    logic signed [BLOCK_W-1:0] block_re_r[BLOCKS];
    logic signed [BLOCK_W-1:0] block_im_r[BLOCKS];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < BLOCKS; j++) begin
        block_re_r[j] <= BLOCK_W'(group_re_r[4*j]) + BLOCK_W'(group_re_r[4*j+1])
            + BLOCK_W'(group_re_r[4*j+2]) + BLOCK_W'(group_re_r[4*j+3]);
        block_im_r[j] <= BLOCK_W'(group_im_r[4*j]) + BLOCK_W'(group_im_r[4*j+1])
            + BLOCK_W'(group_im_r[4*j+2]) + BLOCK_W'(group_im_r[4*j+3]);
      end
    end

    // Tree stage 4: halves of four blocks
    logic signed [HALF_W-1:0] half_re_r[HALVES];
    logic signed [HALF_W-1:0] half_im_r[HALVES];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < HALVES; j++) begin
        half_re_r[j] <= HALF_W'(block_re_r[4*j]) + HALF_W'(block_re_r[4*j+1])
            + HALF_W'(block_re_r[4*j+2]) + HALF_W'(block_re_r[4*j+3]);
        half_im_r[j] <= HALF_W'(block_im_r[4*j]) + HALF_W'(block_im_r[4*j+1])
            + HALF_W'(block_im_r[4*j+2]) + HALF_W'(block_im_r[4*j+3]);
      end
    end

    // Tree stage 5: the last pair, divided by 4
    sum_t sum_re;
    sum_t sum_im;

    assign sum_re = SUM_W'(half_re_r[0]) + SUM_W'(half_re_r[1]);
    assign sum_im = SUM_W'(half_im_r[0]) + SUM_W'(half_im_r[1]);

    always_ff @(posedge i_clk) begin
      o_corr_re[r] <= OUT_W'(sum_re >>> OUT_SHIFT);
      o_corr_im[r] <= OUT_W'(sum_im >>> OUT_SHIFT);
    end

    // Other hypothesis, stage 3: groups turned by whole quarters. The tail is
    // held at zero while the hypothesis is off, so it does not toggle.
    function automatic group_t turn_re(input group_t re, input group_t im, input logic [1:0] rot);
      case (rot)
        2'd1: return -im;
        2'd2: return -re;
        2'd3: return im;
        default: return re;
      endcase
    endfunction

    function automatic group_t turn_im(input group_t re, input group_t im, input logic [1:0] rot);
      case (rot)
        2'd1: return re;
        2'd2: return -im;
        2'd3: return -re;
        default: return im;
      endcase
    endfunction

    logic signed [BLOCK_W-1:0] alt_block_re_r[BLOCKS];
    logic signed [BLOCK_W-1:0] alt_block_im_r[BLOCKS];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < BLOCKS; j++) begin
        if (!i_alt_en) begin
          alt_block_re_r[j] <= '0;
          alt_block_im_r[j] <= '0;
        end else begin
          alt_block_re_r[j] <= BLOCK_W'(turn_re(
              group_re_r[4*j], group_im_r[4*j], i_alt_rot[4*j]
          )) + BLOCK_W'(turn_re(
              group_re_r[4*j+1], group_im_r[4*j+1], i_alt_rot[4*j+1]
          )) + BLOCK_W'(turn_re(
              group_re_r[4*j+2], group_im_r[4*j+2], i_alt_rot[4*j+2]
          )) + BLOCK_W'(turn_re(
              group_re_r[4*j+3], group_im_r[4*j+3], i_alt_rot[4*j+3]
          ));
          alt_block_im_r[j] <= BLOCK_W'(turn_im(
              group_re_r[4*j], group_im_r[4*j], i_alt_rot[4*j]
          )) + BLOCK_W'(turn_im(
              group_re_r[4*j+1], group_im_r[4*j+1], i_alt_rot[4*j+1]
          )) + BLOCK_W'(turn_im(
              group_re_r[4*j+2], group_im_r[4*j+2], i_alt_rot[4*j+2]
          )) + BLOCK_W'(turn_im(
              group_re_r[4*j+3], group_im_r[4*j+3], i_alt_rot[4*j+3]
          ));
        end
      end
    end

    // Other hypothesis, stage 4
    logic signed [HALF_W-1:0] alt_half_re_r[HALVES];
    logic signed [HALF_W-1:0] alt_half_im_r[HALVES];

    always_ff @(posedge i_clk) begin
      for (int unsigned j = 0; j < HALVES; j++) begin
        if (!i_alt_en) begin
          alt_half_re_r[j] <= '0;
          alt_half_im_r[j] <= '0;
        end else begin
          alt_half_re_r[j] <= HALF_W'(alt_block_re_r[4*j]) + HALF_W'(alt_block_re_r[4*j+1])
              + HALF_W'(alt_block_re_r[4*j+2]) + HALF_W'(alt_block_re_r[4*j+3]);
          alt_half_im_r[j] <= HALF_W'(alt_block_im_r[4*j]) + HALF_W'(alt_block_im_r[4*j+1])
              + HALF_W'(alt_block_im_r[4*j+2]) + HALF_W'(alt_block_im_r[4*j+3]);
        end
      end
    end

    // Other hypothesis, stage 5
    sum_t alt_sum_re;
    sum_t alt_sum_im;

    assign alt_sum_re = SUM_W'(alt_half_re_r[0]) + SUM_W'(alt_half_re_r[1]);
    assign alt_sum_im = SUM_W'(alt_half_im_r[0]) + SUM_W'(alt_half_im_r[1]);

    always_ff @(posedge i_clk) begin
      if (!i_alt_en) begin
        o_alt_re[r] <= '0;
        o_alt_im[r] <= '0;
      end else begin
        o_alt_re[r] <= OUT_W'(alt_sum_re >>> OUT_SHIFT);
        o_alt_im[r] <= OUT_W'(alt_sum_im >>> OUT_SHIFT);
      end
    end
  end

  // Valid pipe, quiet until the tap line has filled once after reset
  logic [LATENCY-1:0] valid_r;
  logic [$clog2(TAPS):0] fill_r;
  logic full;

  assign full = fill_r[$clog2(TAPS)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      fill_r  <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid && full};
      if (i_valid && !full) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (TAPS == 256 && GROUPS == 32 && HALVES == 2 && OUT_W == SUM_W - OUT_SHIFT && REFS > 0)
    else $error("ane_ltf_corr: the tree is laid out for 256 taps");
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && full |-> ##LATENCY o_valid)
  else $error("ane_ltf_corr: valid lost in the tree");
`endif

endmodule
