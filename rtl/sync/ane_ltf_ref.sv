// Reference taps of the LTF correlators. At each detection we turn the stored
// phases of LTF samples 0 to 255, and of the second reference from sample N/8
// on, by the coarse CFO, phi_j = theta_j + j cfo, and keep the quadrant of each
// result as the signs of its I and Q parts. The correlators then stay adders
// only and lose nothing to the CFO over 256 taps.
// Near the CFO wrap the coarse value can be 16 tones off, so there we also
// enable the second hypothesis on the other side of the wrap and give each
// group of N/64 taps its quarter turn towards it.
module ane_ltf_ref
  import ane_pkg::*;
#(
    parameter int unsigned TAPS   = 256,
    parameter int unsigned GROUPS = TAPS / 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  bw_e                    i_bw,
    input  logic                   i_load,
    input  logic [ NCO_W-1:0]      i_cfo,
    output logic [  TAPS-1:0]      o_neg_re,
    output logic [  TAPS-1:0]      o_neg_im,
    output logic [  TAPS-1:0]      o_second_neg_re,
    output logic [  TAPS-1:0]      o_second_neg_im,
    output logic                   o_alt_en,
    output logic                   o_alt_up,
    output logic [GROUPS-1:0][1:0] o_alt_rot,
    output logic                   o_busy
);

  localparam int unsigned PHASE_W = 8;
  localparam int unsigned TURN_W = 14;
  localparam int unsigned MULTIPLES = 16;
  localparam int unsigned LOAD_LAT = 3;
  localparam int unsigned SAFE_TONES = 7;
  localparam int unsigned MULTIPLES_LOG2 = $clog2(MULTIPLES);
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned LOG2N_MIN = FFT_LOG2_MAX - 2;
  localparam int unsigned ROT_W = 2;

  typedef logic [TURN_W-1:0] turn_t;

  // Stored phases
  logic [TAPS-1:0][PHASE_W-1:0] theta;
  logic [TAPS-1:0][PHASE_W-1:0] second_theta;

  ane_ltf_ref_rom #(
      .TAPS   (TAPS),
      .PHASE_W(PHASE_W)
  ) u_rom (
      .i_bw          (i_bw),
      .o_phase       (theta),
      .o_second_phase(second_theta)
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

  // Step per sample in 2^-14 turn, and whether it lies near the wrap
  logic [LOG2_W-1:0] log2_n;
  logic signed [TURN_W-1:0] step;
  logic signed [TURN_W-1:0] safe_limit;
  logic near_wrap;
  turn_t step_r;
  logic near_wrap_r;

  assign log2_n = fft_log2(i_bw);
  assign step = signed'(i_cfo[NCO_W-1-:TURN_W]);
  assign safe_limit = signed'(TURN_W'(SAFE_TONES) << (LOG2_W'(TURN_W) - log2_n));
  assign near_wrap = step < -safe_limit || step > safe_limit;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      step_r <= unsigned'(step);
      near_wrap_r <= near_wrap;
    end
  end

  // Multiples 0 to 15 of the step, each a constant times the step, so shifts and adds
  turn_t multiple_r[MULTIPLES];
  logic near_wrap_dly_r;
  logic alt_up_dly_r;

  always_ff @(posedge i_clk) begin
    if (load_r[0]) begin
      for (int unsigned k = 0; k < MULTIPLES; k++) begin
        multiple_r[k] <= turn_t'(k) * step_r;
      end
      near_wrap_dly_r <= near_wrap_r;
      alt_up_dly_r <= step_r[TURN_W-1];
    end
  end

  // Quadrant of each turned sample. Tap k holds the sample k steps back, so
  // it takes reference sample TAPS-1-k. Both references turn by the tap index.
  logic [TAPS-1:0] quad_re;
  logic [TAPS-1:0] quad_im;
  logic [TAPS-1:0] second_quad_re;
  logic [TAPS-1:0] second_quad_im;

  always_comb begin
    for (int unsigned j = 0; j < TAPS; j++) begin
      turn_t spin;
      turn_t phi;
      turn_t second_phi;
      spin = (multiple_r[j/MULTIPLES] << MULTIPLES_LOG2) + multiple_r[j%MULTIPLES];
      phi = (turn_t'(theta[j]) << (TURN_W - PHASE_W)) + spin;
      second_phi = (turn_t'(second_theta[j]) << (TURN_W - PHASE_W)) + spin;
      quad_re[TAPS-1-j] = phi[TURN_W-1] ^ phi[TURN_W-2];
      quad_im[TAPS-1-j] = phi[TURN_W-1];
      second_quad_re[TAPS-1-j] = second_phi[TURN_W-1] ^ second_phi[TURN_W-2];
      second_quad_im[TAPS-1-j] = second_phi[TURN_W-1];
    end
  end

  // Quarter turns of the other hypothesis. Group g of N/64 reference samples
  // turns by g quarters, forwards when the other side of the wrap lies below
  // the coarse CFO. Reference block b of eight samples sits in tap block
  // GROUPS-1-b.
  logic [ROT_W-1:0] group_shift;
  logic [GROUPS-1:0][ROT_W-1:0] alt_rot;

  assign group_shift = ROT_W'(log2_n - LOG2_W'(LOG2N_MIN));

  always_comb begin
    for (int unsigned q = 0; q < GROUPS; q++) begin
      logic [ROT_W-1:0] group;
      group = ROT_W'(((GROUPS - 1 - q) >> group_shift));
      alt_rot[q] = alt_up_dly_r ? -group : group;
    end
  end

  // Plain signs and no second hypothesis until the first detection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_neg_re <= '0;
      o_neg_im <= '0;
      o_second_neg_re <= '0;
      o_second_neg_im <= '0;
      o_alt_en <= 1'b0;
    end else if (load_r[1]) begin
      o_neg_re <= quad_re;
      o_neg_im <= quad_im;
      o_second_neg_re <= second_quad_re;
      o_second_neg_im <= second_quad_im;
      o_alt_en <= near_wrap_dly_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_r[1]) begin
      o_alt_up  <= alt_up_dly_r;
      o_alt_rot <= alt_rot;
    end
  end

  wire unused_bits;

  assign unused_bits = ^i_cfo[NCO_W-TURN_W-1:0];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (TAPS == MULTIPLES * MULTIPLES && GROUPS == TAPS / 8)
    else $error("ane_ltf_ref: the multiples and groups cover 256 taps");
  end

  a_load_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !o_busy)
  else $error("ane_ltf_ref: load while the previous one is in flight");
`endif

endmodule
