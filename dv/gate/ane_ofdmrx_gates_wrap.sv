// The synthesized netlist under the block's own name, for the top-level
// testbench. The weight-pass flag has no port, so the testbench's probe of
// it reads zero here and the requirement targets are not measured at gate level.
module ane_ofdmrx
  import ane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [3:0] i_instance_id,

    // Samples
    input logic i_s_tvalid,
    input logic [N_ANT*2*SAMPLE_W-1:0] i_s_tdata,
    output logic o_s_tready,

    // Soft bits
    output logic o_llr_tvalid,
    output logic [BEAT_W-1:0] o_llr_tdata,
    output logic [BEAT_LLRS-1:0] o_llr_tkeep,
    output logic [LLR_USER_W-1:0] o_llr_tuser,
    output logic o_llr_tlast,
    input logic i_llr_tready,

    // Header request and response
    output logic o_hdr_req_tvalid,
    output logic [BEAT_W-1:0] o_hdr_req_tdata,
    output logic [BEAT_LLRS-1:0] o_hdr_req_tkeep,
    output logic o_hdr_req_tlast,
    output logic [PPDU_W-1:0] o_hdr_req_tuser,
    input logic i_hdr_req_tready,
    input logic i_hdr_rsp_valid,
    input logic [PPDU_W-1:0] i_hdr_rsp_ppdu,
    input logic i_hdr_rsp_crc_ok,
    input logic [HDR_INFO_W-1:0] i_hdr_rsp_info,
    output logic o_hdr_rsp_ready,

    // Reports
    output logic o_rpt_tvalid,
    output logic [RPT_W-1:0] o_rpt_tdata,
    input logic i_rpt_tready,

    // Debug tap
    output logic o_dbg_valid,
    output logic [DBG_W-1:0] o_dbg_data,

    // Registers
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [APB_DW-1:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [APB_DW-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    output logic o_irq
);

  wflag_t wflag;

  assign wflag = '0;

  ane_ofdmrx_gates u_gates (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_instance_id    (i_instance_id),
      .i_s_tvalid       (i_s_tvalid),
      .i_s_tdata        (i_s_tdata),
      .o_s_tready       (o_s_tready),
      .o_llr_tvalid     (o_llr_tvalid),
      .o_llr_tdata      (o_llr_tdata),
      .o_llr_tkeep      (o_llr_tkeep),
      .o_llr_tuser      (o_llr_tuser),
      .o_llr_tlast      (o_llr_tlast),
      .i_llr_tready     (i_llr_tready),
      .o_hdr_req_tvalid (o_hdr_req_tvalid),
      .o_hdr_req_tdata  (o_hdr_req_tdata),
      .o_hdr_req_tkeep  (o_hdr_req_tkeep),
      .o_hdr_req_tlast  (o_hdr_req_tlast),
      .o_hdr_req_tuser  (o_hdr_req_tuser),
      .i_hdr_req_tready (i_hdr_req_tready),
      .i_hdr_rsp_valid  (i_hdr_rsp_valid),
      .i_hdr_rsp_ppdu   (i_hdr_rsp_ppdu),
      .i_hdr_rsp_crc_ok (i_hdr_rsp_crc_ok),
      .i_hdr_rsp_info   (i_hdr_rsp_info),
      .o_hdr_rsp_ready  (o_hdr_rsp_ready),
      .o_rpt_tvalid     (o_rpt_tvalid),
      .o_rpt_tdata      (o_rpt_tdata),
      .i_rpt_tready     (i_rpt_tready),
      .o_dbg_valid      (o_dbg_valid),
      .o_dbg_data       (o_dbg_data),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq)
  );

endmodule
