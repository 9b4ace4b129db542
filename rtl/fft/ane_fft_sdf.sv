// Radix-2^2 SDF pipeline of 256, 512 or 1024 points, four lanes wide. Ten
// butterflies run from delay 512 down to 1 with a twiddle multiplier after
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

  localparam int unsigned STAGES = FFT_CORE_LOG2_MAX;
  localparam int unsigned LOG2N_MIN = STAGES - 2;

  // Stage s has delay 2^(STAGES - 1 - s). A stage of even log2 delay closes a
  // radix-2^2 pair, and all but the last are followed by a twiddle.
  function automatic bit closes_pair(input int unsigned s);
    return ((STAGES - 1 - s) % 2 == 0) && (s > 0);
  endfunction

  function automatic bit has_twiddle(input int unsigned s);
    return ((STAGES - 1 - s) % 2 == 0) && (s < STAGES - 1);
  endfunction

  logic                       bfly_in_valid [STAGES];
  logic       [FFT_POS_W-1:0] bfly_in_pos   [STAGES];
  fft_lanes_t                 bfly_in_data  [STAGES];
  logic                       bfly_out_valid[STAGES];
  logic       [FFT_POS_W-1:0] bfly_out_pos  [STAGES];
  fft_lanes_t                 bfly_out_data [STAGES];
  logic                       stage_valid   [STAGES];
  logic       [FFT_POS_W-1:0] stage_pos     [STAGES];
  fft_lanes_t                 stage_data    [STAGES];
  logic                       entry         [STAGES];
  logic                       scale         [STAGES];

  // The last i_scale_log2 stages halve, so the early ones keep every bit of a small signal.
  always_comb begin
    for (int unsigned s = 0; s < STAGES; s++) begin
      scale[s] = (s + 32'(i_scale_log2) >= STAGES);
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned DELAY = 1 << (STAGES - 1 - s);

    // Entry point by size
    if (s <= STAGES - LOG2N_MIN) begin : g_entry
      assign entry[s] = (i_log2n == FFT_LOG2_W'(STAGES - s));
    end else begin : g_no_entry
      assign entry[s] = 1'b0;
    end

    if (s == 0) begin : g_first
      assign bfly_in_valid[s] = i_valid && entry[s];
      assign bfly_in_pos[s]   = i_pos;
      assign bfly_in_data[s]  = i_data;
    end else begin : g_chain
      assign bfly_in_valid[s] = entry[s] ? i_valid : stage_valid[s-1];
      assign bfly_in_pos[s]   = entry[s] ? i_pos : stage_pos[s-1];
      assign bfly_in_data[s]  = entry[s] ? i_data : stage_data[s-1];
    end

    ane_fft_bfly #(
        .DELAY (DELAY),
        .ROTATE(closes_pair(s))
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

    if (has_twiddle(s)) begin : g_twiddle
      ane_fft_twiddle #(
          .DELAY(DELAY)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(bfly_out_valid[s]),
          .i_pos  (bfly_out_pos[s]),
          .i_data (bfly_out_data[s]),
          .o_valid(stage_valid[s]),
          .o_pos  (stage_pos[s]),
          .o_data (stage_data[s])
      );
    end else begin : g_no_twiddle
      assign stage_valid[s] = bfly_out_valid[s];
      assign stage_pos[s]   = bfly_out_pos[s];
      assign stage_data[s]  = bfly_out_data[s];
    end
  end

  assign o_valid = stage_valid[STAGES-1];
  assign o_pos   = stage_pos[STAGES-1];
  assign o_data  = stage_data[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  a_supported_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_log2n >= FFT_LOG2_W'(LOG2N_MIN) && i_log2n <= FFT_LOG2_W'(STAGES)))
  else $error("ane_fft_sdf: unsupported size 2^%0d", i_log2n);

  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(
      {entry[0], entry[1], entry[2]}
  ))
  else $error("ane_fft_sdf: no single entry stage for size 2^%0d", i_log2n);
`endif

endmodule
