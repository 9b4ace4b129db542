// Formal stand-in for the one-port RAM wrapper. It keeps no words: a read
// returns the address it read and the symbol number carried by the last
// word written (low bits of the write data), so the checker can see which
// bin and which symbol every tone came from.
module ane_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SEQ_W = 4;

  logic [SEQ_W-1:0] seq_r;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      seq_r <= i_wdata[SEQ_W-1:0];
    end
    if (i_en && !i_we) begin
      rdata_r <= '0;
      rdata_r[ADDR_W-1:0] <= i_addr;
      rdata_r[ADDR_W+:SEQ_W] <= seq_r;
    end
  end

  assign o_rdata = rdata_r;

endmodule
