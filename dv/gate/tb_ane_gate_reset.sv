// Gate-level reset check: the netlist starts with every flop and macro at x,
// is held in reset with known inputs, and must show known control outputs
// from the second cycle of reset on and for a while after it.
module tb_ane_gate_reset;
  import ane_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned AFTER_CYCLES = 64;

  logic clk;
  logic rst_n;
  int errors;
  int checks;

  // Ports
  logic s_tready;
  logic llr_tvalid;
  logic [BEAT_W-1:0] llr_tdata;
  logic [BEAT_LLRS-1:0] llr_tkeep;
  logic [LLR_USER_W-1:0] llr_tuser;
  logic llr_tlast;
  logic hdr_req_tvalid;
  logic [BEAT_W-1:0] hdr_req_tdata;
  logic [BEAT_LLRS-1:0] hdr_req_tkeep;
  logic hdr_req_tlast;
  logic [PPDU_W-1:0] hdr_req_tuser;
  logic hdr_rsp_ready;
  logic rpt_tvalid;
  logic [RPT_W-1:0] rpt_tdata;
  logic dbg_valid;
  logic [DBG_W-1:0] dbg_data;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ane_ofdmrx u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_instance_id   (4'd3),
      .i_s_tvalid      (1'b0),
      .i_s_tdata       ('0),
      .o_s_tready      (s_tready),
      .o_llr_tvalid    (llr_tvalid),
      .o_llr_tdata     (llr_tdata),
      .o_llr_tkeep     (llr_tkeep),
      .o_llr_tuser     (llr_tuser),
      .o_llr_tlast     (llr_tlast),
      .i_llr_tready    (1'b1),
      .o_hdr_req_tvalid(hdr_req_tvalid),
      .o_hdr_req_tdata (hdr_req_tdata),
      .o_hdr_req_tkeep (hdr_req_tkeep),
      .o_hdr_req_tlast (hdr_req_tlast),
      .o_hdr_req_tuser (hdr_req_tuser),
      .i_hdr_req_tready(1'b1),
      .i_hdr_rsp_valid (1'b0),
      .i_hdr_rsp_ppdu  ('0),
      .i_hdr_rsp_crc_ok(1'b0),
      .i_hdr_rsp_info  ('0),
      .o_hdr_rsp_ready (hdr_rsp_ready),
      .o_rpt_tvalid    (rpt_tvalid),
      .o_rpt_tdata     (rpt_tdata),
      .i_rpt_tready    (1'b1),
      .o_dbg_valid     (dbg_valid),
      .o_dbg_data      (dbg_data),
      .i_psel          (1'b0),
      .i_penable       (1'b0),
      .i_pwrite        (1'b0),
      .i_paddr         ('0),
      .i_pwdata        ('0),
      .i_pstrb         ('0),
      .i_pprot         ('0),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq)
  );

  initial clk = 1'b0;
  always #1.389 clk = !clk;

  // Control outputs
  function automatic logic [10:0] controls();
    return {s_tready, llr_tvalid, llr_tlast, hdr_req_tvalid, hdr_req_tlast, hdr_rsp_ready,
            rpt_tvalid, dbg_valid, pready, pslverr, irq};
  endfunction

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b0;

    // The first reset edge brings the flops out of x
    @(posedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      check(!$isunknown(controls()), $sformatf("reset cycle %0d: control outputs %b", cycle,
                                               controls()));
      check(!s_tready && !hdr_rsp_ready && !pready,
            $sformatf("reset cycle %0d: a ready is high", cycle));
      check(!llr_tvalid && !hdr_req_tvalid && !rpt_tvalid && !dbg_valid && !irq,
            $sformatf("reset cycle %0d: a valid or the interrupt is high", cycle));
    end

    rst_n <= 1'b1;
    for (int cycle = 0; cycle < AFTER_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1;
      check(!$isunknown(controls()), $sformatf("cycle %0d after reset: control outputs %b",
                                               cycle, controls()));
      if (cycle > 0) begin
        check(s_tready && hdr_rsp_ready && pready,
              $sformatf("cycle %0d after reset: a ready is low", cycle));
      end
    end

    if (errors == 0) begin
      $display("PASS tb_ane_gate_reset: %0d checks", checks);
    end else begin
      $error("FAIL tb_ane_gate_reset: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
