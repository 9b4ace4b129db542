// Circular buffer of the last 4096 samples of all antennas, with the
// absolute sample count, the live sample output, overflow detection and the
// input power. The buffer is two 1R1W halves chosen by count bit log2(N/2),
// which adding N/2 always flips, so the pair x[n], x[n + N/2] of a read
// comes from both halves at once and each half still has its write port free
// for the input.
module ane_ingress
  import ane_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  carrier_t                           i_carrier,
    input  logic                               i_s_tvalid,
    input  logic        [N_ANT*2*SAMPLE_W-1:0] i_s_tdata,
    output logic                               o_s_tready,
    output live_t                              o_live,
    output logic        [          SCNT_W-1:0] o_wr_cnt,
    input  logic                               i_rd_valid,
    input  logic        [          SCNT_W-1:0] i_rd_cnt,
    output logic                               o_rd_ready,
    output logic                               o_rd_data_valid,
    output ant12_pair_t                        o_rd_data,
    input  logic                               i_keep_valid,
    input  logic        [          SCNT_W-1:0] i_keep_cnt,
    input  logic                               i_wait_valid,
    input  logic        [          SCNT_W-1:0] i_wait_cnt,
    output logic                               o_overflow,
    output logic                               o_overflow_wait,
    input  logic                               i_rssi_latch,
    output logic                               o_rssi_valid,
    output logic        [          RSSI_W-1:0] o_rssi,
    input  logic                               i_loss_arm,
    input  logic        [    LOSS_SHIFT_W-1:0] i_loss_shift,
    output logic                               o_loss_check,
    output logic        [          SCNT_W-1:0] o_loss_cnt,
    output logic                               o_sig_loss
);

  localparam int unsigned SAMPLE_BITS = $bits(ant12_t);
  localparam int unsigned HALF_DEPTH = INGRESS_DEPTH / 2;
  localparam int unsigned HALF_AW = INGRESS_AW - 1;

  // Overflow fires this many samples before the buffer wraps onto the kept
  // sample, to cover the check's own two cycles and reads in flight
  localparam int unsigned OVERFLOW_MARGIN = 16;
  localparam int OVERFLOW_LIMIT = int'(INGRESS_DEPTH - OVERFLOW_MARGIN);

  typedef logic [INGRESS_AW-1:0] slot_t;
  typedef logic [HALF_AW-1:0] half_addr_t;

  // Half of a buffer slot, bit log2(N/2)
  function automatic logic slot_half(input logic [10:8] bits, input logic [3:0] log2n);
    case (log2n)
      4'd9:    return bits[8];
      4'd10:   return bits[9];
      default: return bits[10];
    endcase
  endfunction

  // Address inside the half, the slot without its half bit
  function automatic half_addr_t slot_addr(input slot_t slot, input logic [3:0] log2n);
    case (log2n)
      4'd9:    return {slot[11:9], slot[7:0]};
      4'd10:   return {slot[11:10], slot[8:0]};
      default: return {slot[11], slot[9:0]};
    endcase
  endfunction

  // Size
  logic  [3:0] log2n_r;
  slot_t       half_offset_r;

  // The size follows the carrier through reset, so it is right from the
  // first cycle after it
  always_ff @(posedge i_clk) begin
    log2n_r <= fft_log2(i_carrier.bw);
    half_offset_r <= slot_t'(fft_size(i_carrier.bw) >> 1);
  end

  // Ready
  // The input never stalls outside reset. Ready comes from a flop so that no
  // path runs from the reset pin to the port, so it falls one cycle into reset
  // and rises one cycle after it.
  logic s_tready_r;
  logic rd_ready_r;
  logic sample_accept;
  logic rd_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_tready_r <= 1'b0;
      rd_ready_r <= 1'b0;
    end else begin
      s_tready_r <= 1'b1;
      rd_ready_r <= 1'b1;
    end
  end

  assign o_s_tready = s_tready_r;
  assign o_rd_ready = rd_ready_r;
  assign sample_accept = i_s_tvalid && s_tready_r;
  assign rd_accept = i_rd_valid && rd_ready_r;

  // Sample count
  logic [SCNT_W-1:0] in_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cnt_r <= '0;
    end else if (sample_accept) begin
      in_cnt_r <= in_cnt_r + 1'b1;
    end
  end

  // Live samples
  logic                    live_valid_r;
  logic   [INGRESS_AW-1:0] live_cnt_r;
  ant12_t                  live_samples_r;

  // Copies for the sync units and the power squares, because synthesis
  // leaves these wide nets unbuffered and one register behind them all missed
  // the clock before layout. keep stops synthesis from joining the copies.
  (* keep *)logic   [    SCNT_W-1:0] out_cnt_r;
  (* keep *)ant12_t                  out_samples_r;
  (* keep *)ant12_t                  power_samples_r;
  logic   [    SCNT_W-1:0] power_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
    end else begin
      live_valid_r <= sample_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_accept) begin
      live_cnt_r <= in_cnt_r[INGRESS_AW-1:0];
      live_samples_r <= ant12_t'(i_s_tdata);
      out_cnt_r <= in_cnt_r;
      out_samples_r <= ant12_t'(i_s_tdata);
      power_samples_r <= ant12_t'(i_s_tdata);
      power_cnt_r <= in_cnt_r;
    end
  end

  assign o_live = '{valid: live_valid_r, cnt: out_cnt_r, s: out_samples_r};

  // Write, one cycle after acceptance
  logic                    wr_half;
  half_addr_t              wr_addr;
  logic       [SCNT_W-1:0] wr_cnt_r;

  assign wr_half = slot_half(live_cnt_r[10:8], log2n_r);
  assign wr_addr = slot_addr(live_cnt_r[INGRESS_AW-1:0], log2n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_cnt_r <= '0;
    end else if (live_valid_r) begin
      wr_cnt_r <= wr_cnt_r + 1'b1;
    end
  end

  assign o_wr_cnt = wr_cnt_r;

  // Read stage 1, both slots of the pair
  logic       s1_valid_r;
  slot_t      s1_first_r;
  slot_t      s1_second_r;
  logic       s1_first_half;
  half_addr_t rd_addr       [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= rd_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      s1_first_r  <= i_rd_cnt[INGRESS_AW-1:0];
      s1_second_r <= i_rd_cnt[INGRESS_AW-1:0] + half_offset_r;
    end
  end

  assign s1_first_half = slot_half(s1_first_r[10:8], log2n_r);

  always_comb begin
    rd_addr[0] = slot_addr(s1_first_r, log2n_r);
    rd_addr[1] = slot_addr(s1_second_r, log2n_r);
    if (s1_first_half) begin
      rd_addr[0] = slot_addr(s1_second_r, log2n_r);
      rd_addr[1] = slot_addr(s1_first_r, log2n_r);
    end
  end

  // Halves
  ant12_t ram_rdata[2];

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic [SAMPLE_BITS-1:0] rdata;

    ane_ram_1r1w #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(SAMPLE_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (live_valid_r && (int'(wr_half) == half)),
        .i_wr_addr(wr_addr),
        .i_wr_data(SAMPLE_BITS'(live_samples_r)),
        .i_rd_en  (s1_valid_r),
        .i_rd_addr(rd_addr[half]),
        .o_rd_data(rdata)
    );

    assign ram_rdata[half] = ant12_t'(rdata);
  end

  // Read stage 2, back into pair order
  logic        s2_valid_r;
  logic        s2_swap_r;
  logic        rd_data_valid_r;
  ant12_pair_t rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      rd_data_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      rd_data_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_swap_r <= s1_first_half;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      rd_data_r[0] <= s2_swap_r ? ram_rdata[1] : ram_rdata[0];
      rd_data_r[1] <= s2_swap_r ? ram_rdata[0] : ram_rdata[1];
    end
  end

  assign o_rd_data_valid = rd_data_valid_r;
  assign o_rd_data = rd_data_r;

  // Distance from the kept sample to the next input sample
  logic signed [SCNT_W-1:0] keep_distance_r;
  logic signed [SCNT_W-1:0] wait_distance_r;
  logic                     keep_check_r;
  logic                     wait_check_r;
  logic                     keep_over;
  logic                     wait_over;
  logic                     keep_over_r;
  logic                     wait_over_r;
  logic                     overflow_r;
  logic                     overflow_wait_r;

  always_ff @(posedge i_clk) begin
    keep_distance_r <= signed'(in_cnt_r - i_keep_cnt);
    wait_distance_r <= signed'(in_cnt_r - i_wait_cnt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_check_r <= 1'b0;
      wait_check_r <= 1'b0;
    end else begin
      keep_check_r <= i_keep_valid;
      wait_check_r <= i_wait_valid;
    end
  end

  assign keep_over = keep_check_r && (keep_distance_r >= OVERFLOW_LIMIT);
  assign wait_over = wait_check_r && (wait_distance_r >= OVERFLOW_LIMIT);

  // Pulse on the first cycle over the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_over_r <= 1'b0;
      wait_over_r <= 1'b0;
      overflow_r <= 1'b0;
      overflow_wait_r <= 1'b0;
    end else begin
      keep_over_r <= keep_over;
      wait_over_r <= wait_over;
      overflow_r <= keep_over && !keep_over_r;
      overflow_wait_r <= wait_over && !wait_over_r;
    end
  end

  assign o_overflow = overflow_r;
  assign o_overflow_wait = overflow_wait_r;

  // Power, RSSI and signal loss
  ane_ingress_power u_power (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_carrier   (i_carrier),
      .i_valid     (live_valid_r),
      .i_cnt       (power_cnt_r),
      .i_samples   (power_samples_r),
      .i_rssi_latch(i_rssi_latch),
      .o_rssi_valid(o_rssi_valid),
      .o_rssi      (o_rssi),
      .i_loss_arm  (i_loss_arm),
      .i_loss_shift(i_loss_shift),
      .o_loss_check(o_loss_check),
      .o_loss_cnt  (o_loss_cnt),
      .o_sig_loss  (o_sig_loss)
  );

  // Assertions
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_tready && !o_rd_ready)
  else $error("ane_ingress: ready high in reset");

  a_halves_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> (slot_half(
      s1_first_r[10:8], log2n_r
  ) != slot_half(
      s1_second_r[10:8], log2n_r
  )))
  else $error("ane_ingress: both samples of a pair in one half");

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && rd_accept |-> ##INGRESS_RD_LAT o_rd_data_valid)
  else $error("ane_ingress: read data not %0d cycles after the request", INGRESS_RD_LAT);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> (signed'(o_wr_cnt - i_rd_cnt - SCNT_W'(half_offset_r)) > 0))
  else
    $error(
        "ane_ingress: read of pair %0d, second sample not yet written (%0d)", i_rd_cnt, o_wr_cnt
    );

  a_read_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> (signed'(o_wr_cnt - i_rd_cnt) <= int'(INGRESS_DEPTH - 2)))
  else $error("ane_ingress: read of sample %0d, already overwritten (%0d)", i_rd_cnt, o_wr_cnt);

  a_overflow_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_overflow |=> !o_overflow)
  else $error("ane_ingress: overflow longer than a pulse");
`endif

endmodule
