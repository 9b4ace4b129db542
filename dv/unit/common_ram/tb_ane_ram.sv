// RAM wrapper testbench: random accesses against a behavioral array
module tb_ram_sp_harness #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned N_OPS = 6000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model      [DEPTH];
  logic              written    [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check_next;

  ane_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < int'(WIDTH); i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    check_next = 1'b0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      written[i] = 1'b0;
    end

    // Fill first so that most reads hit written words
    for (int op = 0; op < int'(N_OPS + DEPTH); op++) begin
      en = (op < int'(DEPTH)) || ($urandom_range(3) != 0);
      we = (op < int'(DEPTH)) || ($urandom_range(1) == 0);
      addr = (op < int'(DEPTH)) ? ADDR_W'(op) : ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge i_clk);
      if (check_next) begin
        if (rdata !== expected) begin
          o_errors++;
          $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        o_checks++;
      end
      check_next = en && !we && written[addr];
      expected   = model[addr];
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      #1;
    end
    en = 1'b0;
    o_done = 1'b1;
  end

endmodule

module tb_ram_1r1w_harness #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned N_OPS = 6000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] model        [DEPTH];
  logic              written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check_next;
  int                same_address;

  ane_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < int'(WIDTH); i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    o_done = 1'b0;
    o_checks = 0;
    o_errors = 0;
    same_address = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    check_next = 1'b0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      written[i] = 1'b0;
    end

    for (int op = 0; op < int'(N_OPS + DEPTH); op++) begin
      wr_en   = (op < int'(DEPTH)) || ($urandom_range(1) == 0);
      wr_addr = (op < int'(DEPTH)) ? ADDR_W'(op) : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = (op >= int'(DEPTH)) && ($urandom_range(3) != 0);

      // Every eighth read goes to the address written in the same cycle
      rd_addr = ($urandom_range(7) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      @(posedge i_clk);
      if (check_next) begin
        if (rd_data !== expected) begin
          o_errors++;
          $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
        o_checks++;
      end
      check_next = rd_en && written[rd_addr];
      expected   = model[rd_addr];
      same_address += int'(rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]);
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
      #1;
    end
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (same_address == 0) begin
      o_errors++;
      $error("ram_1r1w %0dx%0d: no read met a write on its address", DEPTH, WIDTH);
    end
    o_done = 1'b1;
  end

endmodule

module tb_ane_ram;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned N_SP = 6;
  localparam int unsigned N_1R1W = 2;
  localparam int unsigned N_ALL = N_SP + N_1R1W;

  logic clk;
  logic done  [N_ALL];
  int   checks[N_ALL];
  int   errors[N_ALL];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Flops, 2x3 tiles of 2048x39, 2x2 tiles of 2048x39, 256x32, 256x256, 2048x192
  tb_ram_sp_harness #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flops (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_checks(checks[0]),
      .o_errors(errors[0])
  );

  tb_ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(96)
  ) u_sp_deep (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_checks(checks[1]),
      .o_errors(errors[1])
  );

  tb_ram_sp_harness #(
      .DEPTH(3000),
      .WIDTH(50)
  ) u_sp_odd (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_checks(checks[2]),
      .o_errors(errors[2])
  );

  tb_ram_sp_harness #(
      .DEPTH(200),
      .WIDTH(24)
  ) u_sp_narrow (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_checks(checks[3]),
      .o_errors(errors[3])
  );

  tb_ram_sp_harness #(
      .DEPTH(256),
      .WIDTH(200)
  ) u_sp_wide (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_checks(checks[4]),
      .o_errors(errors[4])
  );

  tb_ram_sp_harness #(
      .DEPTH(2048),
      .WIDTH(192)
  ) u_sp_ingress (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_checks(checks[5]),
      .o_errors(errors[5])
  );

  // Flops, 3x2 tiles of fakeregfile_128x64
  tb_ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_1r1w_flops (
      .i_clk   (clk),
      .o_done  (done[6]),
      .o_checks(checks[6]),
      .o_errors(errors[6])
  );

  tb_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_1r1w_macro (
      .i_clk   (clk),
      .o_done  (done[7]),
      .o_checks(checks[7]),
      .o_errors(errors[7])
  );

  initial begin
    int cycles;
    int total_checks;
    int total_errors;
    bit all_done;
    cycles   = 0;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      cycles++;
      all_done = 1'b1;
      for (int i = 0; i < int'(N_ALL); i++) begin
        all_done &= (done[i] === 1'b1);
      end
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", cycles);
        $finish;
      end
    end
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < int'(N_ALL); i++) begin
      if (checks[i] == 0) begin
        $error("configuration %0d ran no checks", i);
        total_errors++;
      end
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors == 0) begin
      $display("PASS tb_ane_ram: %0d checks", total_checks);
    end
    $finish;
  end

endmodule
