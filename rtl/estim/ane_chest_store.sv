// Training store of tone pairs, addressed by the lower tone and read two cycles later
module ane_chest_store
  import ane_pkg::*;
  import ane_chest_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic signed [TONE_W-1:0] i_wr_tone,
    input  ant16_pair_t              i_wr_data,
    input  logic                     i_rd_en,
    input  logic signed [TONE_W-1:0] i_rd_tone,
    output ant16_pair_t              o_rd_data
);
  logic signed [ TONE_W-1:0] wr_even_tone;
  logic signed [ TONE_W-1:0] wr_odd_tone;
  logic signed [ TONE_W-1:0] rd_even_tone;
  logic signed [ TONE_W-1:0] rd_odd_tone;
  logic                      wr_en_r;
  logic        [HALF_AW-1:0] wr_even_addr_r;
  logic        [HALF_AW-1:0] wr_odd_addr_r;
  logic        [STORE_W-1:0] wr_even_data_r;
  logic        [STORE_W-1:0] wr_odd_data_r;
  logic                      rd_en_r;
  logic        [HALF_AW-1:0] rd_even_addr_r;
  logic        [HALF_AW-1:0] rd_odd_addr_r;
  logic        [STORE_W-1:0] rd_even_data;
  logic        [STORE_W-1:0] rd_odd_data;
  logic                      rd_swap_r;
  logic                      rd_swap_rr;

  // Rows of both halves. Even and odd tones get rows of their own, because
  // ascending pairs start on an odd tone below DC and on an even one above
  // it, and LTF1 is read back 16 tones away. The rows are registered ahead of
  // the macros, because each address drives every macro of its half.
  assign wr_even_tone = i_wr_tone + TONE_W'(i_wr_tone[0]);
  assign wr_odd_tone  = i_wr_tone + TONE_W'(!i_wr_tone[0]);
  assign rd_even_tone = i_rd_tone + TONE_W'(i_rd_tone[0]);
  assign rd_odd_tone  = i_rd_tone + TONE_W'(!i_rd_tone[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      rd_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_en;
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_even_addr_r <= half_addr(wr_even_tone);
    wr_odd_addr_r  <= half_addr(wr_odd_tone);
    wr_even_data_r <= i_wr_tone[0] ? i_wr_data[1] : i_wr_data[0];
    wr_odd_data_r  <= i_wr_tone[0] ? i_wr_data[0] : i_wr_data[1];
    rd_even_addr_r <= half_addr(rd_even_tone);
    rd_odd_addr_r  <= half_addr(rd_odd_tone);
    rd_swap_r      <= i_rd_tone[0];
    rd_swap_rr     <= rd_swap_r;
  end

  ane_ram_1r1w #(
      .DEPTH(HALF_DEPTH),
      .WIDTH(STORE_W)
  ) u_even (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_even_addr_r),
      .i_wr_data(wr_even_data_r),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_even_addr_r),
      .o_rd_data(rd_even_data)
  );

  ane_ram_1r1w #(
      .DEPTH(HALF_DEPTH),
      .WIDTH(STORE_W)
  ) u_odd (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_odd_addr_r),
      .i_wr_data(wr_odd_data_r),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_odd_addr_r),
      .o_rd_data(rd_odd_data)
  );

  // Half to lane
  assign o_rd_data[0] = rd_swap_rr ? rd_odd_data : rd_even_data;
  assign o_rd_data[1] = rd_swap_rr ? rd_even_data : rd_odd_data;

  // Assertions
`ifndef SYNTHESIS
  // A pair past the halves would wrap onto another tone's row
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> i_wr_tone >= -signed'(TONE_W'(HALF_DEPTH))
      && i_wr_tone <= signed'(TONE_W'(HALF_DEPTH - 2)))
  else $error("ane_chest_store: write of tone %0d outside the store", i_wr_tone);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> i_rd_tone >= -signed'(TONE_W'(HALF_DEPTH))
      && i_rd_tone <= signed'(TONE_W'(HALF_DEPTH - 2)))
  else $error("ane_chest_store: read of tone %0d outside the store", i_rd_tone);
`endif

endmodule
