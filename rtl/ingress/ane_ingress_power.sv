// Input power, RSSI and signal-loss detection of the ingress buffer. Each
// sample's power, summed over the active antennas, is accumulated in eight
// sub-blocks of N/8 samples, and a running sum over the last eight complete
// sub-blocks gives the mean power over the last N samples. A latch copies
// that mean to the RSSI, and while the check is armed every sub-block
// boundary compares it with RSSI >> loss_shift. Each compare leaves with the
// count of the window's last sample, and the sequencer decides which windows
// count.
module ane_ingress_power
  import ane_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  carrier_t                    i_carrier,
    input  logic                        i_valid,
    input  logic     [      SCNT_W-1:0] i_cnt,
    input  ant12_t                      i_samples,
    input  logic                        i_rssi_latch,
    output logic                        o_rssi_valid,
    output logic     [            31:0] o_rssi,
    input  logic                        i_loss_arm,
    input  logic     [LOSS_SHIFT_W-1:0] i_loss_shift,
    output logic                        o_loss_check,
    output logic     [      SCNT_W-1:0] o_loss_cnt,
    output logic                        o_sig_loss
);

  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int unsigned ANT_POWER_W = SQUARE_W + 1;
  localparam int unsigned POWER_W = ANT_POWER_W + $unsigned($clog2(N_ANT));
  localparam int unsigned N_BLOCKS = 8;
  localparam int unsigned BLOCKS_LOG2 = $clog2(N_BLOCKS);
  localparam int unsigned SEEN_W = $clog2(N_BLOCKS + 1);
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned BLOCK_LOG2_MAX = FFT_LOG2_MAX - BLOCKS_LOG2;
  localparam int unsigned BLOCK_W = POWER_W + BLOCK_LOG2_MAX;
  localparam int unsigned WINDOW_W = POWER_W + FFT_LOG2_MAX;
  localparam int unsigned MEAN_W = POWER_W;
  localparam int unsigned BLOCK_CNT_W = BLOCK_LOG2_MAX;

  typedef logic [SQUARE_W-1:0] square_t;

  // Settings
  carrier_t                      carrier_r;
  logic                          clear;
  logic        [     LOG2_W-1:0] fft_log2_r;
  logic        [BLOCK_CNT_W-1:0] block_last_r;

  // Power pipeline
  // A square of a 12-bit value fits in 23 bits, so the sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ 2*SAMPLE_W-1:0] square_re       [   N_ANT];
  logic signed [ 2*SAMPLE_W-1:0] square_im       [   N_ANT];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          square_valid_r;
  square_t     [      N_ANT-1:0] square_re_r;
  square_t     [      N_ANT-1:0] square_im_r;
  logic                          ant_valid_r;
  logic        [ANT_POWER_W-1:0] ant_power_r     [   N_ANT];
  logic                          power_valid_r;
  logic        [    POWER_W-1:0] power_r;
  logic        [    POWER_W-1:0] power_sum;
  logic        [     SCNT_W-1:0] square_cnt_r;
  logic        [     SCNT_W-1:0] ant_cnt_r;
  logic        [     SCNT_W-1:0] power_cnt_r;

  // Sub-blocks and window
  logic        [BLOCK_CNT_W-1:0] block_cnt_r;
  logic        [     SCNT_W-1:0] block_end_r;
  logic        [    BLOCK_W-1:0] block_acc_r;
  logic        [    BLOCK_W-1:0] block_sum;
  logic                          block_done;
  logic        [    BLOCK_W-1:0] block_r         [N_BLOCKS];
  logic signed [      BLOCK_W:0] window_delta_r;
  logic                          window_update_r;
  logic                          window_ready_r;
  logic        [   WINDOW_W-1:0] window_sum_r;
  logic        [     SEEN_W-1:0] blocks_seen_r;
  logic                          window_full;
  logic        [     MEAN_W-1:0] window_mean;

  // RSSI and loss
  logic                          rssi_held_r;
  logic        [     MEAN_W-1:0] rssi_r;
  logic                          rssi_valid_r;
  logic                          check_r;
  logic        [     MEAN_W-1:0] check_mean_r;
  logic        [     MEAN_W-1:0] check_floor_r;
  logic                          loss_check_r;
  logic                          sig_loss_r;

  // Any change of the live settings restarts the averages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carrier_r <= '0;
      fft_log2_r <= LOG2_W'(FFT_LOG2_MAX);
      block_last_r <= '1;
    end else begin
      carrier_r <= i_carrier;
      fft_log2_r <= fft_log2(i_carrier.bw);
      block_last_r <= BLOCK_CNT_W'((fft_size(i_carrier.bw) >> BLOCKS_LOG2) - 1'b1);
    end
  end

  assign clear = (carrier_r != i_carrier);

  // Squares
  always_comb begin
    for (int a = 0; a < int'(N_ANT); a++) begin
      square_re[a] = i_samples[a].re * i_samples[a].re;
      square_im[a] = i_samples[a].im * i_samples[a].im;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < int'(N_ANT); a++) begin
      square_re_r[a] <= SQUARE_W'(unsigned'(square_re[a]));
      square_im_r[a] <= SQUARE_W'(unsigned'(square_im[a]));
    end
  end

  // Per-antenna power, masked
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < int'(N_ANT); a++) begin
      if (carrier_r.ant_mask[a]) begin
        ant_power_r[a] <= ANT_POWER_W'(square_re_r[a]) + ANT_POWER_W'(square_im_r[a]);
      end else begin
        ant_power_r[a] <= '0;
      end
    end
  end

  // Sum over antennas
  always_comb begin
    power_sum = '0;
    for (int a = 0; a < int'(N_ANT); a++) begin
      power_sum = power_sum + POWER_W'(ant_power_r[a]);
    end
  end

  always_ff @(posedge i_clk) begin
    power_r <= power_sum;
  end

  // Sample count beside the power
  always_ff @(posedge i_clk) begin
    square_cnt_r <= i_cnt;
    ant_cnt_r <= square_cnt_r;
    power_cnt_r <= ant_cnt_r;
  end

  // Last sample of the newest complete sub-block, held until the next one
  // ends at least N/8 samples later
  always_ff @(posedge i_clk) begin
    if (block_done) begin
      block_end_r <= power_cnt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      square_valid_r <= 1'b0;
      ant_valid_r <= 1'b0;
      power_valid_r <= 1'b0;
    end else begin
      square_valid_r <= i_valid;
      ant_valid_r <= square_valid_r;
      power_valid_r <= ant_valid_r;
    end
  end

  // Sub-block accumulation
  assign block_sum  = block_acc_r + BLOCK_W'(power_r);
  assign block_done = power_valid_r && (block_cnt_r == block_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      block_cnt_r <= '0;
      block_acc_r <= '0;
    end else if (power_valid_r) begin
      if (block_done) begin
        block_cnt_r <= '0;
        block_acc_r <= '0;
      end else begin
        block_cnt_r <= block_cnt_r + 1'b1;
        block_acc_r <= block_sum;
      end
    end
  end

  // Sliding window over the last eight sub-blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      for (int b = 0; b < int'(N_BLOCKS); b++) begin
        block_r[b] <= '0;
      end
      window_delta_r <= '0;
      window_update_r <= 1'b0;
      window_ready_r <= 1'b0;
      window_sum_r <= '0;
      blocks_seen_r <= '0;
    end else begin
      window_update_r <= block_done;
      window_ready_r  <= window_update_r;
      if (block_done) begin
        block_r[0] <= block_sum;
        for (int b = 1; b < int'(N_BLOCKS); b++) begin
          block_r[b] <= block_r[b-1];
        end
        window_delta_r <= signed'({1'b0, block_sum}) - signed'({1'b0, block_r[N_BLOCKS-1]});
        if (blocks_seen_r != SEEN_W'(N_BLOCKS)) begin
          blocks_seen_r <= blocks_seen_r + 1'b1;
        end
      end
      if (window_update_r) begin
        window_sum_r <= WINDOW_W'(unsigned'(signed'({1'b0, window_sum_r}) + (WINDOW_W + 1)'(window_delta_r)));
      end
    end
  end

  assign window_full = (blocks_seen_r == SEEN_W'(N_BLOCKS));
  assign window_mean = MEAN_W'(window_sum_r >> fft_log2_r);

  // RSSI latch
  always_ff @(posedge i_clk) begin
    if (i_rssi_latch) begin
      rssi_r <= window_mean;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      rssi_valid_r <= 1'b0;
      rssi_held_r  <= 1'b0;
    end else begin
      rssi_valid_r <= i_rssi_latch;
      if (i_rssi_latch) begin
        rssi_held_r <= 1'b1;
      end
    end
  end

  assign o_rssi_valid = rssi_valid_r;
  assign o_rssi = 32'(rssi_r);

  // Loss check on each new window
  always_ff @(posedge i_clk) begin
    check_mean_r  <= window_mean;
    check_floor_r <= rssi_r >> i_loss_shift;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      check_r <= 1'b0;
      loss_check_r <= 1'b0;
      sig_loss_r <= 1'b0;
    end else begin
      check_r <= window_ready_r && window_full && rssi_held_r && i_loss_arm;
      loss_check_r <= check_r && i_loss_arm;
      sig_loss_r <= check_r && i_loss_arm && (check_mean_r < check_floor_r);
    end
  end

  assign o_loss_check = loss_check_r;
  assign o_loss_cnt   = block_end_r;
  assign o_sig_loss   = sig_loss_r;

  // Assertions
`ifndef SYNTHESIS
  a_loss_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_sig_loss |=> !o_sig_loss)
  else $error("ane_ingress_power: signal loss longer than a pulse");

  // The sum is a signal so that the property sees sampled sub-blocks. A
  // function reads them after the edge and fails when a carrier change
  // clears them.
  logic [WINDOW_W-1:0] blocks_total;

  always_comb begin
    blocks_total = '0;
    for (int b = 0; b < int'(N_BLOCKS); b++) begin
      blocks_total = blocks_total + WINDOW_W'(block_r[b]);
    end
  end

  a_loss_with_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sig_loss |-> o_loss_check)
  else $error("ane_ingress_power: signal loss without its window compare");

  a_window_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !window_update_r |-> (window_sum_r == blocks_total))
  else $error("ane_ingress_power: window sum differs from its sub-blocks");
`endif

endmodule
