// Derotator for a pair of adjacent tones on four antennas. Tone k is turned
// by -(base + slope * k), both in 2^-32 turns, and the angle is rounded to
// 16 bits for the rotating CORDICs. The pair's upper tone is one slope
// further on, so one tone product serves both lanes.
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
    input  logic signed [     W-1:0] i_re   [N_LANES][N_ANT],
    input  logic signed [     W-1:0] i_im   [N_LANES][N_ANT],
    input  logic signed [      31:0] i_base,
    input  logic signed [      31:0] i_slope,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_last,
    output logic signed [TONE_W-1:0] o_tone,
    output logic signed [     W-1:0] o_re   [N_LANES][N_ANT],
    output logic signed [     W-1:0] o_im   [N_LANES][N_ANT]
);
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned HALF_W = PHASE_W / 2;
  localparam int unsigned LOW_PROD_W = HALF_W + 1 + TONE_W;
  localparam int unsigned ANGLE_STAGES = 5;
  localparam int unsigned CORDIC_LATENCY = ROT_ITER + 3;
  localparam int unsigned SIDE_W = 2 + TONE_W;
  localparam int unsigned DATA_W = N_LANES * N_ANT * 2 * W;

  // Tone phase and angle
  logic        [ANGLE_STAGES-1:0] valid_r;
  logic signed [      TONE_W-1:0] tone_low_r;
  logic signed [      TONE_W-1:0] tone_high_r;
  logic signed [     PHASE_W-1:0] slope_r;
  logic signed [     PHASE_W-1:0] base_r;
  logic signed [  LOW_PROD_W-1:0] low_prod_r;
  logic        [      HALF_W-1:0] high_prod_r;
  logic signed [     PHASE_W-1:0] base_rr;
  logic signed [     PHASE_W-1:0] base_next_rr;
  logic signed [     PHASE_W-1:0] tone_phase_r;
  logic signed [     PHASE_W-1:0] base_rrr;
  logic signed [     PHASE_W-1:0] base_next_rrr;
  // The low half of each phase is rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [     PHASE_W-1:0] phase_r       [N_LANES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     ANGLE_W-1:0] angle_r       [N_LANES];

  // Data and side band
  logic        [      DATA_W-1:0] data_in;
  logic        [      DATA_W-1:0] data_out;
  logic signed [           W-1:0] re_d          [N_LANES] [N_ANT];
  logic signed [           W-1:0] im_d          [N_LANES] [N_ANT];
  logic        [      SIDE_W-1:0] side_out;
  logic        [       N_ANT-1:0] rot_valid     [N_LANES];

  // Stage 1: the tone is registered once per partial product, because as a
  // single register it drove the whole multiplier and missed the clock
  always_ff @(posedge i_clk) begin
    tone_low_r <= i_tone;
    tone_high_r <= i_tone;
    slope_r <= i_slope;
    base_r <= i_base;
  end

  // Stage 2: partial products of the low and high halves of the slope
  always_ff @(posedge i_clk) begin
    low_prod_r <= LOW_PROD_W'(signed'({1'b0, slope_r[HALF_W-1:0]})) * LOW_PROD_W'(tone_low_r);
    high_prod_r <= HALF_W'(slope_r[PHASE_W-1:HALF_W] * HALF_W'(tone_high_r));
    base_rr <= base_r;
    base_next_rr <= base_r + slope_r;
  end

  // Stage 3: slope times tone, modulo one turn
  always_ff @(posedge i_clk) begin
    tone_phase_r <= PHASE_W'(low_prod_r) + {high_prod_r, HALF_W'(0)};
    base_rrr <= base_rr;
    base_next_rrr <= base_next_rr;
  end

  // Stage 4: phases of both tones
  always_ff @(posedge i_clk) begin
    phase_r[0] <= base_rrr + tone_phase_r;
    phase_r[1] <= base_next_rrr + tone_phase_r;
  end

  // Stage 5: negated angles, rounded to 16 bits
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      angle_r[l] <= -signed'(phase_r[l][PHASE_W-1-:ANGLE_W] +
                             ANGLE_W'(phase_r[l][PHASE_W-ANGLE_W-1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ANGLE_STAGES-2:0], i_valid};
    end
  end

  // Samples wait for their angles
  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        data_in[((l*N_ANT+a)*2+1)*W+:W] = i_re[l][a];
        data_in[((l*N_ANT+a)*2)*W+:W]   = i_im[l][a];
      end
    end
  end

  ane_delay #(
      .WIDTH(DATA_W),
      .DELAY(ANGLE_STAGES)
  ) u_data_delay (
      .i_clk(i_clk),
      .i_d  (data_in),
      .o_q  (data_out)
  );

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        re_d[l][a] = signed'(data_out[((l*N_ANT+a)*2+1)*W+:W]);
        im_d[l][a] = signed'(data_out[((l*N_ANT+a)*2)*W+:W]);
      end
    end
  end

  // Rotation
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    for (genvar a = 0; a < N_ANT; a++) begin : g_ant
      ane_cordic_rot #(
          .W   (W),
          .ITER(ROT_ITER)
      ) u_rot (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid_r[ANGLE_STAGES-1]),
          .i_x    (re_d[l][a]),
          .i_y    (im_d[l][a]),
          .i_angle(angle_r[l]),
          .o_valid(rot_valid[l][a]),
          .o_x    (o_re[l][a]),
          .o_y    (o_im[l][a])
      );
    end
  end

  ane_delay #(
      .WIDTH(SIDE_W),
      .DELAY(ANGLE_STAGES + CORDIC_LATENCY)
  ) u_side_delay (
      .i_clk(i_clk),
      .i_d  ({i_first, i_last, i_tone}),
      .o_q  (side_out)
  );

  assign o_valid = rot_valid[0][0];
  assign o_first = side_out[SIDE_W-1];
  assign o_last  = side_out[SIDE_W-2];
  assign o_tone  = signed'(side_out[TONE_W-1:0]);

  // Assertions
`ifndef SYNTHESIS
  a_latency_matches_package :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid |-> ##(DEROT_LATENCY) o_valid)
  else $error("ane_chest_derot: latency differs from DEROT_LATENCY");

  a_rotators_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rot_valid[0] == {N_ANT{o_valid}} && rot_valid[1] == {N_ANT{o_valid}})
  else $error("ane_chest_derot: rotators out of step");
`endif

endmodule
