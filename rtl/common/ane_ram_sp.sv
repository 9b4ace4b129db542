// One-port RAM wrapper: flops up to 4,096 bits, ASAP7 fakeram tiles above
module ane_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    // Deep arrays in rows of 256-word tiles instead of 2048-word ones
    parameter bit SHALLOW_TILES = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned ADDR_W = $unsigned($clog2(DEPTH));
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  // Deep arrays on 2048x39, shallow narrow ones on 256x32, shallow wide ones
  // on 256x256. A deep array of wide words that fills only half of 2048 rows
  // takes about half the area in rows of 256x256 tiles.
  localparam int unsigned KIND_DEEP = 0;
  localparam int unsigned KIND_NARROW = 1;
  localparam int unsigned KIND_WIDE = 2;
  localparam int unsigned KIND = (DEPTH > 256 && !SHALLOW_TILES) ? KIND_DEEP :
      (WIDTH < 128) ? KIND_NARROW : KIND_WIDE;
  localparam int unsigned TILE_DEPTH = (KIND == KIND_DEEP) ? 2048 : 256;
  localparam int unsigned TILE_WIDTH = (KIND == KIND_DEEP) ? 39 : (KIND == KIND_NARROW) ? 32 : 256;
  localparam int unsigned TILE_AW = $unsigned($clog2(TILE_DEPTH));
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $unsigned($clog2(ROWS)) : 1;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [TILE_AW-1:0] tile_addr;
    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] row_r;
    logic [  PAD_W-1:0] wdata_pad;
    // Columns past WIDTH in the last tile are unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PAD_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  PAD_W-1:0] rdata_row [ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_AW-1:0];
      assign row = ROW_W'(i_addr[ADDR_W-1:TILE_AW]);
    end else begin : g_one_row
      always_comb begin
        tile_addr = '0;
        tile_addr[ADDR_W-1:0] = i_addr;
      end

      assign row = '0;
    end

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
    end

    // Row of the last read selects the output
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && (int'(row) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_DEEP) begin : g_deep
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_NARROW) begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Row select as an AND-OR mux, so that no row index points past the array
    always_comb begin
      rdata_sel = '0;
      for (int r = 0; r < int'(ROWS); r++) begin
        if (int'(row_r) == r) begin
          rdata_sel = rdata_row[r];
        end
      end
    end

    assign o_rdata = rdata_sel[WIDTH-1:0];
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("ane_ram_sp: DEPTH must be at least 2");
  end

  // Registers hold their power-up values until the first edge of reset, so
  // an enable at that edge may carry any address. The range checks start
  // after it.
  bit powered_up;

  initial begin
    powered_up = 1'b0;
    @(posedge i_clk);
    powered_up = 1'b1;
  end

  a_addr_range :
  assert property (@(posedge i_clk) powered_up && i_en |-> (32'(i_addr) < DEPTH))
  else $error("ane_ram_sp: address %0d past DEPTH %0d", $sampled(i_addr), DEPTH);
`endif

endmodule
