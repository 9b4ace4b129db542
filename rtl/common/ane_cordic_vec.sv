// Vectoring CORDIC for the magnitude and angle of (x, y). The input is
// folded into the right half plane, then each stage does one micro-rotation
// that drives y to zero while the angle accumulates. The CORDIC gain is
// removed by a constant multiply in two registered halves, which the output
// stage adds up before rounding. Latency is ITER + 3 cycles, one input per
// cycle.
module ane_cordic_vec
  import ane_cordic_pkg::*;
#(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ITER = 14
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [IN_W-1:0] i_x,
    input  logic signed [IN_W-1:0] i_y,
    output logic                   o_valid,
    output logic        [  IN_W:0] o_mag,
    output logic signed [    15:0] o_angle
);

  localparam int unsigned LATENCY = ITER + 3;
  localparam int unsigned GUARD = $unsigned($clog2(ITER)) + 2;
  localparam int unsigned XY_W = IN_W + 2 + GUARD;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned Z_GUARD = 4;
  localparam int unsigned Z_W = ANGLE_W + Z_GUARD;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned PROD_W = XY_W + GAIN_W + 1;
  localparam int unsigned MAG_W = IN_W + 1;
  localparam int unsigned GAIN_LOW_W = GAIN_W / 2;
  localparam logic [GAIN_W-1:0] GAIN = GAIN_W'((64'(cordic_gain(
      ITER
  )) + (64'd1 << (31 - GAIN_W))) >> (32 - GAIN_W));
  localparam logic signed [Z_W-1:0] QUARTER = Z_W'(1) << (Z_W - 2);
  localparam logic [GAIN_LOW_W-1:0] GAIN_LOW = GAIN[GAIN_LOW_W-1:0];
  localparam logic [GAIN_W-GAIN_LOW_W-1:0] GAIN_HIGH = GAIN[GAIN_W-1:GAIN_LOW_W];
  localparam logic signed [PROD_W-1:0] MAG_ROUND = PROD_W'(1) << (GAIN_W + GUARD - 1);

  function automatic logic signed [Z_W-1:0] atan_step(input int unsigned i);
    return signed'(Z_W'((64'(cordic_atan(i)) + (64'd1 << (31 - Z_W))) >> (32 - Z_W)));
  endfunction

  logic                      valid_r       [LATENCY];
  logic signed [   XY_W-1:0] x_r           [ ITER+1];
  logic signed [   XY_W-1:0] y_r           [ ITER+1];
  logic signed [    Z_W-1:0] z_r           [ ITER+1];
  logic signed [   XY_W-1:0] x_in;
  logic signed [   XY_W-1:0] y_in;
  logic signed [ PROD_W-1:0] mag_low_r;
  logic signed [ PROD_W-1:0] mag_high_r;
  logic        [  MAG_W-1:0] mag_rounded;
  logic signed [    Z_W-1:0] angle_r;
  logic signed [ANGLE_W-1:0] angle_rounded;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < LATENCY; i++) begin
        valid_r[i] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int unsigned i = 1; i < LATENCY; i++) begin
        valid_r[i] <= valid_r[i-1];
      end
    end
  end

  // Fold into the right half plane
  assign x_in = XY_W'(i_x) <<< GUARD;
  assign y_in = XY_W'(i_y) <<< GUARD;

  always_ff @(posedge i_clk) begin
    if (!i_x[IN_W-1]) begin
      x_r[0] <= x_in;
      y_r[0] <= y_in;
      z_r[0] <= '0;
    end else if (!i_y[IN_W-1]) begin
      x_r[0] <= y_in;
      y_r[0] <= -x_in;
      z_r[0] <= QUARTER;
    end else begin
      x_r[0] <= -y_in;
      y_r[0] <= x_in;
      z_r[0] <= -QUARTER;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (!y_r[i][XY_W-1]) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + atan_step(i);
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - atan_step(i);
      end
    end
  end

  // Gain partial products, the rounding constant riding on the low half
  always_ff @(posedge i_clk) begin
    mag_low_r <= PROD_W'(x_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_LOW})) + MAG_ROUND;
    mag_high_r <= PROD_W'(x_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_HIGH}));
    angle_r <= z_r[ITER];
  end

  // Round; the magnitude stays below 2^IN_W, so it needs no saturation
  assign mag_rounded = MAG_W'(unsigned'(((mag_high_r <<< GAIN_LOW_W) + mag_low_r)
      >>> (GAIN_W + GUARD)));
  assign angle_rounded = ANGLE_W'((angle_r + (Z_W'(1) <<< (Z_GUARD - 1))) >>> Z_GUARD);

  always_ff @(posedge i_clk) begin
    o_mag   <= mag_rounded;
    o_angle <= angle_rounded;
  end

  assign o_valid = valid_r[LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (ITER >= 2 && ITER <= CORDIC_ITER_MAX)
    else $error("ane_cordic_vec: ITER %0d out of range", ITER);
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> ##LATENCY o_valid)
  else $error("ane_cordic_vec: valid lost in the pipeline");

  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LATENCY-2] |-> !mag_high_r[PROD_W-1])
  else $error("ane_cordic_vec: x turned negative");
`endif

endmodule
