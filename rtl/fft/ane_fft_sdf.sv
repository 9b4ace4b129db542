// Radix-2^2 SDF pipeline of 512, 1024 or 2048 points, four lanes wide. Eleven
// butterflies run from delay 1024 down to 1 with a twiddle multiplier after
// every second one, and smaller sizes enter further down the chain. Every
// sample carries its position in the symbol, which drives the control of each
// stage.
module ane_fft_sdf
  import ane_pkg::*;
  import ane_fft_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [FFT_LOG2_W-1:0] i_log2n,
    input  logic       [FFT_LOG2_W-1:0] i_scale_log2,
    input  logic       [ FFT_POS_W-1:0] i_size_mask,
    input  logic                        i_valid,
    input  logic       [ FFT_POS_W-1:0] i_pos,
    input  fft_lanes_t                  i_data,
    output logic                        o_valid,
    output logic       [ FFT_POS_W-1:0] o_pos,
    output fft_lanes_t                  o_data
);

  localparam int unsigned STAGES = FFT_LOG2_MAX;
  localparam int unsigned LOG2N_MAX = FFT_LOG2_MAX;

  // Stage s has delay 2^(10 - s). Even stages close a radix-2^2 pair and all but the last
  // are followed by a twiddle.
  logic                       bfly_in_valid [STAGES];
  logic       [FFT_POS_W-1:0] bfly_in_pos   [STAGES];
  fft_lanes_t                 bfly_in_data  [STAGES];
  logic                       bfly_out_valid[STAGES];
  logic       [FFT_POS_W-1:0] bfly_out_pos  [STAGES];
  fft_lanes_t                 bfly_out_data [STAGES];
  logic                       tw_out_valid  [STAGES];
  logic       [FFT_POS_W-1:0] tw_out_pos    [STAGES];
  fft_lanes_t                 tw_out_data   [STAGES];
  logic                       scale         [STAGES];

  // Entry point by size
  always_comb begin
    for (int unsigned s = 0; s < STAGES; s++) begin
      bfly_in_valid[s] = 1'b0;
      bfly_in_pos[s]   = '0;
      bfly_in_data[s]  = '0;
    end

    bfly_in_valid[0] = i_valid && (i_log2n == FFT_LOG2_W'(LOG2N_MAX));
    bfly_in_pos[0]   = i_pos;
    bfly_in_data[0]  = i_data;

    if (i_log2n == FFT_LOG2_W'(LOG2N_MAX)) begin
      bfly_in_valid[1] = tw_out_valid[0];
      bfly_in_pos[1]   = tw_out_pos[0];
      bfly_in_data[1]  = tw_out_data[0];
    end else begin
      bfly_in_valid[1] = i_valid && (i_log2n == FFT_LOG2_W'(LOG2N_MAX - 1));
      bfly_in_pos[1]   = i_pos;
      bfly_in_data[1]  = i_data;
    end

    if (i_log2n == FFT_LOG2_W'(LOG2N_MAX - 2)) begin
      bfly_in_valid[2] = i_valid;
      bfly_in_pos[2]   = i_pos;
      bfly_in_data[2]  = i_data;
    end else begin
      bfly_in_valid[2] = bfly_out_valid[1];
      bfly_in_pos[2]   = bfly_out_pos[1];
      bfly_in_data[2]  = bfly_out_data[1];
    end

    for (int unsigned s = 3; s < STAGES; s++) begin
      if (s % 2 == 1) begin
        bfly_in_valid[s] = tw_out_valid[s-1];
        bfly_in_pos[s]   = tw_out_pos[s-1];
        bfly_in_data[s]  = tw_out_data[s-1];
      end else begin
        bfly_in_valid[s] = bfly_out_valid[s-1];
        bfly_in_pos[s]   = bfly_out_pos[s-1];
        bfly_in_data[s]  = bfly_out_data[s-1];
      end
    end
  end

  // The last i_scale_log2 stages halve, so the early ones keep every bit of a small signal.
  always_comb begin
    for (int unsigned s = 0; s < STAGES; s++) begin
      scale[s] = (s + 32'(i_scale_log2) >= STAGES);
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned DELAY = 1 << (STAGES - 1 - s);

    ane_fft_bfly #(
        .DELAY (DELAY),
        .ROTATE(s % 2 == 0 && s > 0)
    ) u_bfly (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_size_mask(i_size_mask),
        .i_scale    (scale[s]),
        .i_valid    (bfly_in_valid[s]),
        .i_pos      (bfly_in_pos[s]),
        .i_data     (bfly_in_data[s]),
        .o_valid    (bfly_out_valid[s]),
        .o_pos      (bfly_out_pos[s]),
        .o_data     (bfly_out_data[s])
    );

    if (s % 2 == 0 && s < STAGES - 1) begin : g_twiddle
      ane_fft_twiddle #(
          .DELAY(DELAY)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(bfly_out_valid[s]),
          .i_pos  (bfly_out_pos[s]),
          .i_data (bfly_out_data[s]),
          .o_valid(tw_out_valid[s]),
          .o_pos  (tw_out_pos[s]),
          .o_data (tw_out_data[s])
      );
    end else begin : g_no_twiddle
      assign tw_out_valid[s] = 1'b0;
      assign tw_out_pos[s]   = '0;
      assign tw_out_data[s]  = '0;
    end
  end

  assign o_valid = bfly_out_valid[STAGES-1];
  assign o_pos   = bfly_out_pos[STAGES-1];
  assign o_data  = bfly_out_data[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  a_supported_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_log2n >= FFT_LOG2_W'(LOG2N_MAX - 2) && i_log2n <= FFT_LOG2_W'(LOG2N_MAX)))
  else $error("ane_fft_sdf: unsupported size 2^%0d", i_log2n);
`endif

endmodule
