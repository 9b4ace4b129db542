// Channel updater testbench: the full schedule at the default bin delay, and
// shorter ones at both ends of the delay's range, each on its own updater
module tb_ane_chan_update;

  logic [2:0] done;
  int errors[3];

  tb_ane_chan_update_bench #(
      .Y_DELAY(258),
      .NAME   ("delay_258")
  ) u_default (
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_ane_chan_update_bench #(
      .Y_DELAY(2),
      .NAME   ("delay_2")
  ) u_shortest (
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_ane_chan_update_bench #(
      .Y_DELAY(512),
      .NAME   ("delay_512")
  ) u_longest (
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  initial begin
    wait (done === 3'b111);
    if (errors[0] + errors[1] + errors[2] == 0) $display("PASS tb_ane_chan_update");
    else $error("FAIL tb_ane_chan_update");
    $finish;
  end

endmodule
