// Per-tone derotator for four antennas. Each tone k is turned by
// -(base + slope * k), both in 2^-32 turns, and the angle is rounded to 16
// bits for the rotating CORDICs.
module ane_chest_derot
  import ane_pkg::*;
  import ane_chest_pkg::*;
#(
    parameter int unsigned W = 17
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic                     i_last,
    input  logic signed [TONE_W-1:0] i_tone,
    input  logic signed [     W-1:0] i_re   [N_ANT],
    input  logic signed [     W-1:0] i_im   [N_ANT],
    input  logic signed [      31:0] i_base,
    input  logic signed [      31:0] i_slope,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_last,
    output logic signed [TONE_W-1:0] o_tone,
    output logic signed [     W-1:0] o_re   [N_ANT],
    output logic signed [     W-1:0] o_im   [N_ANT]
);
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned CORDIC_LATENCY = ROT_ITER + 3;
  localparam int unsigned SIDE_W = 2 + TONE_W;

  logic                      valid_r;
  logic                      angle_valid_r;
  logic signed [PHASE_W-1:0] base_r;
  logic signed [PHASE_W-1:0] tone_phase_r;
  // The low half is rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PHASE_W-1:0] phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ANGLE_W-1:0] angle_r;
  logic signed [      W-1:0] re_r          [N_ANT];
  logic signed [      W-1:0] im_r          [N_ANT];
  logic signed [      W-1:0] re_rr         [N_ANT];
  logic signed [      W-1:0] im_rr         [N_ANT];
  logic        [ SIDE_W-1:0] side_r;
  logic        [ SIDE_W-1:0] side_rr;
  logic        [ SIDE_W-1:0] side_out;
  logic        [  N_ANT-1:0] rot_valid;

  // Tone phase
  always_ff @(posedge i_clk) begin
    base_r <= i_base;
    tone_phase_r <= i_slope * PHASE_W'(i_tone);
    side_r <= {i_first, i_last, i_tone};
    re_r <= i_re;
    im_r <= i_im;
  end

  // Negated angle, rounded to 16 bits
  assign phase = base_r + tone_phase_r;

  always_ff @(posedge i_clk) begin
    angle_r <= -signed'(phase[PHASE_W-1-:ANGLE_W] + ANGLE_W'(phase[PHASE_W-ANGLE_W-1]));
    side_rr <= side_r;
    re_rr   <= re_r;
    im_rr   <= im_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      angle_valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      angle_valid_r <= valid_r;
    end
  end

  // Rotation
  for (genvar a = 0; a < N_ANT; a++) begin : g_ant
    ane_cordic_rot #(
        .W   (W),
        .ITER(ROT_ITER)
    ) u_rot (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(angle_valid_r),
        .i_x    (re_rr[a]),
        .i_y    (im_rr[a]),
        .i_angle(angle_r),
        .o_valid(rot_valid[a]),
        .o_x    (o_re[a]),
        .o_y    (o_im[a])
    );
  end

  ane_delay #(
      .WIDTH(SIDE_W),
      .DELAY(CORDIC_LATENCY)
  ) u_side_delay (
      .i_clk(i_clk),
      .i_d  (side_rr),
      .o_q  (side_out)
  );

  assign o_valid = rot_valid[0];
  assign o_first = side_out[SIDE_W-1];
  assign o_last  = side_out[SIDE_W-2];
  assign o_tone  = signed'(side_out[TONE_W-1:0]);

  a_rotators_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid == {N_ANT{rot_valid[0]}});

endmodule
