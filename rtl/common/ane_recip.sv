// Pipelined reciprocal of an unsigned integer as a normalized mantissa and
// exponent. The input is normalized by a leading-one detect to f in [0.5, 1),
// a 128-entry table gives a 9-bit seed for 1/f, and one or two Newton-Raphson
// steps (r = r * (2 - f * r), one multiply per stage) refine it to OUT_W bits.
// Latency (localparam LATENCY) is 6 cycles for OUT_W up to 12 and 8 above.
module ane_recip
  import ane_recip_pkg::*;
#(
    parameter int unsigned IN_W  = 32,
    parameter int unsigned OUT_W = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic        [ IN_W-1:0] i_x,
    output logic                    o_valid,
    output logic        [OUT_W-1:0] o_man,
    output logic signed [      7:0] o_exp,
    output logic                    o_zero
);

  // One step covers 12 bits from the 8-bit seed, two cover 24
  localparam int unsigned NR_STEPS = (OUT_W <= 12) ? 1 : 2;
  localparam int unsigned LATENCY = 4 + 2 * NR_STEPS;
  localparam int unsigned LZ_W = $unsigned($clog2(IN_W + 1));
  localparam int unsigned EXP_W = 8;
  localparam int unsigned SEED_W = 9;
  localparam int unsigned SEED_INDEX_W = 7;
  localparam logic signed [EXP_W-1:0] EXP_MAX = EXP_W'(127);
  localparam int unsigned FRAC_W = OUT_W + 4;
  localparam int unsigned F_W = FRAC_W + 1;
  localparam int unsigned R_W = FRAC_W + 2;
  localparam int unsigned T_FRAC_W = FRAC_W + 2;
  localparam int unsigned T_W = T_FRAC_W + 1;
  localparam int unsigned DROP_W = FRAC_W - (OUT_W - 1);
  localparam int unsigned MAN_FULL_W = R_W - DROP_W + 1;
  localparam int unsigned LAST = 2 * NR_STEPS + 1;

  logic                         valid_r   [LATENCY];
  logic        [      IN_W-1:0] x_r;
  logic        [      IN_W-1:0] x_norm;
  logic        [      LZ_W-1:0] lz;
  logic        [       F_W-1:0] f_norm;

  // Refinement pipeline: index 0 is the normalized input, 1 the seed, and
  // each step adds two
  logic        [       F_W-1:0] f_r       [   LAST];
  logic        [       R_W-1:0] r_r       [ LAST+1];
  logic        [       T_W-1:0] t_r       [   LAST];
  logic signed [     EXP_W-1:0] exp_r     [ LAST+1];
  logic                         zero_r    [ LAST+1];
  // Bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         R_W:0] r_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [MAN_FULL_W-1:0] man_full;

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

  // Input register
  always_ff @(posedge i_clk) begin
    x_r <= i_x;
  end

  // Leading-one detect
  always_comb begin
    lz = LZ_W'(IN_W);
    for (int i = 0; i < int'(IN_W); i++) begin
      if (x_r[i]) begin
        lz = LZ_W'(unsigned'(int'(IN_W) - 1 - i));
      end
    end
  end

  assign x_norm = x_r << lz;

  if (IN_W >= F_W) begin : g_truncate
    assign f_norm = F_W'(x_norm >> (IN_W - F_W));
  end else begin : g_pad
    assign f_norm = {x_norm, {(F_W - IN_W) {1'b0}}};
  end

  // Normalize
  always_ff @(posedge i_clk) begin
    f_r[0] <= f_norm;
    exp_r[0] <= signed'(EXP_W'(lz)) - signed'(EXP_W'(IN_W));
    zero_r[0] <= (x_r == '0);
  end

  // Seed
  always_ff @(posedge i_clk) begin
    f_r[1] <= f_r[0];
    r_r[1] <= R_W'({1'b1, recip_seed(f_r[0][F_W-2-:SEED_INDEX_W])}) << (FRAC_W - SEED_W);
    exp_r[1] <= exp_r[0];
    zero_r[1] <= zero_r[0];
  end

  // Each Newton-Raphson step forms t = f * r and then r = r * (2 - t). The
  // subtraction is a one's complement, which is low by 2^-T_FRAC_W.
  for (genvar s = 0; s < NR_STEPS; s++) begin : g_step
    localparam int unsigned A = 2 * s + 1;
    logic [F_W+R_W-1:0] ft_prod;
    logic [T_W-1:0] e;
    logic [R_W+T_W-1:0] re_prod;

    assign ft_prod = (F_W + R_W)'(f_r[A]) * (F_W + R_W)'(r_r[A]);
    assign e = ~t_r[A+1];
    assign re_prod = (R_W + T_W)'(r_r[A+1]) * (R_W + T_W)'(e);

    always_ff @(posedge i_clk) begin
      f_r[A+1] <= f_r[A];
      r_r[A+1] <= r_r[A];
      t_r[A+1] <= T_W'(ft_prod >> (F_W + FRAC_W - T_FRAC_W));
      exp_r[A+1] <= exp_r[A];
      zero_r[A+1] <= zero_r[A];
    end

    if (s + 1 < int'(NR_STEPS)) begin : g_pass_f
      always_ff @(posedge i_clk) begin
        f_r[A+2] <= f_r[A+1];
      end
    end

    always_ff @(posedge i_clk) begin
      r_r[A+2] <= R_W'(re_prod >> T_FRAC_W);
      exp_r[A+2] <= exp_r[A+1];
      zero_r[A+2] <= zero_r[A+1];
    end
  end

  // Round to OUT_W bits and renormalize
  assign r_rounded = {1'b0, r_r[LAST]} + ((R_W + 1)'(1'b1) << (DROP_W - 1));
  assign man_full  = r_rounded[R_W:DROP_W];

  always_ff @(posedge i_clk) begin
    if (zero_r[LAST]) begin
      o_man <= '1;
      o_exp <= EXP_MAX;
    end else if (man_full[OUT_W]) begin
      o_man <= {1'b1, {(OUT_W - 1) {1'b0}}};
      o_exp <= exp_r[LAST] + 1'b1;
    end else if (!man_full[OUT_W-1]) begin
      o_man <= {1'b1, {(OUT_W - 1) {1'b0}}};
      o_exp <= exp_r[LAST];
    end else begin
      o_man <= OUT_W'(man_full);
      o_exp <= exp_r[LAST];
    end
    o_zero <= zero_r[LAST];
  end

  assign o_valid = valid_r[LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (OUT_W >= 4 && OUT_W <= 24 && IN_W >= 2 && IN_W <= 100)
    else $error("ane_recip: IN_W %0d or OUT_W %0d out of range", IN_W, OUT_W);
  end

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> ##LATENCY o_valid)
  else $error("ane_recip: valid lost in the pipeline");

  a_man_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_man[OUT_W-1])
  else $error("ane_recip: mantissa not normalized");
`endif

endmodule
