// MMSE lane input: the estimator's records of a training pass, or one
// refresh record of the channel update in the lane of its tone's parity.
// The reader never starts a training read while a refresh is in flight, so
// the two never meet.
module ane_lane_mux
  import ane_pkg::*;
  import ane_mmse_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  hrec_lanes_t i_hrec,
    input  hrec_t       i_refresh,
    output hrec_lanes_t o_hrec
);

  logic [N_LANES-1:0] refresh_here;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      refresh_here[l] = i_refresh.valid && i_refresh.tone[0] == 1'(l);
      o_hrec[l] = refresh_here[l] ? i_refresh : i_hrec[l];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh.valid |-> !i_hrec[0].valid && !i_hrec[1].valid)
  else $error("ane_lane_mux: refresh tone %0d met a training record", i_refresh.tone);

  a_refresh_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh.valid |-> i_refresh.pass == PASS_REFRESH && !i_refresh.first && !i_refresh.last)
  else $error("ane_lane_mux: refresh record framed as a pass");

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
    a_training_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hrec[l].valid |-> i_hrec[l].pass != PASS_REFRESH)
    else $error("ane_lane_mux: estimator record of lane %0d marked as a refresh", l);
  end
`endif

endmodule
