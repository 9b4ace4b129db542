// 1R1W RAM wrapper: flops up to 4,096 bits, ASAP7 fakeregfile_128x64 tiles above
module ane_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int unsigned ADDR_W = $unsigned($clog2(DEPTH));
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_AW = $unsigned($clog2(TILE_DEPTH));
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $unsigned($clog2(ROWS)) : 1;
  localparam int unsigned PAD_W = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end else begin : g_macros
    logic [TILE_AW-1:0] wr_tile_addr;
    logic [TILE_AW-1:0] rd_tile_addr;
    logic [  ROW_W-1:0] wr_row;
    logic [  ROW_W-1:0] rd_row;
    logic [  ROW_W-1:0] rd_row_r;
    logic [  PAD_W-1:0] wr_data_pad;
    // Columns past WIDTH in the last tile are unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PAD_W-1:0] rd_data_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  PAD_W-1:0] rd_data_row  [ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign wr_tile_addr = i_wr_addr[TILE_AW-1:0];
      assign rd_tile_addr = i_rd_addr[TILE_AW-1:0];
      assign wr_row = ROW_W'(i_wr_addr[ADDR_W-1:TILE_AW]);
      assign rd_row = ROW_W'(i_rd_addr[ADDR_W-1:TILE_AW]);
    end else begin : g_one_row
      always_comb begin
        wr_tile_addr = '0;
        rd_tile_addr = '0;
        wr_tile_addr[ADDR_W-1:0] = i_wr_addr;
        rd_tile_addr[ADDR_W-1:0] = i_rd_addr;
      end

      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_comb begin
      wr_data_pad = '0;
      wr_data_pad[WIDTH-1:0] = i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = i_wr_en && (int'(wr_row) == r);
      assign row_rd_en = i_rd_en && (int'(rd_row) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_tile_addr),
            .rdata_out(rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Row select as an AND-OR mux, so that no row index points past the array
    always_comb begin
      rd_data_sel = '0;
      for (int r = 0; r < int'(ROWS); r++) begin
        if (int'(rd_row_r) == r) begin
          rd_data_sel = rd_data_row[r];
        end
      end
    end

    assign o_rd_data = rd_data_sel[WIDTH-1:0];
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("ane_ram_1r1w: DEPTH must be at least 2");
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

  a_wr_addr_range :
  assert property (@(posedge i_clk) powered_up && i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("ane_ram_1r1w: write address %0d past DEPTH %0d", $sampled(i_wr_addr), DEPTH);

  a_rd_addr_range :
  assert property (@(posedge i_clk) powered_up && i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("ane_ram_1r1w: read address %0d past DEPTH %0d", $sampled(i_rd_addr), DEPTH);
`endif

endmodule
