// Reference taps of the LTF correlators. At each detection we turn the stored
// phases of the first 64 LTF samples by the coarse CFO, phi_j = theta_j + j cfo,
// and keep the quadrant of each result as the signs of its I and Q parts. The
// correlators then stay adders only and lose nothing to the CFO over 64 taps.
// Near the CFO wrap the coarse value can be 16 tones off, which would cancel a
// turned reference, so there we keep the unturned first N/32 samples.
module ane_ltf_ref
  import ane_pkg::*;
#(
    parameter int unsigned TAPS = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  bw_e              i_bw,
    input  logic             i_load,
    input  logic [NCO_W-1:0] i_cfo,
    output logic [ TAPS-1:0] o_neg_re,
    output logic [ TAPS-1:0] o_neg_im,
    output logic [ TAPS-1:0] o_tap_en,
    output logic             o_busy
);

  localparam int unsigned PHASE_W = 8;
  localparam int unsigned TURN_W = 12;
  localparam int unsigned MULTIPLES = 8;
  localparam int unsigned LOAD_LAT = 3;
  localparam int unsigned SAFE_TONES = 7;

  typedef logic [TURN_W-1:0] turn_t;

  // Stored phases
  logic [TAPS-1:0][PHASE_W-1:0] theta;

  ane_ltf_ref_rom #(
      .TAPS   (TAPS),
      .PHASE_W(PHASE_W)
  ) u_rom (
      .i_bw   (i_bw),
      .o_phase(theta)
  );

  // Load pipe
  logic [LOAD_LAT-1:0] load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      load_r <= {load_r[LOAD_LAT-2:0], i_load};
    end
  end

  assign o_busy = |load_r;

  // Step per sample in 2^-12 turn, zero near the wrap
  logic [3:0] log2_n;
  logic signed [TURN_W-1:0] step;
  logic signed [TURN_W-1:0] safe_limit;
  logic turned;
  turn_t step_r;
  logic turned_r;

  assign log2_n = fft_log2(i_bw);
  assign step = signed'(i_cfo[NCO_W-1-:TURN_W]);
  assign safe_limit = signed'(TURN_W'(SAFE_TONES) << (4'(TURN_W) - log2_n));
  assign turned = step >= -safe_limit && step <= safe_limit;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      step_r   <= turned ? unsigned'(step) : '0;
      turned_r <= turned;
    end
  end

  // Multiples 0 to 7 of the step
  turn_t multiple_r[MULTIPLES];
  logic turned_dly_r;

  always_ff @(posedge i_clk) begin
    if (load_r[0]) begin
      multiple_r[0] <= '0;
      multiple_r[1] <= step_r;
      multiple_r[2] <= step_r << 1;
      multiple_r[3] <= (step_r << 1) + step_r;
      multiple_r[4] <= step_r << 2;
      multiple_r[5] <= (step_r << 2) + step_r;
      multiple_r[6] <= (step_r << 2) + (step_r << 1);
      multiple_r[7] <= (step_r << 3) - step_r;
      turned_dly_r  <= turned_r;
    end
  end

  // Quadrant of each turned sample. Tap k holds the sample k steps back, so
  // it takes reference sample TAPS-1-k.
  logic [TAPS-1:0] quad_re;
  logic [TAPS-1:0] quad_im;
  logic [TAPS-1:0] short_en;

  always_comb begin
    for (int unsigned j = 0; j < TAPS; j++) begin
      turn_t phi;
      phi = (turn_t'(theta[j]) << (TURN_W - PHASE_W)) + (multiple_r[j/MULTIPLES] << 3)
          + multiple_r[j%MULTIPLES];
      quad_re[TAPS-1-j] = phi[TURN_W-1] ^ phi[TURN_W-2];
      quad_im[TAPS-1-j] = phi[TURN_W-1];
    end
  end

  logic [$clog2(TAPS):0] short_len;

  assign short_len = ($clog2(TAPS) + 1)'(fft_size(i_bw) >> 5);
  assign short_en  = ~((TAPS'(1'b1) << (($clog2(TAPS) + 1)'(TAPS) - short_len)) - TAPS'(1'b1));

  // The taps stay off until the first detection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_neg_re <= '0;
      o_neg_im <= '0;
      o_tap_en <= '0;
    end else if (load_r[1]) begin
      o_neg_re <= quad_re;
      o_neg_im <= quad_im;
      o_tap_en <= turned_dly_r ? '1 : short_en;
    end
  end

  wire unused_bits;

  assign unused_bits = ^i_cfo[NCO_W-TURN_W-1:0];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (TAPS == MULTIPLES * MULTIPLES)
    else $error("ane_ltf_ref: the multiples cover 64 taps");
  end

  a_load_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy)
  else $error("ane_ltf_ref: load while the previous one is in flight");
`endif

endmodule
