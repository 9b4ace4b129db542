// Angle and magnitude of a wide accumulator. The vector and a bound on its
// components are shifted together so that the bound's leading one lands on
// bit NORM_W - 2, then a vectoring CORDIC takes the angle and magnitude. The
// normalized bound comes out beside the magnitude so that callers can compare
// the two without a divide.
module ane_chest_angle
  import ane_chest_pkg::*;
#(
    parameter int unsigned IN_W = 48
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [  IN_W-1:0] i_re,
    input  logic signed [  IN_W-1:0] i_im,
    input  logic        [    IN_W:0] i_bound,
    output logic                     o_valid,
    output logic signed [      15:0] o_angle,
    output logic        [  NORM_W:0] o_mag,
    output logic        [NORM_W-1:0] o_bound
);
  localparam int unsigned LEAD_W = $clog2(IN_W + 1);
  localparam int unsigned TARGET = NORM_W - 2;
  localparam int unsigned CORDIC_LATENCY = ANGLE_ITER + 3;

  logic                        valid_r;
  logic signed [     IN_W-1:0] re_r;
  logic signed [     IN_W-1:0] im_r;
  logic        [       IN_W:0] bound_r;
  logic        [   LEAD_W-1:0] lead_r;
  logic        [   LEAD_W-1:0] lead_nxt;
  logic                        norm_valid_r;
  logic signed [   NORM_W-1:0] norm_re_r;
  logic signed [   NORM_W-1:0] norm_im_r;
  logic        [   NORM_W-1:0] norm_bound_r;
  // Only the low NORM_W bits survive the shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [IN_W+NORM_W:0] re_shifted;
  logic signed [IN_W+NORM_W:0] im_shifted;
  logic        [IN_W+NORM_W:0] bound_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leading one of the bound
  always_comb begin
    lead_nxt = '0;
    for (int unsigned i = 0; i <= IN_W; i++) begin
      if (i_bound[i]) begin
        lead_nxt = LEAD_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    re_r <= i_re;
    im_r <= i_im;
    bound_r <= i_bound;
    lead_r <= lead_nxt;
  end

  // Shift to the CORDIC width
  always_comb begin
    if (lead_r >= LEAD_W'(TARGET)) begin
      re_shifted = (IN_W + NORM_W + 1)'(re_r) >>> (lead_r - LEAD_W'(TARGET));
      im_shifted = (IN_W + NORM_W + 1)'(im_r) >>> (lead_r - LEAD_W'(TARGET));
      bound_shifted = (IN_W + NORM_W + 1)'(bound_r) >> (lead_r - LEAD_W'(TARGET));
    end else begin
      re_shifted = (IN_W + NORM_W + 1)'(re_r) <<< (LEAD_W'(TARGET) - lead_r);
      im_shifted = (IN_W + NORM_W + 1)'(im_r) <<< (LEAD_W'(TARGET) - lead_r);
      bound_shifted = (IN_W + NORM_W + 1)'(bound_r) << (LEAD_W'(TARGET) - lead_r);
    end
  end

  always_ff @(posedge i_clk) begin
    norm_re_r <= NORM_W'(re_shifted);
    norm_im_r <= NORM_W'(im_shifted);
    norm_bound_r <= NORM_W'(bound_shifted);
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      norm_valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      norm_valid_r <= valid_r;
    end
  end

  ane_cordic_vec #(
      .IN_W(NORM_W),
      .ITER(ANGLE_ITER)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(norm_valid_r),
      .i_x    (norm_re_r),
      .i_y    (norm_im_r),
      .o_valid(o_valid),
      .o_mag  (o_mag),
      .o_angle(o_angle)
  );

  ane_delay #(
      .WIDTH(NORM_W),
      .DELAY(CORDIC_LATENCY)
  ) u_bound_delay (
      .i_clk(i_clk),
      .i_d  (norm_bound_r),
      .o_q  (o_bound)
  );

  // Assertions
`ifndef SYNTHESIS
  // Each component must fit under the bound, or the shift overflows
  a_bound_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((IN_W + 2)'(i_re) <= $signed(
      {1'b0, i_bound}
  )) && (-(IN_W + 2)'(i_re) <= $signed(
      {1'b0, i_bound}
  )) && ((IN_W + 2)'(i_im) <= $signed(
      {1'b0, i_bound}
  )) && (-(IN_W + 2)'(i_im) <= $signed(
      {1'b0, i_bound}
  )))
  else $error("ane_chest_angle: component above the bound %0d", i_bound);
`endif

endmodule
