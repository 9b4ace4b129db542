// Circular buffer of the last 4096 samples of all antennas, with the
// absolute sample count, the live sample output, overflow detection and the
// input power. Two samples share a RAM word, so the one-port RAM has a free
// cycle between the reads of consecutive samples for the writes, which wait
// in a short queue. o_rd_ready drops for a cycle when that queue backs up.
module ane_ingress
  import ane_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  carrier_t                        i_carrier,
    input  logic                            i_s_tvalid,
    input  logic     [N_ANT*2*SAMPLE_W-1:0] i_s_tdata,
    output logic                            o_s_tready,
    output live_t                           o_live,
    output logic     [          SCNT_W-1:0] o_wr_cnt,
    input  logic                            i_rd_valid,
    input  logic     [          SCNT_W-1:0] i_rd_cnt,
    output logic                            o_rd_ready,
    output logic                            o_rd_data_valid,
    output ant12_t                          o_rd_data,
    input  logic                            i_keep_valid,
    input  logic     [          SCNT_W-1:0] i_keep_cnt,
    input  logic                            i_wait_valid,
    input  logic     [          SCNT_W-1:0] i_wait_cnt,
    output logic                            o_overflow,
    output logic                            o_overflow_wait,
    input  logic                            i_rssi_latch,
    output logic                            o_rssi_valid,
    output logic     [                31:0] o_rssi,
    input  logic                            i_loss_arm,
    input  logic     [                 3:0] i_loss_shift,
    output logic                            o_sig_loss
);

  localparam int unsigned SAMPLE_BITS = $bits(ant12_t);
  localparam int unsigned WORD_W = 2 * SAMPLE_BITS;
  localparam int unsigned N_WORDS = INGRESS_DEPTH / 2;
  localparam int unsigned WORD_AW = INGRESS_AW - 1;
  localparam int unsigned WORD_CNT_W = SCNT_W - 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // Overflow fires this many samples before the buffer wraps onto the kept
  // sample, to cover the check's own two cycles and reads in flight
  localparam int unsigned OVERFLOW_MARGIN = 16;
  localparam int OVERFLOW_LIMIT = int'(INGRESS_DEPTH - OVERFLOW_MARGIN);

  typedef logic [WORD_W-1:0] word_t;

  // Input side
  logic                          sample_accept;
  logic        [     SCNT_W-1:0] in_cnt_r;
  ant12_t                        even_sample_r;
  logic                          live_valid_r;
  logic        [     SCNT_W-1:0] live_cnt_r;
  ant12_t                        live_samples_r;

  // Write queue
  logic                          queue_push;
  logic                          queue_pop;
  word_t                         queue_r         [QUEUE_DEPTH];
  logic        [   QUEUE_AW-1:0] queue_head_r;
  logic        [   QUEUE_AW-1:0] queue_tail_r;
  logic        [QUEUE_CNT_W-1:0] queue_count_r;
  logic        [QUEUE_CNT_W-1:0] queue_count_nxt;
  logic        [ WORD_CNT_W-1:0] ram_words_r;

  // Read pipeline
  logic                          rd_accept;
  logic                          rd_ready_r;
  logic                          s1_valid_r;
  logic        [     SCNT_W-1:0] s1_cnt_r;
  logic        [ WORD_CNT_W-1:0] s1_word;
  logic                          last_valid_r;
  logic        [ WORD_CNT_W-1:0] last_word_r;
  logic                          s1_miss;
  logic                          s2_valid_r;
  logic                          s2_odd_r;
  logic                          s2_read_r;
  word_t                         ram_rdata;
  word_t                         hold_r;
  word_t                         s2_word;
  logic                          rd_data_valid_r;
  ant12_t                        rd_data_r;

  // RAM port
  logic                          ram_en;
  logic                          ram_we;
  logic        [    WORD_AW-1:0] ram_addr;

  // Overflow
  logic signed [     SCNT_W-1:0] keep_distance_r;
  logic signed [     SCNT_W-1:0] wait_distance_r;
  logic                          keep_check_r;
  logic                          wait_check_r;
  logic                          keep_over;
  logic                          wait_over;
  logic                          keep_over_r;
  logic                          wait_over_r;
  logic                          overflow_r;
  logic                          overflow_wait_r;
  logic                          s_tready_r;

  // Ready
  // The input never stalls outside reset. Ready comes from a flop so that no
  // path runs from the reset pin to the port, so it falls one cycle into reset
  // and rises one cycle after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_tready_r <= 1'b0;
    end else begin
      s_tready_r <= 1'b1;
    end
  end

  assign o_s_tready = s_tready_r;
  assign sample_accept = i_s_tvalid && s_tready_r;

  // Sample count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cnt_r <= '0;
    end else if (sample_accept) begin
      in_cnt_r <= in_cnt_r + 1'b1;
    end
  end

  // Live samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
    end else begin
      live_valid_r <= sample_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_accept) begin
      live_cnt_r <= in_cnt_r;
      live_samples_r <= ant12_t'(i_s_tdata);
    end
  end

  assign o_live = '{valid: live_valid_r, cnt: live_cnt_r, s: live_samples_r};

  // Even sample waits for its odd partner
  always_ff @(posedge i_clk) begin
    if (sample_accept && !in_cnt_r[0]) begin
      even_sample_r <= ant12_t'(i_s_tdata);
    end
  end

  assign queue_push = sample_accept && in_cnt_r[0];

  // Write queue
  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_tail_r] <= {i_s_tdata, even_sample_r};
    end
  end

  assign queue_count_nxt = queue_count_r + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
      ram_words_r   <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (queue_pop) begin
        queue_head_r <= queue_head_r + 1'b1;
        ram_words_r  <= ram_words_r + 1'b1;
      end
      queue_count_r <= queue_count_nxt;
    end
  end

  assign o_wr_cnt = {ram_words_r, 1'b0};

  // Hold off the feeder once two words wait, so that the queue drains before
  // it can fill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r <= 1'b0;
    end else begin
      rd_ready_r <= (queue_count_nxt < QUEUE_CNT_W'(QUEUE_DEPTH / 2));
    end
  end

  assign o_rd_ready = rd_ready_r;
  assign rd_accept  = i_rd_valid && rd_ready_r;

  // Stage 1, RAM read unless the word is the last one read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= rd_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      s1_cnt_r <= i_rd_cnt;
    end
  end

  assign s1_word = s1_cnt_r[SCNT_W-1:1];
  assign s1_miss = s1_valid_r && !(last_valid_r && (last_word_r == s1_word));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (s1_valid_r) begin
      last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      last_word_r <= s1_word;
    end
  end

  assign queue_pop = !s1_miss && (queue_count_r != '0);
  assign ram_en = s1_miss || queue_pop;
  assign ram_we = !s1_miss;
  assign ram_addr = s1_miss ? s1_word[WORD_AW-1:0] : ram_words_r[WORD_AW-1:0];

  ane_ram_sp #(
      .DEPTH(N_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(queue_r[queue_head_r]),
      .o_rdata(ram_rdata)
  );

  // Stage 2, fresh RAM data or the held word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_read_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_read_r  <= s1_miss;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_odd_r <= s1_cnt_r[0];
  end

  assign s2_word = s2_read_r ? ram_rdata : hold_r;

  always_ff @(posedge i_clk) begin
    if (s2_read_r) begin
      hold_r <= ram_rdata;
    end
  end

  // Stage 3, sample select
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_valid_r <= 1'b0;
    end else begin
      rd_data_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      rd_data_r <= ant12_t'(s2_odd_r ? s2_word[WORD_W-1:SAMPLE_BITS] : s2_word[SAMPLE_BITS-1:0]);
    end
  end

  assign o_rd_data_valid = rd_data_valid_r;
  assign o_rd_data = rd_data_r;

  // Distance from the kept sample to the next input sample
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
      .i_samples   (live_samples_r),
      .i_rssi_latch(i_rssi_latch),
      .o_rssi_valid(o_rssi_valid),
      .o_rssi      (o_rssi),
      .i_loss_arm  (i_loss_arm),
      .i_loss_shift(i_loss_shift),
      .o_sig_loss  (o_sig_loss)
  );

  // Assertions
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> (queue_count_r != QUEUE_CNT_W'(QUEUE_DEPTH)) || queue_pop)
  else $error("ane_ingress: write queue overrun");

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_tready)
  else $error("ane_ingress: tready high in reset");

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> ##INGRESS_RD_LAT o_rd_data_valid)
  else $error("ane_ingress: read data not %0d cycles after the request", INGRESS_RD_LAT);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> (signed'(o_wr_cnt - i_rd_cnt) > 0))
  else $error("ane_ingress: read of sample %0d, not yet written (%0d)", i_rd_cnt, o_wr_cnt);

  a_read_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_accept |-> (signed'(o_wr_cnt - i_rd_cnt) <= int'(INGRESS_DEPTH - 2)))
  else $error("ane_ingress: read of sample %0d, already overwritten (%0d)", i_rd_cnt, o_wr_cnt);

  a_overflow_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow |=> !o_overflow)
  else $error("ane_ingress: overflow longer than a pulse");
`endif

endmodule
