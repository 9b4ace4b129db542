// LTF sign generator that follows an ascending tone stream
module ane_chest_lseq
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic signed [TONE_W-1:0] i_tone,
    input  logic        [      10:0] i_k_max,
    output logic                     o_occ,
    output logic                     o_neg,
    output logic                     o_occ_next,
    output logic                     o_neg_next
);
  localparam int unsigned LFSR_W = 9;
  localparam int unsigned TAP_HIGH = 8;
  localparam int unsigned TAP_LOW = 4;

  logic [LFSR_W-1:0] lfsr_r;
  logic [LFSR_W-1:0] lfsr_nxt;
  logic [LFSR_W-1:0] lfsr_cur;
  logic [LFSR_W-1:0] lfsr_after;
  logic              bit_now;

  // Sign of this tone and of the next one
  assign lfsr_cur = i_first ? '1 : lfsr_r;
  assign bit_now = lfsr_cur[TAP_HIGH] ^ lfsr_cur[TAP_LOW];
  assign o_occ = is_occupied(i_tone, i_k_max);
  assign o_neg = bit_now;
  assign lfsr_after = o_occ ? {lfsr_cur[LFSR_W-2:0], bit_now} : lfsr_cur;
  assign o_occ_next = is_occupied(i_tone + TONE_W'(1), i_k_max);
  assign o_neg_next = lfsr_after[TAP_HIGH] ^ lfsr_after[TAP_LOW];

  always_comb begin
    lfsr_nxt = lfsr_r;
    if (i_valid) begin
      lfsr_nxt = lfsr_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= '1;
    end else begin
      lfsr_r <= lfsr_nxt;
    end
  end

  // The register never holds all zeros, the lock-up state of this LFSR
  a_lfsr_alive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r != '0);

endmodule
