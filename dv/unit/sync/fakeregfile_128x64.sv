// Testbench copy of the fakeregfile_128x64 model that defines no more than
// the macro promises: a read of the address written in the same cycle
// returns an unknown word, and so does the output in every cycle after the
// one that follows a read. Only the collision test uses it.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Unknown word on a shared address or without a read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && raddr_in == waddr_in) ? 'x : mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
