// FIFO testbench: random valid/ready against a queue model
module tb_fifo_harness #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned N_WORDS = 4000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;
  logic [  WIDTH-1:0] model         [$];
  int                 sent;
  int                 received;
  int                 phase;
  int                 in_pct;
  int                 out_pct;
  int                 stream_cycles;
  int                 stream_words;

  ane_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_level(level)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < int'(WIDTH); i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Traffic phases: balanced, fill, drain, streaming
  always_comb begin
    case (phase)
      0: begin
        in_pct  = 50;
        out_pct = 50;
      end
      1: begin
        in_pct  = 90;
        out_pct = 20;
      end
      2: begin
        in_pct  = 20;
        out_pct = 90;
      end
      default: begin
        in_pct  = 100;
        out_pct = 100;
      end
    endcase
  end

  initial begin
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    sent = 0;
    received = 0;
    o_checks = 0;
    o_errors = 0;
    o_done = 1'b0;
    phase = 0;
    stream_cycles = 0;
    stream_words = 0;
    @(posedge i_clk iff i_rst_n);
    #1;
    while (received < int'(N_WORDS)) begin
      phase = (received / 500) % 4;
      if (!in_valid || in_ready) begin
        in_valid = (sent < int'(N_WORDS)) && ($urandom_range(99) < in_pct);
        in_data  = random_word();
      end
      out_ready = $urandom_range(99) < out_pct;
      @(posedge i_clk);

      // Sample the handshakes of the cycle just ended
      if (32'(level) !== model.size()) begin
        o_errors++;
        $error("DEPTH %0d: level %0d, model %0d", DEPTH, level, model.size());
      end
      o_checks++;
      if (in_ready !== (model.size() < DEPTH)) begin
        o_errors++;
        $error("DEPTH %0d: ready %0b with %0d entries", DEPTH, in_ready, model.size());
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          o_errors++;
          $error("DEPTH %0d: output with nothing written", DEPTH);
        end else if (out_data !== model[0]) begin
          o_errors++;
          $error("DEPTH %0d: word %0d is %h, expected %h", DEPTH, received, out_data, model[0]);
        end
        if (model.size() != 0) begin
          void'(model.pop_front());
        end
        received++;
        o_checks++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        sent++;
      end
      if (phase == 3 && model.size() > 2) begin
        stream_cycles++;
        stream_words += int'(out_valid && out_ready);
      end
      #1;
    end
    in_valid  = 1'b0;
    out_ready = 1'b0;

    // Streaming with both sides always on must move one word per cycle
    if (stream_cycles > 20 && stream_words < stream_cycles - 2) begin
      o_errors++;
      $error("DEPTH %0d: %0d words in %0d streaming cycles", DEPTH, stream_words, stream_cycles);
    end
    o_checks++;
    o_done = 1'b1;
  end

endmodule

module tb_ane_fifo;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic done_small;
  logic done_medium;
  logic done_large;
  int   checks_small;
  int   checks_medium;
  int   checks_large;
  int   errors_small;
  int   errors_medium;
  int   errors_large;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // Flop array, RAM over two tile rows, RAM over six tile columns
  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_small (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_small),
      .o_checks(checks_small),
      .o_errors(errors_small)
  );

  tb_fifo_harness #(
      .WIDTH(40),
      .DEPTH(200)
  ) u_medium (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_medium),
      .o_checks(checks_medium),
      .o_errors(errors_medium)
  );

  tb_fifo_harness #(
      .WIDTH(384),
      .DEPTH(128)
  ) u_large (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_large),
      .o_checks(checks_large),
      .o_errors(errors_large)
  );

  initial begin
    int cycles;
    cycles = 0;
    while (!(done_small === 1'b1 && done_medium === 1'b1 && done_large === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", cycles);
        $finish;
      end
    end
    if (checks_small == 0 || checks_medium == 0 || checks_large == 0) begin
      $error("no checks ran");
    end else if (errors_small + errors_medium + errors_large == 0) begin
      $display("PASS tb_ane_fifo: %0d checks", checks_small + checks_medium + checks_large);
    end
    $finish;
  end

endmodule
