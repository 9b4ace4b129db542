// Formal stand-in for the FIFO: head, valid, ready and level are free in
// every cycle, so a proof with it holds for whatever the FIFO delivers.
// They come from registers with a free next state, because a reference
// from the harness into a net driven straight by a free value does not see
// the same value as the design.
module ane_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_level
);

  (* anyseq *) logic free_ready;
  (* anyseq *) logic free_valid;
  (* anyseq *) logic [WIDTH-1:0] free_data;
  (* anyseq *) logic [$clog2(DEPTH+1)-1:0] free_level;

  logic ready_r;
  logic valid_r;
  logic [WIDTH-1:0] data_r;
  logic [$clog2(DEPTH+1)-1:0] level_r;

  always_ff @(posedge i_clk) begin
    ready_r <= free_ready;
    valid_r <= free_valid;
    data_r  <= free_data;
    level_r <= free_level;
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_level = level_r;

  wire unused = ^{i_clk, i_rst_n, i_valid, i_data, i_ready};

endmodule
