// Twiddle multiplier after the radix-2^2 pair that ends in the butterfly of
// delay DELAY. Output sample q of that butterfly is multiplied by
// W(4*DELAY)^(m * (k0 + 2*k1)), with m the low bits of q, k1 the next bit and
// k0 the bit above. Every site reads its own copy of a one-octant table of the
// 2048-point circle. Latency is four cycles.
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
  localparam int unsigned OCTANT_W = 8;
  localparam int unsigned INDEX_W = OCTANT_W + 1;
  localparam int unsigned OCTANT_SEL_W = CIRCLE_W - OCTANT_W;
  localparam int unsigned TABLE_CYCLES = 2;
  localparam int unsigned CMUL_CYCLES = 2;

  logic        [   LOG_DELAY-1:0] m;
  logic                           k0;
  logic                           k1;
  logic        [       EXP_W-1:0] exponent;
  logic        [    CIRCLE_W-1:0] angle;
  logic        [OCTANT_SEL_W-1:0] octant;
  logic        [     INDEX_W-1:0] index;
  logic        [OCTANT_SEL_W-1:0] octant_r;
  logic signed [   TWIDDLE_W-1:0] table_cos_r;
  logic signed [   TWIDDLE_W-1:0] table_sin_r;
  logic signed [   TWIDDLE_W-1:0] cos_val;
  logic signed [   TWIDDLE_W-1:0] sin_val;
  logic signed [   TWIDDLE_W-1:0] tw_re_r;
  logic signed [   TWIDDLE_W-1:0] tw_im_r;
  logic        [TABLE_CYCLES-1:0] valid_r;
  logic        [   FFT_POS_W-1:0] pos_r        [TABLE_CYCLES];
  fft_lanes_t                     data_r       [TABLE_CYCLES];
  logic                           cmul_valid;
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

  // At DELAY 1024 the exponent is always even, so halving it loses nothing.
  if (EXP_W > CIRCLE_W) begin : g_coarse
    assign angle = exponent[EXP_W-1:EXP_W-CIRCLE_W];
  end else begin : g_fine
    assign angle = {exponent, (CIRCLE_W - EXP_W)'(0)};
  end

  // Octant fold
  assign octant = angle[CIRCLE_W-1:OCTANT_W];
  assign index = octant[0] ? INDEX_W'(TWIDDLE_OCTANT) - INDEX_W'(angle[OCTANT_W-1:0])
                           : INDEX_W'(angle[OCTANT_W-1:0]);

  // Table read
  always_ff @(posedge i_clk) begin
    octant_r <= octant;
    {table_cos_r, table_sin_r} <= index[OCTANT_W] ? TWIDDLE_TABLE[TWIDDLE_OCTANT]
                                                   : TWIDDLE_TABLE[INDEX_W'(index[OCTANT_W-1:0])];
  end

  // cos and sin of the full angle
  always_comb begin
    case (octant_r)
      3'd0: {cos_val, sin_val} = {table_cos_r, table_sin_r};
      3'd1: {cos_val, sin_val} = {table_sin_r, table_cos_r};
      3'd2: {cos_val, sin_val} = {-table_sin_r, table_cos_r};
      3'd3: {cos_val, sin_val} = {-table_cos_r, table_sin_r};
      3'd4: {cos_val, sin_val} = {-table_cos_r, -table_sin_r};
      3'd5: {cos_val, sin_val} = {-table_sin_r, -table_cos_r};
      3'd6: {cos_val, sin_val} = {table_sin_r, -table_cos_r};
      default: {cos_val, sin_val} = {table_cos_r, -table_sin_r};
    endcase
  end

  // Twiddle is cos - j sin
  always_ff @(posedge i_clk) begin
    tw_re_r <= cos_val;
    tw_im_r <= -sin_val;
  end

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
        .i_b_re(tw_re_r),
        .i_b_im(tw_im_r),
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

  assign cmul_valid = cmul_valid_r[CMUL_CYCLES-1];

  ane_delay #(
      .WIDTH(FFT_POS_W),
      .DELAY(CMUL_CYCLES)
  ) u_pos_delay (
      .i_clk(i_clk),
      .i_d  (pos_r[1]),
      .o_q  (o_pos)
  );

  assign o_valid = cmul_valid;

  // Assertions
`ifndef SYNTHESIS
  a_even_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && EXP_W > CIRCLE_W) |-> !exponent[0])
  else $error("ane_fft_twiddle: odd exponent at the 2048-point site");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (32'(index) <= TWIDDLE_OCTANT))
  else $error("ane_fft_twiddle: table index %0d out of range", index);
`endif

endmodule
