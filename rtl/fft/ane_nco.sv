// Derotator in front of the FFT, for the pair x[n], x[n + N/2] of a window.
// Two 32-bit phase accumulators load the window's start phases for samples 0
// and N/2 on its first pair and add the CFO on every later one, so the two
// phases stay exactly N/2 samples of CFO apart. The rounded top 16 bits turn
// each sample back through a CORDIC, and samples leave scaled by 8, so a
// full-scale 12-bit input stays inside 16 bits at any angle.
module ane_nco
  import ane_pkg::*;
  import ane_fft_pkg::*;
#(
    parameter int unsigned ITER = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic                    i_load,
    input  logic        [NCO_W-1:0] i_phase0,
    input  logic        [NCO_W-1:0] i_phase_half,
    input  logic        [NCO_W-1:0] i_step,
    input  ant12_pair_t             i_data,
    input  feed_side_t              i_side,
    output logic                    o_valid,
    output ant16_pair_t             o_data,
    output feed_side_t              o_side
);

  localparam int unsigned CORDIC_CYCLES = ITER + 3;
  localparam int unsigned INPUT_SHIFT = SIG_W - SAMPLE_W - 1;

  logic                      valid_r;
  logic        [  NCO_W-1:0] phase_r       [    2];
  logic        [  NCO_W-1:0] step_r;
  ant12_pair_t               data_r;
  feed_side_t                side_r;
  logic                      angle_valid_r;
  logic signed [ANGLE_W-1:0] angle_r       [    2];
  ant12_pair_t               angle_data_r;
  feed_side_t                angle_side_r;
  logic        [        1:0] path_valid    [N_ANT];
  ant16_pair_t               rot_data;
  feed_side_t                out_side;

  // Phase accumulators
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      phase_r <= '{default: '0};
      step_r  <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        phase_r[0] <= i_load ? i_phase0 : phase_r[0] + step_r;
        phase_r[1] <= i_load ? i_phase_half : phase_r[1] + step_r;
        step_r <= i_load ? i_step : step_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= i_data;
      side_r <= i_side;
    end
  end

  // Rounded angles, negated to turn back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_valid_r <= 1'b0;
    end else begin
      angle_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int path = 0; path < 2; path++) begin
      angle_r[path] <= -signed'(phase_r[path][NCO_W-1-:ANGLE_W]
          + ANGLE_W'(phase_r[path][NCO_W-ANGLE_W-1]));
    end
    angle_data_r <= data_r;
    angle_side_r <= side_r;
  end

  // Rotation per sample of the pair and antenna
  for (genvar path = 0; path < 2; path++) begin : g_path
    for (genvar ant = 0; ant < N_ANT; ant++) begin : g_ant
      logic signed [SIG_W-1:0] x;
      logic signed [SIG_W-1:0] y;

      assign x = SIG_W'(angle_data_r[path][ant].re) <<< INPUT_SHIFT;
      assign y = SIG_W'(angle_data_r[path][ant].im) <<< INPUT_SHIFT;

      ane_cordic_rot #(
          .W   (SIG_W),
          .ITER(ITER)
      ) u_rot (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(angle_valid_r),
          .i_x    (x),
          .i_y    (y),
          .i_angle(angle_r[path]),
          .o_valid(path_valid[ant][path]),
          .o_x    (rot_data[path][ant].re),
          .o_y    (rot_data[path][ant].im)
      );
    end
  end

  ane_delay #(
      .WIDTH($bits(feed_side_t)),
      .DELAY(CORDIC_CYCLES)
  ) u_side_delay (
      .i_clk(i_clk),
      .i_d  (angle_side_r),
      .o_q  (out_side)
  );

  // Dummy pairs leave as exact zeros
  assign o_valid = path_valid[0][0];
  assign o_data  = out_side.dummy ? ant16_pair_t'('0) : rot_data;
  assign o_side  = out_side;

  // Assertions
`ifndef SYNTHESIS
  for (genvar ant = 0; ant < N_ANT; ant++) begin : g_check
    a_paths_together :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        path_valid[ant] == {2{path_valid[0][0]}})
    else $error("ane_nco: CORDIC paths out of step");
  end
`endif

endmodule
