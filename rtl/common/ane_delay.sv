// Register delay line without reset, for data only
module ane_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DELAY = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  if (DELAY == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = i_clk;
    assign o_q = i_d;
  end else begin : g_regs
    logic [WIDTH-1:0] stage_r[DELAY];

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_d;
      for (int unsigned i = 1; i < DELAY; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end

    assign o_q = stage_r[DELAY-1];
  end

endmodule
