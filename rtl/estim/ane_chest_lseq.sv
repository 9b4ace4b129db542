// LTF sign generator that follows an ascending stream of tone pairs
module ane_chest_lseq
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic                         i_first,
    input  logic signed [    TONE_W-1:0] i_tone,
    input  logic        [TONE_MAX_W-1:0] i_k_max,
    output logic        [           2:0] o_occ,
    output logic        [           2:0] o_neg
);
  localparam int unsigned LFSR_W = 9;
  localparam int unsigned TAP_HIGH = 8;
  localparam int unsigned TAP_LOW = 4;

  logic [LFSR_W-1:0] lfsr_r;
  logic [LFSR_W-1:0] lfsr_nxt;
  logic [LFSR_W-1:0] lfsr_step[3];

  // Signs of the pair's two tones and of the tone after it. Only the pair
  // advances the register.
  assign lfsr_step[0] = i_first ? '1 : lfsr_r;

  for (genvar t = 0; t < 3; t++) begin : g_tone
    assign o_occ[t] = is_occupied(i_tone + TONE_W'(t), i_k_max);
    assign o_neg[t] = lfsr_step[t][TAP_HIGH] ^ lfsr_step[t][TAP_LOW];
  end

  for (genvar t = 0; t < 2; t++) begin : g_step
    assign lfsr_step[t+1] = o_occ[t] ? {lfsr_step[t][LFSR_W-2:0], o_neg[t]} : lfsr_step[t];
  end

  always_comb begin
    lfsr_nxt = lfsr_r;
    if (i_valid) begin
      lfsr_nxt = lfsr_step[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= '1;
    end else begin
      lfsr_r <= lfsr_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The register never holds all zeros, the lock-up state of this LFSR
  a_lfsr_alive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r != '0)
  else $error("ane_chest_lseq: LFSR locked at zero");
`endif

endmodule
