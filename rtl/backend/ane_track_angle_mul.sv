// Angle plus slope times tone, modulo one turn
module ane_track_angle_mul #(
    parameter int unsigned ANGLE_W = 40,
    parameter int unsigned TONE_W  = 12
) (
    input  logic                      i_clk,
    input  logic        [ANGLE_W-1:0] i_base,
    input  logic        [ANGLE_W-1:0] i_slope,
    input  logic signed [ TONE_W-1:0] i_tone,
    output logic        [ANGLE_W-1:0] o_angle
);

  localparam int unsigned HALF_W = ANGLE_W / 2;

  // Partial products. We split the slope in halves so that each multiply
  // fits its own stage.
  logic [ANGLE_W-1:0] low_r;
  logic [ HALF_W-1:0] high_r;
  logic [ANGLE_W-1:0] base_r;

  always_ff @(posedge i_clk) begin
    low_r  <= ANGLE_W'($signed({1'b0, i_slope[HALF_W-1:0]}) * i_tone);
    high_r <= HALF_W'($signed({1'b0, i_slope[ANGLE_W-1:HALF_W]}) * i_tone);
    base_r <= i_base;
  end

  // Sum
  always_ff @(posedge i_clk) begin
    o_angle <= base_r + low_r + {high_r, HALF_W'(0)};
  end

endmodule
