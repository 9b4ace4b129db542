// Derotator in front of the FFT. A 32-bit phase accumulator loads the window's
// start phase on its first sample and adds the CFO on every later one. The
// rounded top 16 bits turn each antenna's sample back through a CORDIC, and
// samples leave scaled by 8, so a full-scale 12-bit input stays inside 16 bits
// at any angle.
module ane_nco
  import ane_pkg::*;
  import ane_fft_pkg::*;
#(
    parameter int unsigned ITER = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic                   i_load,
    input  logic       [NCO_W-1:0] i_phase0,
    input  logic       [NCO_W-1:0] i_step,
    input  ant12_t                 i_data,
    input  feed_side_t             i_side,
    output logic                   o_valid,
    output ant16_t                 o_data,
    output feed_side_t             o_side
);

  localparam int unsigned CORDIC_CYCLES = ITER + 3;
  localparam int unsigned INPUT_SHIFT = SIG_W - SAMPLE_W - 1;

  logic                      valid_r;
  logic        [  NCO_W-1:0] phase_r;
  logic        [  NCO_W-1:0] step_r;
  ant12_t                    data_r;
  feed_side_t                side_r;
  logic                      angle_valid_r;
  logic signed [ANGLE_W-1:0] angle_r;
  ant12_t                    angle_data_r;
  feed_side_t                angle_side_r;
  logic        [  N_ANT-1:0] lane_valid;
  ant16_t                    lane_data;
  feed_side_t                out_side;

  // Phase accumulator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      phase_r <= '0;
      step_r  <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        phase_r <= i_load ? i_phase0 : phase_r + step_r;
        step_r  <= i_load ? i_step : step_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= i_data;
      side_r <= i_side;
    end
  end

  // Rounded angle, negated to turn back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_valid_r <= 1'b0;
    end else begin
      angle_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    angle_r <= -signed'(phase_r[NCO_W-1-:ANGLE_W] + ANGLE_W'(phase_r[NCO_W-ANGLE_W-1]));
    angle_data_r <= data_r;
    angle_side_r <= side_r;
  end

  // Rotation per antenna
  for (genvar lane = 0; lane < N_ANT; lane++) begin : g_lane
    logic signed [SIG_W-1:0] x;
    logic signed [SIG_W-1:0] y;

    assign x = SIG_W'(angle_data_r[lane].re) <<< INPUT_SHIFT;
    assign y = SIG_W'(angle_data_r[lane].im) <<< INPUT_SHIFT;

    ane_cordic_rot #(
        .W   (SIG_W),
        .ITER(ITER)
    ) u_rot (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(angle_valid_r),
        .i_x    (x),
        .i_y    (y),
        .i_angle(angle_r),
        .o_valid(lane_valid[lane]),
        .o_x    (lane_data[lane].re),
        .o_y    (lane_data[lane].im)
    );
  end

  ane_delay #(
      .WIDTH($bits(feed_side_t)),
      .DELAY(CORDIC_CYCLES)
  ) u_side_delay (
      .i_clk(i_clk),
      .i_d  (angle_side_r),
      .o_q  (out_side)
  );

  // Dummy samples leave as exact zeros
  assign o_valid = lane_valid[0];
  assign o_data  = out_side.dummy ? ant16_t'('0) : lane_data;
  assign o_side  = out_side;

  // Assertions
`ifndef SYNTHESIS
  a_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_valid == '0) || (lane_valid == '1))
  else $error("ane_nco: CORDIC lanes out of step");
`endif

endmodule
