// Report reader: checks each report against the case within the summary's tolerances
module ane_tb_rpt_sink
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_tvalid,
  input  logic [RPT_W-1:0] i_tdata,
  output logic o_tready,
  input  logic i_hold
);

  int ready_percent;
  bit snr_printed_only;

  initial begin
    if (!$value$plusargs("RPT_READY_PCT=%d", ready_percent)) ready_percent = 100;
    snr_printed_only = $test$plusargs("SNR_PRINTED_ONLY");
    o_tready = 1'b0;
  end

  always @(posedge i_clk) o_tready <= i_rst_n && !i_hold && ($urandom_range(99) < ready_percent);

  function automatic void check_report(report_t report);
    int ppdu;
    int index;
    int expected_reason;
    ppdu_exp_t sent;
    report_exp_t model;
    hdr_answer_t answer;
    longint t0;
    int tolerance;

    ppdu = int'(report.ppdu);
    if (!ppdu_index.exists(ppdu)) place_by_t0(ppdu, longint'(report.ltf_cnt));
    index = case_index(ppdu);
    sent = ppdu_table[index];
    expected_reason = sent.reason;
    if (int'(report.reason) == sent.alt_reason) begin
      expected_reason = sent.alt_reason;
      $display("PPDU %0d (case PPDU %0d) ends with its second allowed reason %0d", ppdu, index,
               sent.alt_reason);
    end
    record_outcome(index, case_pass(ppdu), int'(report.reason));
    if (case_pass(ppdu) == 0) report_sample[index] = samples_played;
    $display("report PPDU %0d: reason %0d flags %h info %h rssi %0d snr %0d %0d %0d %0d cfo %0d ltf %0d sat %0d at sample %0d",
             ppdu, report.reason, report.flags, report.hdr_info, report.rssi_qdb,
             report.snr_qdb[0], report.snr_qdb[1], report.snr_qdb[2], report.snr_qdb[3],
             $signed(report.cfo), report.ltf_cnt, report.sat_count, samples_played);

    // Identity and verdict
    check(!reported.exists(ppdu), $sformatf("second report for PPDU %0d", ppdu));
    reported[ppdu] = 1'b1;
    check(report.kind == 4'd0 && report.reserved == '0,
          $sformatf("report of PPDU %0d: kind %0d, reserved bits set", ppdu, report.kind));
    check(int'(report.reason) == expected_reason,
          $sformatf("report of PPDU %0d: reason %0d, expected %0d", ppdu, report.reason,
                    expected_reason));
    check(report.flags[2] == (expected_reason != 0) && report.flags[7:4] == '0,
          $sformatf("report of PPDU %0d: flags %h, aborted bit wrong", ppdu, report.flags));
    if (expected_reason == 0)
      check(report.flags[1:0] == 2'b11,
            $sformatf("report of PPDU %0d: flags %h, header bits clear", ppdu, report.flags));
    if (expected_reason == REASON_CRC || expected_reason == REASON_TIMEOUT)
      check(report.flags[1:0] == 2'b00,
            $sformatf("report of PPDU %0d: flags %h after reason %0d", ppdu, report.flags,
                      expected_reason));
    if (expected_reason == REASON_RANGE)
      check(report.flags[1:0] == 2'b01,
            $sformatf("report of PPDU %0d: flags %h after a header out of range", ppdu,
                      report.flags));
    if (expected_reason == REASON_TIMEOUT)
      check(report.hdr_info == '0,
            $sformatf("report of PPDU %0d: info %h after a header timeout", ppdu,
                      report.hdr_info));

    // Header as answered
    if (hdr_answers.exists(ppdu)) begin
      answer = hdr_answers[ppdu];
      check(report.flags[0] == answer.crc_ok && report.hdr_info == answer.info,
            $sformatf("report of PPDU %0d: CRC flag %0d info %h, answered %0d %h", ppdu,
                      report.flags[0], report.hdr_info, answer.crc_ok, answer.info));
    end else begin
      check(report.flags[0] == 1'b0, $sformatf("report of PPDU %0d: CRC flag set, no answer",
                                              ppdu));
    end

    // T0 against the true first path, early and late bounds apart
    if (summary.exists("t0_truth_early")) begin
      t0 = wrap_diff32(longint'(report.ltf_cnt),
                       sent.t0 + longint'(case_pass(ppdu)) * samples_per_pass);
      $display("report of PPDU %0d: ltf_cnt %0d samples from the first path", ppdu, t0);
      check(t0 >= -longint'(summary_int("t0_truth_early", 0))
            && t0 <= longint'(summary_int("t0_truth_late", 0)),
            $sformatf("report of PPDU %0d: ltf_cnt %0d samples from the first path, allowed %0d to %0d",
                      ppdu, t0, -summary_int("t0_truth_early", 0),
                      summary_int("t0_truth_late", 0)));
    end

    // Measurements
    if (!report_table.exists(index)) return;
    model = report_table[index];
    t0 = model.ltf_cnt + longint'(case_pass(ppdu)) * samples_per_pass;
    tolerance = model.t0_tol;
    check(abs64(wrap_diff32(longint'(report.ltf_cnt), t0)) <= tolerance,
          $sformatf("report of PPDU %0d: ltf_cnt %0d, model %0d, tolerance %0d", ppdu,
                    report.ltf_cnt, t0, tolerance));
    tolerance = model.cfo_tol;
    check(abs64(wrap_diff32(longint'(report.cfo), model.cfo)) <= tolerance,
          $sformatf("report of PPDU %0d: cfo %0d, model %0d, tolerance %0d", ppdu,
                    $signed(report.cfo), model.cfo, tolerance));
    tolerance = summary_int("rssi_tol_qdb", 4);
    check(abs64(longint'($signed(report.rssi_qdb)) - model.rssi_qdb) <= tolerance,
          $sformatf("report of PPDU %0d: rssi %0d qdB, model %0d, tolerance %0d", ppdu,
                    $signed(report.rssi_qdb), model.rssi_qdb, tolerance));
    if (expected_reason != 0) return;
    tolerance = summary_int("snr_tol_qdb", 8);
    for (int i = 0; i < N_SS_MAX; i++) begin
      // Under +SNR_PRINTED_ONLY the design's T0 may sit on another path than
      // the model's, and the SNR follows the T0
      if (i < sent.n_ss && snr_printed_only)
        $display("report of PPDU %0d: stream %0d SNR %0d qdB, model %0d, printed only", ppdu, i,
                 report.snr_qdb[i], $signed(model.snr_qdb[i]));
      else if (i < sent.n_ss)
        check(abs64(longint'(report.snr_qdb[i]) - longint'(clip_qdb(int'(model.snr_qdb[i]))))
              <= tolerance,
              $sformatf("report of PPDU %0d: stream %0d SNR %0d qdB, model %0d, tolerance %0d",
                        ppdu, i, report.snr_qdb[i], $signed(model.snr_qdb[i]), tolerance));
      else
        check(report.snr_qdb[i] == 8'd0,
              $sformatf("report of PPDU %0d: SNR %0d for absent stream %0d", ppdu,
                        report.snr_qdb[i], i));
    end
  endfunction

  function automatic int clip_qdb(int value);
    if (value < 0) return 0;
    if (value > 255) return 255;
    return value;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_tvalid && o_tready) begin
      if (ppdu_table.size() == 0) check(0, "report with no PPDU sent");
      else check_report(report_t'(i_tdata));
      reports_seen++;
    end
  end

endmodule
