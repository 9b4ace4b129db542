// Rotating CORDIC, which turns (x, y) by an angle in units of 2^-16 turn. The
// vector is first turned by a quarter turn where the angle is past +-1/4, then
// each stage does one micro-rotation that drives the residual angle to zero.
// The CORDIC gain is removed by a constant multiply in two registered halves,
// which the output stage adds up before rounding. Latency is ITER + 3 cycles.
module ane_cordic_rot
  import ane_cordic_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned ITER = 14
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic signed [W-1:0] i_x,
    input  logic signed [W-1:0] i_y,
    input  logic signed [ 15:0] i_angle,
    output logic                o_valid,
    output logic signed [W-1:0] o_x,
    output logic signed [W-1:0] o_y
);

  localparam int unsigned LATENCY = ITER + 3;
  localparam int unsigned GUARD = $unsigned($clog2(ITER)) + 2;
  localparam int unsigned XY_W = W + 2 + GUARD;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned Z_GUARD = 4;
  localparam int unsigned Z_W = ANGLE_W + Z_GUARD;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned PROD_W = XY_W + GAIN_W + 1;
  localparam int unsigned GAIN_LOW_W = GAIN_W / 2;
  localparam logic [GAIN_W-1:0] GAIN = GAIN_W'((64'(cordic_gain(
      ITER
  )) + (64'd1 << (31 - GAIN_W))) >> (32 - GAIN_W));
  localparam logic signed [Z_W-1:0] QUARTER = Z_W'(1) << (Z_W - 2);
  localparam logic [GAIN_LOW_W-1:0] GAIN_LOW = GAIN[GAIN_LOW_W-1:0];
  localparam logic [GAIN_W-GAIN_LOW_W-1:0] GAIN_HIGH = GAIN[GAIN_W-1:GAIN_LOW_W];
  localparam logic signed [PROD_W-1:0] OUT_ROUND = PROD_W'(1) << (GAIN_W + GUARD - 1);
  localparam logic signed [W-1:0] OUT_MAX = signed'({1'b0, {(W - 1) {1'b1}}});
  localparam logic signed [W-1:0] OUT_MIN = signed'({1'b1, {(W - 1) {1'b0}}});

  function automatic logic signed [Z_W-1:0] atan_step(input int unsigned i);
    return signed'(Z_W'((64'(cordic_atan(i)) + (64'd1 << (31 - Z_W))) >> (32 - Z_W)));
  endfunction

  function automatic logic signed [W-1:0] saturate(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (value < PROD_W'(OUT_MIN)) begin
      return OUT_MIN;
    end else begin
      return W'(value);
    end
  endfunction

  logic                     valid_r   [LATENCY];
  logic signed [  XY_W-1:0] x_r       [ ITER+1];
  logic signed [  XY_W-1:0] y_r       [ ITER+1];
  logic signed [   Z_W-1:0] z_r       [ ITER+1];
  logic signed [  XY_W-1:0] x_in;
  logic signed [  XY_W-1:0] y_in;
  logic signed [   Z_W-1:0] z_in;
  logic signed [PROD_W-1:0] x_low_r;
  logic signed [PROD_W-1:0] y_low_r;
  logic signed [PROD_W-1:0] x_high_r;
  logic signed [PROD_W-1:0] y_high_r;
  logic signed [PROD_W-1:0] x_rounded;
  logic signed [PROD_W-1:0] y_rounded;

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

  // Quarter-turn fold
  assign x_in = XY_W'(i_x) <<< GUARD;
  assign y_in = XY_W'(i_y) <<< GUARD;
  assign z_in = Z_W'(i_angle) <<< Z_GUARD;

  always_ff @(posedge i_clk) begin
    case (i_angle[ANGLE_W-1-:QUADRANT_W])
      2'b01: begin
        x_r[0] <= -y_in;
        y_r[0] <= x_in;
        z_r[0] <= z_in - QUARTER;
      end
      2'b10: begin
        x_r[0] <= y_in;
        y_r[0] <= -x_in;
        z_r[0] <= z_in + QUARTER;
      end
      default: begin
        x_r[0] <= x_in;
        y_r[0] <= y_in;
        z_r[0] <= z_in;
      end
    endcase
  end

  // Micro-rotations
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (!z_r[i][Z_W-1]) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - atan_step(i);
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + atan_step(i);
      end
    end
  end

  // Gain partial products, the rounding constant riding on the low half
  always_ff @(posedge i_clk) begin
    x_low_r  <= PROD_W'(x_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_LOW})) + OUT_ROUND;
    y_low_r  <= PROD_W'(y_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_LOW})) + OUT_ROUND;
    x_high_r <= PROD_W'(x_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_HIGH}));
    y_high_r <= PROD_W'(y_r[ITER]) * PROD_W'(signed'({1'b0, GAIN_HIGH}));
  end

  // Round and saturate
  assign x_rounded = ((x_high_r <<< GAIN_LOW_W) + x_low_r) >>> (GAIN_W + GUARD);
  assign y_rounded = ((y_high_r <<< GAIN_LOW_W) + y_low_r) >>> (GAIN_W + GUARD);

  always_ff @(posedge i_clk) begin
    o_x <= saturate(x_rounded);
    o_y <= saturate(y_rounded);
  end

  assign o_valid = valid_r[LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (ITER >= 2 && ITER <= CORDIC_ITER_MAX)
    else $error("ane_cordic_rot: ITER %0d out of range", ITER);
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> ##LATENCY o_valid)
  else $error("ane_cordic_rot: valid lost in the pipeline");
`endif

endmodule
