// Block floating-point normalizer: a group of values shares one exponent.
// The first stage finds the headroom common to the group, the second shifts
// every value left by it and keeps the top OUT_W bits, rounded half up. The
// exponent saturates to its range, and an all-zero group gets the lowest one.
module ane_mmse_norm #(
    parameter int unsigned N_VAL = 1,
    parameter int unsigned IN_W  = 48,
    parameter int unsigned OUT_W = 24,
    parameter int unsigned EXP_W = 10
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_val[N_VAL],
    input  logic signed [EXP_W-1:0] i_exp,
    output logic signed [OUT_W-1:0] o_val[N_VAL],
    output logic signed [EXP_W-1:0] o_exp
);

  localparam int unsigned SHIFT_W = $clog2(IN_W);
  localparam int unsigned DROP = IN_W - OUT_W;
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [EXP_W-1:0] EXP_LOW = {1'b1, {(EXP_W - 1) {1'b0}}};
  localparam logic signed [EXP_W-1:0] EXP_HIGH = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam logic signed [EXP_W+1:0] DROP_WIDE = (EXP_W + 2)'(DROP);

  logic [IN_W-2:0] magnitude_or;
  logic [SHIFT_W-1:0] headroom_nxt;
  logic [SHIFT_W-1:0] headroom_r;
  logic signed [IN_W-1:0] val_r[N_VAL];
  logic signed [EXP_W-1:0] exp_r;
  logic zero_r;
  logic signed [OUT_W-1:0] val_out_nxt[N_VAL];
  logic signed [EXP_W-1:0] exp_out_nxt;
  logic signed [EXP_W+1:0] exp_sum;

  // Headroom of the group
  always_comb begin
    magnitude_or = '0;
    for (int k = 0; k < N_VAL; k++) begin
      magnitude_or = magnitude_or | (i_val[k][IN_W-2:0] ^ {(IN_W - 1) {i_val[k][IN_W-1]}});
    end
  end

  always_comb begin
    headroom_nxt = SHIFT_W'(IN_W - 1);
    for (int b = 0; b < IN_W - 1; b++) begin
      if (magnitude_or[b]) begin
        headroom_nxt = SHIFT_W'(IN_W - 2 - b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    headroom_r <= headroom_nxt;
    val_r <= i_val;
    exp_r <= i_exp;
    zero_r <= magnitude_or == '0;
  end

  // Shift and round
  always_comb begin
    for (int k = 0; k < N_VAL; k++) begin
      logic signed [ IN_W-1:0] shifted;
      logic signed [OUT_W-1:0] top;

      shifted = val_r[k] <<< headroom_r;
      top = shifted[IN_W-1-:OUT_W];
      if (shifted[DROP-1] && (top != OUT_MAX)) begin
        val_out_nxt[k] = top + OUT_W'(1);
      end else begin
        val_out_nxt[k] = top;
      end
    end
    // Exponent, saturated
    exp_sum = (EXP_W + 2)'(exp_r) + DROP_WIDE - $signed((EXP_W + 2)'(headroom_r));
    if (zero_r || exp_sum < (EXP_W + 2)'(EXP_LOW)) begin
      exp_out_nxt = EXP_LOW;
    end else if (exp_sum > (EXP_W + 2)'(EXP_HIGH)) begin
      exp_out_nxt = EXP_HIGH;
    end else begin
      exp_out_nxt = EXP_W'(exp_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    o_val <= val_out_nxt;
    o_exp <= exp_out_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (IN_W > OUT_W)
    else $error("ane_mmse_norm: IN_W %0d must exceed OUT_W %0d", IN_W, OUT_W);
  end
`endif

endmodule
