// Twiddle multiplier after the radix-2^2 pair that ends in the butterfly of
// delay DELAY. Output sample q of that butterfly is multiplied by
// W(4*DELAY)^(m * (k0 + 2*k1)), with m the low bits of q, k1 the next bit and
// k0 the bit above. Latency is four cycles.
module ane_fft_twiddle
  import ane_fft_pkg::*;
  import ane_fft_twiddle_pkg::*;
#(
    parameter int unsigned DELAY = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic       [FFT_POS_W-1:0] i_pos,
    input  fft_lanes_t                 i_data,
    output logic                       o_valid,
    output logic       [FFT_POS_W-1:0] o_pos,
    output fft_lanes_t                 o_data
);

  localparam int unsigned LOG_DELAY = $clog2(DELAY);
  localparam int unsigned EXP_W = LOG_DELAY + 2;
  localparam int unsigned CIRCLE_W = 11;
  localparam int unsigned TABLE_CYCLES = 2;
  localparam int unsigned CMUL_CYCLES = 2;

  logic        [   LOG_DELAY-1:0] m;
  logic                           k0;
  logic                           k1;
  logic        [       EXP_W-1:0] exponent;
  logic        [    CIRCLE_W-1:0] angle;
  logic signed [   TWIDDLE_W-1:0] tw_re;
  logic signed [   TWIDDLE_W-1:0] tw_im;
  logic        [TABLE_CYCLES-1:0] valid_r;
  logic        [   FFT_POS_W-1:0] pos_r        [TABLE_CYCLES];
  fft_lanes_t                     data_r       [TABLE_CYCLES];
  logic        [ CMUL_CYCLES-1:0] cmul_valid_r;

  // Exponent in units of W(4*DELAY), then of W(2048)
  assign m  = i_pos[LOG_DELAY-1:0];
  assign k1 = i_pos[LOG_DELAY];
  if (LOG_DELAY + 1 < FFT_POS_W) begin : g_k0
    assign k0 = i_pos[LOG_DELAY+1];
  end else begin : g_no_k0
    assign k0 = 1'b0;
  end

  assign exponent = (k0 ? EXP_W'(m) : '0) + (k1 ? EXP_W'({m, 1'b0}) : '0);
  assign angle = {exponent, (CIRCLE_W - EXP_W)'(0)};

  ane_fft_twiddle_lut #(
      .CIRCLE_W(CIRCLE_W)
  ) u_lut (
      .i_clk  (i_clk),
      .i_angle(angle),
      .o_re   (tw_re),
      .o_im   (tw_im)
  );

  // Data waits for the twiddle
  always_ff @(posedge i_clk) begin
    pos_r[0]  <= i_pos;
    pos_r[1]  <= pos_r[0];
    data_r[0] <= i_data;
    data_r[1] <= data_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // Products
  for (genvar lane = 0; lane < ane_pkg::N_ANT; lane++) begin : g_lane
    ane_cmul #(
        .A_W  (FFT_DATA_W),
        .B_W  (TWIDDLE_W),
        .OUT_W(FFT_DATA_W),
        .SHIFT(TWIDDLE_FRAC)
    ) u_cmul (
        .i_clk (i_clk),
        .i_a_re(data_r[1][lane].re),
        .i_a_im(data_r[1][lane].im),
        .i_b_re(tw_re),
        .i_b_im(tw_im),
        .o_p_re(o_data[lane].re),
        .o_p_im(o_data[lane].im)
    );
  end

  // Sideband through the multiplier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmul_valid_r <= '0;
    end else begin
      cmul_valid_r <= {cmul_valid_r[0], valid_r[1]};
    end
  end

  ane_delay #(
      .WIDTH(FFT_POS_W),
      .DELAY(CMUL_CYCLES)
  ) u_pos_delay (
      .i_clk(i_clk),
      .i_d  (pos_r[1]),
      .o_q  (o_pos)
  );

  assign o_valid = cmul_valid_r[CMUL_CYCLES-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (EXP_W <= CIRCLE_W)
    else $fatal(1, "ane_fft_twiddle: delay %0d needs a finer table", DELAY);
  end

  a_exponent_in_circle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (32'(exponent) <= 3 * (DELAY - 1)))
  else $error("ane_fft_twiddle: exponent %0d past the last twiddle", exponent);
`endif

endmodule
