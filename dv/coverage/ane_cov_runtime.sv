// Empty top, built only for Verilator's run-time objects
module ane_cov_runtime;
  initial #1 $finish;
endmodule
