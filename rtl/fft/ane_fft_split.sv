// Radix-2 first stage of the two-path FFT. Each cycle takes the window samples
// x[n] and x[n + N/2] of the four antennas, and puts out their sum, which the
// even-tone core transforms, and their difference turned by W(N)^n, which the
// odd-tone core transforms. The stage keeps every bit. Its data registers
// load in every cycle, whatever i_valid, and only the valid bit follows the
// input. Latency is four cycles.
module ane_fft_split
  import ane_pkg::*;
  import ane_fft_pkg::*;
  import ane_fft_twiddle_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [FFT_LOG2_W-1:0] i_log2n,
    input  logic                        i_valid,
    input  logic       [ FFT_POS_W-1:0] i_pos,
    input  fft_lanes_t                  i_lower,
    input  fft_lanes_t                  i_upper,
    output logic                        o_valid,
    output logic       [ FFT_POS_W-1:0] o_pos,
    output fft_lanes_t                  o_sum,
    output fft_lanes_t                  o_diff
);

  localparam int unsigned CIRCLE_W = FFT_LOG2_MAX;
  localparam int unsigned CMUL_CYCLES = 2;

  logic        [        CIRCLE_W-1:0] angle;
  logic signed [       TWIDDLE_W-1:0] tw_re;
  logic signed [       TWIDDLE_W-1:0] tw_im;
  logic        [FFT_SPLIT_CYCLES-1:0] valid_r;
  fft_lanes_t                         sum_r;
  fft_lanes_t                         diff_r;
  fft_lanes_t                         diff_wait_r;
  logic        [       FFT_POS_W-1:0] pos_r;

  // W(N)^n is W(2048)^(n * 2048 / N)
  assign angle = CIRCLE_W'(i_pos) << (FFT_LOG2_W'(FFT_LOG2_MAX) - i_log2n);

  ane_fft_twiddle_lut #(
      .CIRCLE_W(CIRCLE_W)
  ) u_lut (
      .i_clk  (i_clk),
      .i_angle(angle),
      .o_re   (tw_re),
      .o_im   (tw_im)
  );

  // Butterfly, no growth past the input range, so no saturation
  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < N_ANT; lane++) begin
      sum_r[lane].re  <= i_lower[lane].re + i_upper[lane].re;
      sum_r[lane].im  <= i_lower[lane].im + i_upper[lane].im;
      diff_r[lane].re <= i_lower[lane].re - i_upper[lane].re;
      diff_r[lane].im <= i_lower[lane].im - i_upper[lane].im;
    end
    pos_r       <= i_pos;
    diff_wait_r <= diff_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FFT_SPLIT_CYCLES-2:0], i_valid};
    end
  end

  // Difference times the twiddle
  for (genvar lane = 0; lane < N_ANT; lane++) begin : g_lane
    ane_cmul #(
        .A_W  (FFT_DATA_W),
        .B_W  (TWIDDLE_W),
        .OUT_W(FFT_DATA_W),
        .SHIFT(TWIDDLE_FRAC)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re(diff_wait_r[lane].re),
        .i_a_im(diff_wait_r[lane].im),
        .i_b_re(tw_re),
        .i_b_im(tw_im),
        .o_p_re(o_diff[lane].re),
        .o_p_im(o_diff[lane].im)
    );
  end

  // Sum and position wait for the product
  ane_delay #(
      .WIDTH($bits(fft_lanes_t)),
      .DELAY(FFT_SPLIT_CYCLES - 1)
  ) u_sum_delay (
      .i_clk(i_clk),
      .i_d  (sum_r),
      .o_q  (o_sum)
  );

  ane_delay #(
      .WIDTH(FFT_POS_W),
      .DELAY(FFT_SPLIT_CYCLES - 1)
  ) u_pos_delay (
      .i_clk(i_clk),
      .i_d  (pos_r),
      .o_q  (o_pos)
  );

  assign o_valid = valid_r[FFT_SPLIT_CYCLES-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (FFT_SPLIT_CYCLES == 2 + CMUL_CYCLES)
    else $fatal(1, "ane_fft_split: latency %0d does not match the multiplier", FFT_SPLIT_CYCLES);
  end

  a_supported_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_log2n >= FFT_LOG2_W'(FFT_LOG2_MAX - 2) && i_log2n <= FFT_LOG2_W'(FFT_LOG2_MAX)))
  else $error("ane_fft_split: unsupported size 2^%0d", i_log2n);

  a_pos_in_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((32'(i_pos) >> (i_log2n - 1'b1)) == 0))
  else $error("ane_fft_split: pair %0d outside half the window", i_pos);

  // The sum and difference fit because the inputs leave the top bit free
  logic inputs_narrow;

  always_comb begin
    inputs_narrow = 1'b1;
    for (int unsigned lane = 0; lane < N_ANT; lane++) begin
      inputs_narrow &= (i_lower[lane].re[FFT_DATA_W-1] == i_lower[lane].re[FFT_DATA_W-2])
          && (i_lower[lane].im[FFT_DATA_W-1] == i_lower[lane].im[FFT_DATA_W-2])
          && (i_upper[lane].re[FFT_DATA_W-1] == i_upper[lane].re[FFT_DATA_W-2])
          && (i_upper[lane].im[FFT_DATA_W-1] == i_upper[lane].im[FFT_DATA_W-2]);
    end
  end

  a_inputs_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> inputs_narrow)
  else $error("ane_fft_split: input uses the top bit");
`endif

endmodule
