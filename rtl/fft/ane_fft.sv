// Four-antenna two-path FFT of 512, 1024 or 2048 points. Each cycle takes the
// window samples x[n] and x[n + N/2], which a radix-2 stage splits into a sum
// and a turned difference. Two SDF cores of N/2 points, instances of one
// module driven by one position count, turn them into the even and the odd
// bins, so bins 2k and 2k + 1 leave together with k in bit-reversed order, as
// DFT(x) / 2^S. Each symbol's tag waits in a small FIFO until its first pair
// comes out, which is also where dummy symbols are dropped.
module ane_fft
  import ane_pkg::*;
  import ane_fft_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  carrier_t i_carrier,
    input  fft_in_t  i_in,
    output fft_out_t o_out
);

  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_ENTRY_W = $bits(tag_t) + 1;
  localparam int unsigned WHOLE_W = FFT_DATA_W - FFT_FRAC_W;
  localparam logic signed [WHOLE_W-1:0] BIN_MAX = WHOLE_W'((1 << (BIN_W - 1)) - 1);
  localparam logic signed [WHOLE_W-1:0] BIN_MIN = -WHOLE_W'(1 << (BIN_W - 1));

  typedef struct packed {
    logic dummy;
    tag_t tag;
  } tag_entry_t;

  bw_e                                  bw_r;
  logic                                 size_change_r;
  logic       [         FFT_LOG2_W-1:0] log2n_r;
  logic       [         FFT_LOG2_W-1:0] core_log2n_r;
  logic       [         FFT_LOG2_W-1:0] scale_log2_r;
  logic       [          FFT_POS_W-1:0] size_mask_r;
  fft_in_t                              in_r;
  logic       [          FFT_POS_W-1:0] in_pos_r;
  fft_lanes_t                           in_lower;
  fft_lanes_t                           in_upper;
  logic                                 split_valid;
  logic       [          FFT_POS_W-1:0] split_pos;
  fft_lanes_t                           split_data     [2];
  logic                                 core_valid     [2];
  logic       [          FFT_POS_W-1:0] core_pos       [2];
  fft_lanes_t                           core_data      [2];
  logic                                 sdf_valid;
  logic       [          FFT_POS_W-1:0] sdf_pos;
  logic                                 tag_rst_n;
  logic                                 tag_push;
  logic                                 tag_push_ready;
  tag_entry_t                           tag_push_entry;
  logic                                 tag_valid;
  logic                                 tag_pop;
  tag_entry_t                           tag_head;
  logic       [$clog2(TAG_DEPTH+1)-1:0] tag_level;
  logic                                 frame_start;
  logic                                 frame_real_r;
  logic                                 frame_real;
  tag_t                                 frame_tag_r;
  tag_t                                 frame_tag;
  logic       [          FFT_POS_W-1:0] pair_rev;
  fft_out_t                             out_r;

  // Bins drop the fraction bits with rounding half up, then saturate to 16 bits
  function automatic logic signed [BIN_W-1:0] saturate(input logic signed [FFT_DATA_W-1:0] value);
    logic signed [FFT_DATA_W:0] rounded;
    logic signed [   WHOLE_W:0] whole;
    rounded = (FFT_DATA_W + 1)'(value) + (FFT_DATA_W + 1)'(1 << (FFT_FRAC_W - 1));
    whole   = (WHOLE_W + 1)'(rounded >>> FFT_FRAC_W);
    if (whole > (WHOLE_W + 1)'(BIN_MAX)) begin
      return signed'(BIN_MAX[BIN_W-1:0]);
    end else if (whole < (WHOLE_W + 1)'(BIN_MIN)) begin
      return signed'(BIN_MIN[BIN_W-1:0]);
    end
    return signed'(whole[BIN_W-1:0]);
  endfunction

  // All four lanes run whatever the antenna mask
  wire unused_mask;

  assign unused_mask = ^{i_carrier.ant_mask, tag_level, core_valid[1], core_pos[1]};

  // Size, changed only while idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bw_r <= BW_80;
      size_change_r <= 1'b1;
      log2n_r <= fft_log2(BW_80);
      core_log2n_r <= fft_log2(BW_80) - 1'b1;
      scale_log2_r <= fft_scale(BW_80);
      size_mask_r <= FFT_POS_W'((fft_size(BW_80) >> 1) - 1'b1);
    end else begin
      bw_r <= i_carrier.bw;
      size_change_r <= (i_carrier.bw != bw_r);
      log2n_r <= fft_log2(i_carrier.bw);
      core_log2n_r <= fft_log2(i_carrier.bw) - 1'b1;
      scale_log2_r <= fft_scale(i_carrier.bw);
      size_mask_r <= FFT_POS_W'((fft_size(i_carrier.bw) >> 1) - 1'b1);
    end
  end

  // Input register and pair position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r.valid <= 1'b0;
    end else begin
      in_r.valid <= i_in.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_in.valid) begin
      in_r.first <= i_in.first;
      in_r.last  <= i_in.last;
      in_r.dummy <= i_in.dummy;
      in_r.s     <= i_in.s;
      in_r.tag   <= i_in.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || size_change_r) begin
      in_pos_r <= '0;
    end else if (in_r.valid) begin
      in_pos_r <= (in_pos_r + 1'b1) & size_mask_r;
    end
  end

  for (genvar lane = 0; lane < N_ANT; lane++) begin : g_in_lane
    assign in_lower[lane].re = FFT_DATA_W'(in_r.s[0][lane].re) <<< FFT_FRAC_W;
    assign in_lower[lane].im = FFT_DATA_W'(in_r.s[0][lane].im) <<< FFT_FRAC_W;
    assign in_upper[lane].re = FFT_DATA_W'(in_r.s[1][lane].re) <<< FFT_FRAC_W;
    assign in_upper[lane].im = FFT_DATA_W'(in_r.s[1][lane].im) <<< FFT_FRAC_W;
  end

  // Radix-2 split
  ane_fft_split u_split (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_log2n(log2n_r),
      .i_valid(in_r.valid),
      .i_pos  (in_pos_r),
      .i_lower(in_lower),
      .i_upper(in_upper),
      .o_valid(split_valid),
      .o_pos  (split_pos),
      .o_sum  (split_data[0]),
      .o_diff (split_data[1])
  );

  // Even-bin and odd-bin cores, in step because they share every control input
  for (genvar core = 0; core < 2; core++) begin : g_core
    ane_fft_sdf u_sdf (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_log2n     (core_log2n_r),
        .i_scale_log2(scale_log2_r),
        .i_size_mask (size_mask_r),
        .i_valid     (split_valid),
        .i_pos       (split_pos),
        .i_data      (split_data[core]),
        .o_valid     (core_valid[core]),
        .o_pos       (core_pos[core]),
        .o_data      (core_data[core])
    );
  end

  assign sdf_valid = core_valid[0];
  assign sdf_pos = core_pos[0];

  // Tags of the symbols in flight
  assign tag_rst_n = i_rst_n && !size_change_r;
  assign tag_push = in_r.valid && in_r.first;
  assign tag_push_entry = '{dummy: in_r.dummy, tag: in_r.tag};
  assign frame_start = sdf_valid && (sdf_pos == '0);
  assign tag_pop = frame_start && tag_valid;

  ane_fifo #(
      .WIDTH(TAG_ENTRY_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(tag_rst_n),
      .i_valid(tag_push),
      .o_ready(tag_push_ready),
      .i_data (tag_push_entry),
      .o_valid(tag_valid),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_level(tag_level)
  );

  // Symbol leaving the pipeline
  assign frame_real = frame_start ? (tag_valid && !tag_head.dummy) : frame_real_r;
  assign frame_tag  = frame_start ? tag_head.tag : frame_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || size_change_r) begin
      frame_real_r <= 1'b0;
    end else if (frame_start) begin
      frame_real_r <= tag_valid && !tag_head.dummy;
    end else if (sdf_valid && (sdf_pos == size_mask_r)) begin
      frame_real_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_start) begin
      frame_tag_r <= tag_head.tag;
    end
  end

  // Natural pair index of a bit-reversed position
  always_comb begin
    for (int unsigned i = 0; i < FFT_POS_W; i++) begin
      pair_rev[i] = sdf_pos[FFT_POS_W-1-i];
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
    end else begin
      out_r.valid <= sdf_valid && frame_real;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sdf_valid) begin
      out_r.pair <= pair_rev >> (FFT_LOG2_W'(FFT_CORE_LOG2_MAX) - core_log2n_r);
      out_r.last <= (sdf_pos == size_mask_r);
      out_r.tag  <= frame_tag;
      for (int unsigned core = 0; core < 2; core++) begin
        for (int unsigned lane = 0; lane < N_ANT; lane++) begin
          out_r.y[core][lane].re <= saturate(core_data[core][lane].re);
          out_r.y[core][lane].im <= saturate(core_data[core][lane].im);
        end
      end
    end
  end

  assign o_out = out_r;

  // Assertions
`ifndef SYNTHESIS
  a_first_at_position_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.valid |-> (in_r.first == (in_pos_r == '0)))
  else $error("ane_fft: first flag at pair %0d", in_pos_r);

  a_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.valid |-> (in_r.last == (in_pos_r == size_mask_r)))
  else $error("ane_fft: last flag at pair %0d", in_pos_r);

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push |-> tag_push_ready)
  else $error("ane_fft: tag FIFO full");

  a_cores_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (core_valid[0] == core_valid[1]) && (!core_valid[0] || core_pos[0] == core_pos[1]))
  else $error("ane_fft: the two cores left step");

  a_size_change_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_carrier.bw != bw_r) |-> (!in_r.valid && !sdf_valid && !frame_real_r))
  else $error("ane_fft: size changed with a symbol in flight");
`endif

endmodule
