// Max-log metric of every Gray PAM bit on one axis.
// For each bit we take the nearest level (hard decision) and the nearest
// level across the closest boundary where that bit flips, and return the
// exact squared-distance difference of the two, signed so that a positive
// value means a 0. Slot j holds the bit of weight 2^j in the level index.
module ane_demap_axis
  import ane_pkg::*;
#(
    parameter int unsigned X_W = SIG_W,
    parameter int unsigned MAX_AXIS_BITS = MAX_BITS / 2,
    parameter int unsigned D_W = 25
) (
    input  logic                                     i_clk,
    input  logic signed [          X_W-1:0]          i_x,
    input  logic        [              2:0]          i_axis_bits,
    output logic signed [MAX_AXIS_BITS-1:0][D_W-1:0] o_metric
);

  localparam int unsigned IDX_W = MAX_AXIS_BITS + 2;
  localparam int unsigned DIST_W = X_W + 4;
  localparam int unsigned DELTA_W = MAX_AXIS_BITS + 3;
  localparam int unsigned T_W = X_W + 3;
  localparam int unsigned GRID_SHIFT = 8;

  // Level of index u, times 256: 512 u - 256 (2^a - 1)
  function automatic logic signed [DIST_W-1:0] level_q8(input logic signed [IDX_W-1:0] index,
                                                        input logic [2:0] axis_bits);
    logic signed [DIST_W-1:0] top;
    top = (DIST_W'(1) <<< axis_bits) - DIST_W'(1);
    return (DIST_W'(index) <<< (GRID_SHIFT + 1)) - (top <<< GRID_SHIFT);
  endfunction

  // Hard decision
  logic signed [  X_W+2:0] biased;
  logic signed [  X_W+2:0] index_raw;
  logic        [IDX_W-1:0] index_max;
  logic        [IDX_W-1:0] hard_nxt;
  logic        [IDX_W-1:0] hard_r;
  logic signed [  X_W-1:0] x_r;
  logic        [      2:0] axis_bits_r;

  always_comb begin
    biased = (X_W + 3)'(i_x) + ((X_W + 3)'(1) <<< (GRID_SHIFT + 32'(i_axis_bits)));
    index_raw = biased >>> (GRID_SHIFT + 1);
    index_max = (IDX_W'(1) << i_axis_bits) - IDX_W'(1);
    if (index_raw < 0) begin
      hard_nxt = '0;
    end else if (index_raw > $signed((X_W + 3)'(index_max))) begin
      hard_nxt = index_max;
    end else begin
      hard_nxt = index_raw[IDX_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    hard_r <= hard_nxt;
    x_r <= i_x;
    axis_bits_r <= i_axis_bits;
  end

  // Nearest level with the other bit value
  logic        [        IDX_W-1:0] other_nxt     [MAX_AXIS_BITS];
  logic        [        IDX_W-1:0] other_r       [MAX_AXIS_BITS];
  logic        [MAX_AXIS_BITS-1:0] hard_bit_nxt;
  logic        [MAX_AXIS_BITS-1:0] hard_bit_r;
  logic        [        IDX_W-1:0] hard_d_r;
  logic signed [          X_W-1:0] x_d_r;
  logic        [              2:0] axis_bits_d_r;

  always_comb begin
    logic signed [IDX_W:0] half;
    logic signed [IDX_W:0] low;
    logic signed [IDX_W:0] below;
    logic signed [IDX_W:0] above;
    logic signed [IDX_W:0] top;
    logic signed [DIST_W-1:0] dist_below;
    logic signed [DIST_W-1:0] dist_above;
    logic [IDX_W:0] hard_ext;
    logic use_below;
    hard_ext = {1'b0, hard_r};
    top = ((IDX_W + 1)'(1) <<< axis_bits_r) - (IDX_W + 1)'(1);
    for (int j = 0; j < MAX_AXIS_BITS; j++) begin
      half = (IDX_W + 1)'(1) <<< j;
      low = (((hard_ext + half) >>> (j + 1)) <<< (j + 1)) - half;
      below = low - 1;
      above = low + (half <<< 1);
      dist_below = DIST_W'(x_r) - level_q8(below[IDX_W-1:0], axis_bits_r);
      dist_above = level_q8(above[IDX_W-1:0], axis_bits_r) - DIST_W'(x_r);
      if (below < 0) begin
        use_below = 1'b0;
      end else if (above > top) begin
        use_below = 1'b1;
      end else begin
        use_below = dist_below <= dist_above;
      end
      other_nxt[j] = use_below ? below[IDX_W-1:0] : above[IDX_W-1:0];
      hard_bit_nxt[j] = hard_r[j] ^ hard_ext[j+1];
    end
  end

  always_ff @(posedge i_clk) begin
    other_r <= other_nxt;
    hard_bit_r <= hard_bit_nxt;
    hard_d_r <= hard_r;
    x_d_r <= x_r;
    axis_bits_d_r <= axis_bits_r;
  end

  // Level difference and offset, signed by the hard bit
  logic signed [DELTA_W-1:0] delta_nxt[MAX_AXIS_BITS];
  logic signed [DELTA_W-1:0] delta_r[MAX_AXIS_BITS];
  logic signed [T_W-1:0] offset_nxt[MAX_AXIS_BITS];
  logic signed [T_W-1:0] offset_r[MAX_AXIS_BITS];

  always_comb begin
    logic signed [DELTA_W-1:0] delta;
    logic signed [T_W-1:0] index_sum;
    logic signed [T_W-1:0] top;
    top = (T_W'(1) <<< axis_bits_d_r) - T_W'(1);
    for (int j = 0; j < MAX_AXIS_BITS; j++) begin
      delta = (DELTA_W'(hard_d_r) - DELTA_W'(other_r[j])) <<< 1;
      delta_nxt[j] = hard_bit_r[j] ? -delta : delta;
      index_sum = T_W'(hard_d_r) + T_W'(other_r[j]) - top;
      offset_nxt[j] = (T_W'(x_d_r) <<< 1) - (index_sum <<< (GRID_SHIFT + 1));
    end
  end

  always_ff @(posedge i_clk) begin
    delta_r  <= delta_nxt;
    offset_r <= offset_nxt;
  end

  // Metric
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_AXIS_BITS; j++) begin
      o_metric[j] <= D_W'(D_W'(delta_r[j]) * D_W'(offset_r[j]));
    end
  end

endmodule
