// First-word fall-through FIFO with valid/ready on both sides. Small FIFOs
// are a flop array read through a mux. Larger ones keep their words in an
// ane_ram_1r1w and prefetch into a two-entry output buffer, which sustains
// one word per cycle. A word written into an empty FIFO bypasses the RAM.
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

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1;
  localparam int unsigned LEVEL_W = $unsigned($clog2(DEPTH + 1));
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_MAX_BITS;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level_r;

  assign o_ready = (level_r != LEVEL_W'(DEPTH));
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_level = level_r;

  // Level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else if (push != pop) begin
      level_r <= push ? level_r + 1'b1 : level_r - 1'b1;
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [ADDR_W-1:0] wr_ptr_r;
    logic [ADDR_W-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem[wr_ptr_r] <= i_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    assign o_valid = (level_r != '0);
    assign o_data  = mem[rd_ptr_r];
  end else begin : g_ram
    logic [  WIDTH-1:0] rd_data;
    logic [ ADDR_W-1:0] wr_ptr_r;
    logic [ ADDR_W-1:0] rd_ptr_r;
    logic [LEVEL_W-1:0] ram_count_r;
    logic               rd_pending_r;
    logic               bypass;
    logic               ram_write;
    logic               rd_issue;
    logic               arrive;
    logic [  WIDTH-1:0] arrive_data;
    logic [  WIDTH-1:0] out_data_r   [2];
    logic [        1:0] out_count_r;
    logic               out_head_r;
    logic               out_tail;

    // Routing of a pushed word
    assign bypass = push && (ram_count_r == '0) && !rd_pending_r && (out_count_r - 2'(pop) <= 2'd1);
    assign ram_write = push && !bypass;

    // Prefetch when the output buffer has room for the word a cycle later
    assign rd_issue = (ram_count_r != '0) && (out_count_r + 2'(rd_pending_r) - 2'(pop) <= 2'd1);

    ane_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_write),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(i_data),
        .i_rd_en  (rd_issue),
        .i_rd_addr(rd_ptr_r),
        .o_rd_data(rd_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        ram_count_r <= '0;
        rd_pending_r <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_r <= (wr_ptr_r == LAST_ADDR) ? '0 : wr_ptr_r + 1'b1;
        end
        if (rd_issue) begin
          rd_ptr_r <= (rd_ptr_r == LAST_ADDR) ? '0 : rd_ptr_r + 1'b1;
        end
        if (ram_write != rd_issue) begin
          ram_count_r <= ram_write ? ram_count_r + 1'b1 : ram_count_r - 1'b1;
        end
        rd_pending_r <= rd_issue;
      end
    end

    // Output buffer
    assign arrive = rd_pending_r || bypass;
    assign arrive_data = rd_pending_r ? rd_data : i_data;
    assign out_tail = out_head_r ^ out_count_r[0];

    always_ff @(posedge i_clk) begin
      if (arrive) begin
        out_data_r[out_tail] <= arrive_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_count_r <= '0;
        out_head_r  <= 1'b0;
      end else begin
        out_count_r <= out_count_r + 2'(arrive) - 2'(pop);
        if (pop) begin
          out_head_r <= !out_head_r;
        end
      end
    end

    assign o_valid = (out_count_r != '0);
    assign o_data  = out_data_r[out_head_r];

`ifndef SYNTHESIS
    a_out_buffer_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arrive |-> (out_count_r - 2'(pop) <= 2'd1))
    else $error("ane_fifo: output buffer overrun");

    a_ram_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ram_count_r) <= DEPTH)
    else $error("ane_fifo: RAM count past DEPTH");

    a_single_arrival :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_pending_r && bypass))
    else $error("ane_fifo: bypass and RAM data arrive together");
`endif
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r == LEVEL_W'(DEPTH)) |-> !push)
  else $error("ane_fifo: write when full");

  a_no_read_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (level_r != '0))
  else $error("ane_fifo: read when empty");

  a_valid_matches_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (level_r != '0))
  else $error("ane_fifo: valid with no entry");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )))
  else $error("ane_fifo: head changed while stalled");
`endif

endmodule
