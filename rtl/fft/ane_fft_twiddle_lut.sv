// Twiddle W(2048)^i_angle = cos - j sin from the one-octant table, two cycles
// after the angle. The octant folds the angle onto the table on the way in and
// picks the signs and the cos/sin swap on the way out.
module ane_fft_twiddle_lut
  import ane_fft_twiddle_pkg::*;
#(
    parameter int unsigned CIRCLE_W = 11
) (
    input  logic                        i_clk,
    input  logic        [ CIRCLE_W-1:0] i_angle,
    output logic signed [TWIDDLE_W-1:0] o_re,
    output logic signed [TWIDDLE_W-1:0] o_im
);

  localparam int unsigned OCTANT_W = CIRCLE_W - 3;
  localparam int unsigned INDEX_W = OCTANT_W + 1;

  logic        [          2:0] octant;
  logic        [  INDEX_W-1:0] index;
  logic        [          2:0] octant_r;
  logic signed [TWIDDLE_W-1:0] table_cos_r;
  logic signed [TWIDDLE_W-1:0] table_sin_r;
  logic signed [TWIDDLE_W-1:0] cos_val;
  logic signed [TWIDDLE_W-1:0] sin_val;
  logic signed [TWIDDLE_W-1:0] re_r;
  logic signed [TWIDDLE_W-1:0] im_r;

  // Octant fold
  assign octant = i_angle[CIRCLE_W-1:OCTANT_W];
  assign index = octant[0] ? INDEX_W'(TWIDDLE_OCTANT) - INDEX_W'(i_angle[OCTANT_W-1:0])
                           : INDEX_W'(i_angle[OCTANT_W-1:0]);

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
    re_r <= cos_val;
    im_r <= -sin_val;
  end

  assign o_re = re_r;
  assign o_im = im_r;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (TWIDDLE_OCTANT == (1 << OCTANT_W))
    else
      $fatal(
          1,
          "ane_fft_twiddle_lut: table octant %0d does not fit a %0d-bit circle",
          TWIDDLE_OCTANT,
          CIRCLE_W
      );
  end

  a_index_range :
  assert property (@(posedge i_clk) !$isunknown(i_angle) |-> (32'(index) <= TWIDDLE_OCTANT))
  else $error("ane_fft_twiddle_lut: table index %0d out of range", index);
`endif

endmodule
