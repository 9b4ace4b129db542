// Debug tap: the equalized tones after pilot tracking, one register stage
module ane_dbg_tap
  import ane_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  eq_t  i_eq,
    output logic o_valid,
    output dbg_t o_data
);

  dbg_t data_nxt;
  logic valid_r;
  dbg_t data_r;

  always_comb begin
    data_nxt.x = i_eq.x;
    data_nxt.tone = i_eq.tone;
    data_nxt.dsym = i_eq.tag.dsym;
    data_nxt.kind = DBG_KIND_W'(i_eq.tag.kind);
    data_nxt.ppdu = i_eq.tag.ppdu;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_eq.valid && i_en;
    end
  end

  // The data register follows every tone, shown or not, and needs no reset
  always_ff @(posedge i_clk) begin
    if (i_eq.valid) begin
      data_r <= data_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // Fields the tap does not show
  logic unused_ok;
  assign unused_ok = ^{i_eq.sinr, i_eq.pilot, i_eq.pidx, i_eq.first, i_eq.last, i_eq.tag.last,
                       i_eq.tag.offset};

  // Assertions
`ifndef SYNTHESIS
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid)
  else $error("ane_dbg_tap: tap valid in the cycle after a reset cycle");

  a_shown_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_eq.valid |=> o_valid == $past(i_en) && o_data == $past(data_nxt))
  else $error("ane_dbg_tap: tone not shown as it arrived");
`endif

endmodule
