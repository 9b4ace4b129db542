// Fine CFO of fine timing. The second peak's correlation of each antenna is
// multiplied by the conjugate of the first, one antenna a cycle, and the sum
// is normalized for a CORDIC angle. The angle, known modulo one tone, is
// resolved against the coarse CFO of the chosen hypothesis to within half a
// tone, and o_offset is what must be added to that coarse CFO.
module ane_fine_cfo
  import ane_pkg::*;
#(
    parameter int unsigned CORR_W = 20
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  bw_e                            i_bw,
    input  logic                           i_start,
    input  logic [N_ANT-1:0][2*CORR_W-1:0] i_second_vec,
    input  logic [N_ANT-1:0][2*CORR_W-1:0] i_peak_vec,
    input  logic [NCO_W-1:0]               i_hyp_cfo,
    output logic                           o_done,
    output logic [NCO_W-1:0]               o_offset
);

  localparam int unsigned PROD_W = 2 * CORR_W + 1;
  localparam int unsigned ZSUM_W = PROD_W + 2;
  localparam int unsigned NORM_W = 20;
  localparam int unsigned POS_W = $clog2(ZSUM_W);
  localparam int unsigned ANGLE_ITER = 16;
  localparam int unsigned ANGLE_LAT = ANGLE_ITER + 3;
  localparam int unsigned ANT_IDX_W = $clog2(N_ANT);
  localparam int unsigned PROD_FIRST = 3;
  localparam int unsigned ANGLE_START = PROD_FIRST + N_ANT + 2;
  localparam int unsigned SOLVE_LAT = ANGLE_START + ANGLE_LAT + 2;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned NCO_SHIFT_W = $clog2(NCO_W + 1);

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  logic [LOG2_W-1:0] log2_n;

  assign log2_n = fft_log2(i_bw);

  // Solve pipe: one antenna a cycle through the multiplier, sum, normalize, CORDIC, resolve
  logic [SOLVE_LAT-1:0] solve_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_r <= '0;
    end else begin
      solve_r <= {solve_r[SOLVE_LAT-2:0], i_start};
    end
  end

  assign o_done = solve_r[SOLVE_LAT-1];

  // Antenna feed, second peak times the conjugate of the first
  logic [ANT_IDX_W-1:0] feed_sel;
  corr_t feed_a_r;
  corr_t feed_b_r;
  logic signed [PROD_W-1:0] z_re;
  logic signed [PROD_W-1:0] z_im;

  always_comb begin
    feed_sel = '0;
    for (int unsigned a = 1; a < N_ANT; a++) begin
      if (solve_r[a]) begin
        feed_sel = ANT_IDX_W'(a);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    feed_a_r <= i_second_vec[feed_sel];
    feed_b_r <= i_peak_vec[feed_sel];
  end

  ane_cmul #(
      .A_W   (CORR_W),
      .B_W   (CORR_W),
      .OUT_W (PROD_W),
      .SHIFT (0),
      .CONJ_B(1'b1)
  ) u_cmul (
      .i_clk (i_clk),
      .i_a_re(feed_a_r.re),
      .i_a_im(feed_a_r.im),
      .i_b_re(feed_b_r.re),
      .i_b_im(feed_b_r.im),
      .o_p_re(z_re),
      .o_p_im(z_im)
  );

  // Antenna sum
  logic signed [ZSUM_W-1:0] zsum_re_r;
  logic signed [ZSUM_W-1:0] zsum_im_r;

  always_ff @(posedge i_clk) begin
    if (solve_r[PROD_FIRST]) begin
      zsum_re_r <= ZSUM_W'(z_re);
      zsum_im_r <= ZSUM_W'(z_im);
    end else begin
      zsum_re_r <= zsum_re_r + ZSUM_W'(z_re);
      zsum_im_r <= zsum_im_r + ZSUM_W'(z_im);
    end
  end

  // Leading bit of the larger part
  logic [ZSUM_W-1:0] zsum_bits;
  logic [POS_W-1:0] lead_pos;
  logic [POS_W-1:0] lead_pos_r;
  logic signed [ZSUM_W-1:0] norm_re_r;
  logic signed [ZSUM_W-1:0] norm_im_r;

  assign zsum_bits = unsigned'(zsum_re_r[ZSUM_W-1] ? ~zsum_re_r : zsum_re_r)
      | unsigned'(zsum_im_r[ZSUM_W-1] ? ~zsum_im_r : zsum_im_r);

  always_comb begin
    lead_pos = POS_W'(NORM_W - 2);
    for (int unsigned b = 0; b < ZSUM_W; b++) begin
      if (zsum_bits[b]) begin
        lead_pos = POS_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_pos_r <= lead_pos;
    norm_re_r  <= zsum_re_r;
    norm_im_r  <= zsum_im_r;
  end

  // Scale so the leading bit sits just below the sign of the CORDIC input
  logic signed [NORM_W-1:0] angle_x_r;
  logic signed [NORM_W-1:0] angle_y_r;

  always_ff @(posedge i_clk) begin
    if (lead_pos_r >= POS_W'(NORM_W - 2)) begin
      angle_x_r <= NORM_W'(norm_re_r >>> (lead_pos_r - POS_W'(NORM_W - 2)));
      angle_y_r <= NORM_W'(norm_im_r >>> (lead_pos_r - POS_W'(NORM_W - 2)));
    end else begin
      angle_x_r <= NORM_W'(norm_re_r <<< (POS_W'(NORM_W - 2) - lead_pos_r));
      angle_y_r <= NORM_W'(norm_im_r <<< (POS_W'(NORM_W - 2) - lead_pos_r));
    end
  end

  logic angle_valid;
  wire [NORM_W:0] unused_angle_mag;
  logic signed [ANGLE_W-1:0] fine_angle;

  ane_cordic_vec #(
      .IN_W(NORM_W),
      .ITER(ANGLE_ITER)
  ) u_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(solve_r[ANGLE_START]),
      .i_x    (angle_x_r),
      .i_y    (angle_y_r),
      .o_valid(angle_valid),
      .o_mag  (unused_angle_mag),
      .o_angle(fine_angle)
  );

  // Resolve the fine CFO around the coarse one, within half a tone
  logic [NCO_W-1:0] fine_cfo;
  logic [NCO_W-1:0] cfo_diff_r;

  assign fine_cfo = unsigned'(NCO_W'(fine_angle))
      << (NCO_SHIFT_W'(NCO_W - ANGLE_W) - NCO_SHIFT_W'(log2_n));

  always_ff @(posedge i_clk) begin
    cfo_diff_r <= fine_cfo - i_hyp_cfo;
  end

  assign o_offset = unsigned'(signed'(cfo_diff_r << log2_n) >>> log2_n);

  // Assertions
`ifndef SYNTHESIS
  a_angle_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_valid |-> solve_r[SOLVE_LAT-2])
  else $error("ane_fine_cfo: angle out of step with the solve pipe");
`endif

endmodule
