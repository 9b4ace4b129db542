// Single-delay-feedback butterfly for the four antenna lanes. In the first
// half of each 2*DELAY block the input goes into the delay line and the stored
// differences leave, and in the second half the stage puts out the sums and
// stores the differences. A ROTATE stage also multiplies the last quarter of
// its 4*DELAY block by -j, the trivial twiddle of a radix-2^2 pair. The stage
// moves only on i_valid.
module ane_fft_bfly
  import ane_fft_pkg::*;
#(
    parameter int unsigned DELAY = 1,
    parameter bit ROTATE = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [FFT_POS_W-1:0] i_size_mask,
    input  logic                       i_scale,
    input  logic                       i_valid,
    input  logic       [FFT_POS_W-1:0] i_pos,
    input  fft_lanes_t                 i_data,
    output logic                       o_valid,
    output logic       [FFT_POS_W-1:0] o_pos,
    output fft_lanes_t                 o_data
);

  localparam int unsigned LOG_DELAY = $clog2(DELAY);
  localparam int unsigned RAM_MIN_DELAY = 16;
  localparam int unsigned WIDE_W = FFT_DATA_W + 2;
  localparam int unsigned LINE_W = $bits(fft_lanes_t);
  localparam int unsigned SPLIT_MIN_DELAY = 256;
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned GROUP_W = (DELAY >= SPLIT_MIN_DELAY) ? MACRO_W : LINE_W;
  localparam int unsigned LINE_GROUPS = (LINE_W + GROUP_W - 1) / GROUP_W;
  localparam logic signed [WIDE_W-1:0] DATA_MAX = WIDE_W'((1 << (FFT_DATA_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] DATA_MIN = -WIDE_W'(1 << (FFT_DATA_W - 1));

  logic                       second_half;
  logic                       rotate;
  fft_lanes_t                 head;
  fft_lanes_t                 line_in;
  fft_lanes_t                 sum_out;
  logic                       valid_r;
  logic       [FFT_POS_W-1:0] pos_r;
  fft_lanes_t                 data_r;

  // Halve when asked, then saturate. The caller adds the rounding bit into its
  // own sum as a carry-in, so the stage has one adder in series, not two.
  function automatic logic signed [FFT_DATA_W-1:0] fit(input logic signed [WIDE_W-1:0] value,
                                                       input logic halve);
    logic signed [WIDE_W-1:0] scaled;
    scaled = halve ? value >>> 1 : value;
    if (scaled > DATA_MAX) begin
      return signed'(DATA_MAX[FFT_DATA_W-1:0]);
    end else if (scaled < DATA_MIN) begin
      return signed'(DATA_MIN[FFT_DATA_W-1:0]);
    end
    return signed'(scaled[FFT_DATA_W-1:0]);
  endfunction

  // Block position
  assign second_half = i_pos[LOG_DELAY];
  if (ROTATE && (LOG_DELAY + 1 < FFT_POS_W)) begin : g_rotate
    assign rotate = i_pos[LOG_DELAY+1] && i_pos[LOG_DELAY];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // Butterflies
  for (genvar lane = 0; lane < ane_pkg::N_ANT; lane++) begin : g_lane
    logic signed [WIDE_W-1:0] a_re;
    logic signed [WIDE_W-1:0] a_im;
    logic signed [WIDE_W-1:0] b_re;
    logic signed [WIDE_W-1:0] b_im;
    logic signed [WIDE_W-1:0] round_in;
    logic signed [WIDE_W-1:0] sum_re;
    logic signed [WIDE_W-1:0] sum_im;
    logic signed [WIDE_W-1:0] diff_re;
    logic signed [WIDE_W-1:0] diff_im;

    assign a_re = WIDE_W'(head[lane].re);
    assign a_im = WIDE_W'(head[lane].im);
    assign b_re = WIDE_W'(i_data[lane].re);
    assign b_im = WIDE_W'(i_data[lane].im);
    assign round_in = WIDE_W'(i_scale);

    // Times -j folded into the add and subtract, so no negation sits in series
    always_comb begin
      if (rotate) begin
        sum_re  = a_re + b_im + round_in;
        sum_im  = a_im - b_re + round_in;
        diff_re = a_re - b_im + round_in;
        diff_im = a_im + b_re + round_in;
      end else begin
        sum_re  = a_re + b_re + round_in;
        sum_im  = a_im + b_im + round_in;
        diff_re = a_re - b_re + round_in;
        diff_im = a_im - b_im + round_in;
      end
    end

    assign sum_out[lane].re = fit(sum_re, i_scale);
    assign sum_out[lane].im = fit(sum_im, i_scale);
    assign line_in[lane].re = second_half ? fit(diff_re, i_scale) : i_data[lane].re;
    assign line_in[lane].im = second_half ? fit(diff_im, i_scale) : i_data[lane].im;
  end

  // Delay line
  if (DELAY >= RAM_MIN_DELAY) begin : g_ram_line
    logic [LINE_W-1:0] line_in_bits;
    logic [LINE_W-1:0] head_bits;

    assign line_in_bits = LINE_W'(line_in);
    assign head = fft_lanes_t'(head_bits);

    // A long line is split into column groups of one macro width, each with
    // its own copy of the pointers, because one read address driving every
    // macro of the line missed the clock. The copies carry keep so that
    // synthesis does not join them again.
    for (genvar g = 0; g < LINE_GROUPS; g++) begin : g_group
      localparam int unsigned LSB = g * GROUP_W;
      localparam int unsigned WIDTH = (LINE_W - LSB < GROUP_W) ? LINE_W - LSB : GROUP_W;

      logic [LOG_DELAY-1:0] ptr_r;
      logic [LOG_DELAY-1:0] ptr_inc_r;
      logic [LOG_DELAY-1:0] ptr_nxt;

      // Read one entry ahead so the head is ready when the next sample comes.
      assign ptr_nxt = i_valid ? ptr_inc_r : ptr_r;

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ptr_r <= '0;
          ptr_inc_r <= LOG_DELAY'(1);
        end else begin
          ptr_r <= ptr_nxt;
          ptr_inc_r <= ptr_nxt + 1'b1;
        end
      end

      // Reads wait for the end of reset, before which the pointer is unknown.
      ane_ram_1r1w #(
          .DEPTH(DELAY),
          .WIDTH(WIDTH)
      ) u_line (
          .i_clk    (i_clk),
          .i_wr_en  (i_valid),
          .i_wr_addr(ptr_r),
          .i_wr_data(line_in_bits[LSB+:WIDTH]),
          .i_rd_en  (i_rst_n),
          .i_rd_addr(ptr_nxt),
          .o_rd_data(head_bits[LSB+:WIDTH])
      );
    end
  end else begin : g_flop_line
    fft_lanes_t line_r[DELAY];

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        line_r[0] <= line_in;
        for (int unsigned i = 1; i < DELAY; i++) begin
          line_r[i] <= line_r[i-1];
        end
      end
    end

    assign head = line_r[DELAY-1];
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pos_r  <= (i_pos - FFT_POS_W'(DELAY)) & i_size_mask;
      data_r <= second_half ? sum_out : head;
    end
  end

  assign o_valid = valid_r;
  assign o_pos   = pos_r;
  assign o_data  = data_r;

  // Assertions
`ifndef SYNTHESIS
  a_pos_in_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((i_pos & ~i_size_mask) == '0))
  else $error("ane_fft_bfly: position %0d outside the FFT size", i_pos);

  if (DELAY >= RAM_MIN_DELAY) begin : g_ram_checks
    a_no_read_of_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> (g_ram_line.g_group[0].ptr_nxt != g_ram_line.g_group[0].ptr_r))
    else $error("ane_fft_bfly: head read from the entry being written");

    for (genvar g = 1; g < LINE_GROUPS; g++) begin : g_group_checks
      a_pointers_in_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_ram_line.g_group[g].ptr_r == g_ram_line.g_group[0].ptr_r
          && g_ram_line.g_group[g].ptr_inc_r == g_ram_line.g_group[0].ptr_inc_r)
      else $error("ane_fft_bfly: pointer copy %0d out of step", g);
    end
  end
`endif

endmodule
