// Arithmetic blocks against NumPy goldens: cmul, CORDICs, reciprocal
module tb_ane_math;

  localparam int unsigned N_VEC = 3000;
  localparam int unsigned N_RECIP = 3007;
  localparam int unsigned FRAC = 4;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned ITER = 14;
  localparam int VALID_PCT = 70;

  // Error bounds in LSBs of the output, with FRAC fraction bits
  localparam int VEC_MAG_BOUND = 24;  // 1.5 LSB
  localparam int VEC_ANGLE_BOUND = 32;  // 2 LSB where |v| >= 1024
  // Rotation: 1.5 LSB plus the residual angle of the last micro-rotation at the radius
  localparam real ROT_BOUND_BASE = 24.0;
  localparam real ROT_RESIDUAL = 16.0 / real'(1 << (ITER - 1));
  localparam int RECIP_BOUND = 16;  // 1 LSB of the mantissa

  logic clk;
  logic rst_n;
  int   checks;
  int   errors;
  int   done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  function automatic int abs_int(input longint value);
    return int'((value < 0) ? -value : value);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  string vec_dir;

  initial begin
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      $fatal(1, "missing +VEC_DIR");
    end
  end

  //--------------------------------------------------------------------------
  // Complex multiplier, both conjugation settings
  for (genvar conj = 0; conj < 2; conj++) begin : g_cmul
    logic signed [15:0] a_re;
    logic signed [15:0] a_im;
    logic signed [15:0] b_re;
    logic signed [15:0] b_im;
    logic signed [15:0] p_re;
    logic signed [15:0] p_im;
    logic        [15:0] vec  [N_VEC*6];
    int                 index[      2];
    logic               valid[      2];

    ane_cmul #(
        .A_W   (16),
        .B_W   (16),
        .OUT_W (16),
        .SHIFT (15),
        .CONJ_B(conj)
    ) u_dut (
        .i_clk (clk),
        .i_a_re(a_re),
        .i_a_im(a_im),
        .i_b_re(b_re),
        .i_b_im(b_im),
        .o_p_re(p_re),
        .o_p_im(p_im)
    );

    initial begin
      int sent;
      #0 $readmemh($sformatf("%s/cmul%0d.hex", vec_dir, conj), vec);
      sent = 0;
      valid[0] = 1'b0;
      valid[1] = 1'b0;
      @(posedge clk iff rst_n);
      #1;
      while (sent < int'(N_VEC) || valid[1]) begin
        valid[0] = (sent < int'(N_VEC)) && ($urandom_range(99) < VALID_PCT);
        index[0] = sent;
        if (valid[0]) begin
          a_re = vec[sent*6+0];
          a_im = vec[sent*6+1];
          b_re = vec[sent*6+2];
          b_im = vec[sent*6+3];
          sent++;
        end
        @(posedge clk);
        #1;
        if (valid[1]) begin
          if (p_re !== vec[index[1]*6+4] || p_im !== vec[index[1]*6+5]) begin
            fail($sformatf(
                 "cmul conj=%0d vector %0d: (%0d, %0d), expected (%0d, %0d)",
                 conj,
                 index[1],
                 p_re,
                 p_im,
                 $signed(
                     vec[index[1]*6+4]
                 ),
                 $signed(
                     vec[index[1]*6+5]
                 )
                 ));
          end
          checks++;
        end
        valid[1] = valid[0];
        index[1] = index[0];
      end
      done++;
    end
  end

  //--------------------------------------------------------------------------
  // Vectoring CORDIC
  logic               vec_in_valid;
  logic signed [15:0] vec_x;
  logic signed [15:0] vec_y;
  logic               vec_out_valid;
  logic        [16:0] vec_mag;
  logic signed [15:0] vec_angle;
  logic        [31:0] vec_data      [N_VEC*4];

  ane_cordic_vec #(
      .IN_W(16),
      .ITER(ITER)
  ) u_vec (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(vec_in_valid),
      .i_x    (vec_x),
      .i_y    (vec_y),
      .o_valid(vec_out_valid),
      .o_mag  (vec_mag),
      .o_angle(vec_angle)
  );

  initial begin
    int sent;
    #0 $readmemh({vec_dir, "/cordic_vec.hex"}, vec_data);
    sent = 0;
    vec_in_valid = 1'b0;
    @(posedge clk iff rst_n);
    #1;
    while (sent < int'(N_VEC)) begin
      vec_in_valid = $urandom_range(99) < VALID_PCT;
      if (vec_in_valid) begin
        vec_x = vec_data[sent*4+0][15:0];
        vec_y = vec_data[sent*4+1][15:0];
        sent++;
      end
      @(posedge clk);
      #1;
    end
    vec_in_valid = 1'b0;
  end

  initial begin
    int received;
    int mag_error;
    int angle_error;
    longint radius;
    received = 0;
    while (received < int'(N_VEC)) begin
      @(posedge clk);
      if (rst_n && vec_out_valid) begin
        mag_error =
            abs_int((longint'(vec_mag) <<< FRAC) - longint'($signed(vec_data[received*4+2])));
        // Angle error modulo one turn
        angle_error = abs_int(
            longint'($signed(
                20'((longint'(vec_angle) <<< FRAC) - longint'($signed(vec_data[received*4+3])))))
        );
        radius = longint'(vec_data[received*4+2]) >>> FRAC;
        if ($isunknown(vec_mag) || mag_error > VEC_MAG_BOUND) begin
          fail($sformatf(
               "cordic_vec vector %0d: magnitude %0d, error %0d/16", received, vec_mag, mag_error));
        end
        if ($isunknown(vec_angle) || (radius >= 1024 && angle_error > VEC_ANGLE_BOUND)) begin
          fail($sformatf(
               "cordic_vec vector %0d: angle %0d, error %0d/16", received, vec_angle, angle_error));
        end
        checks++;
        received++;
      end
    end
    done++;
  end

  //--------------------------------------------------------------------------
  // Rotating CORDIC
  logic               rot_in_valid;
  logic signed [15:0] rot_x;
  logic signed [15:0] rot_y;
  logic signed [15:0] rot_angle;
  logic               rot_out_valid;
  logic signed [15:0] rot_out_x;
  logic signed [15:0] rot_out_y;
  logic        [31:0] rot_data      [N_VEC*5];
  int                 rot_in_x      [  N_VEC];
  int                 rot_in_y      [  N_VEC];

  ane_cordic_rot #(
      .W   (16),
      .ITER(ITER)
  ) u_rot (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(rot_in_valid),
      .i_x    (rot_x),
      .i_y    (rot_y),
      .i_angle(rot_angle),
      .o_valid(rot_out_valid),
      .o_x    (rot_out_x),
      .o_y    (rot_out_y)
  );

  initial begin
    int sent;
    #0 $readmemh({vec_dir, "/cordic_rot.hex"}, rot_data);
    sent = 0;
    rot_in_valid = 1'b0;
    @(posedge clk iff rst_n);
    #1;
    while (sent < int'(N_VEC)) begin
      rot_in_valid = $urandom_range(99) < VALID_PCT;
      if (rot_in_valid) begin
        rot_x = rot_data[sent*5+0][15:0];
        rot_y = rot_data[sent*5+1][15:0];
        rot_angle = rot_data[sent*5+2][15:0];
        rot_in_x[sent] = rot_x;
        rot_in_y[sent] = rot_y;
        sent++;
      end
      @(posedge clk);
      #1;
    end
    rot_in_valid = 1'b0;
  end

  initial begin
    int  received;
    int  x_error;
    int  y_error;
    real radius;
    real bound;
    received = 0;
    while (received < int'(N_VEC)) begin
      @(posedge clk);
      if (rst_n && rot_out_valid) begin
        x_error =
            abs_int((longint'(rot_out_x) <<< FRAC) - longint'($signed(rot_data[received*5+3])));
        y_error =
            abs_int((longint'(rot_out_y) <<< FRAC) - longint'($signed(rot_data[received*5+4])));
        radius = $sqrt($itor(rot_in_x[received]) ** 2 + $itor(rot_in_y[received]) ** 2);
        bound = ROT_BOUND_BASE + radius * ROT_RESIDUAL;
        if ($isunknown(
                {rot_out_x, rot_out_y}
            ) || real'(x_error) > bound || real'(y_error) > bound) begin
          fail($sformatf(
               "cordic_rot vector %0d: (%0d, %0d), errors %0d/16 and %0d/16",
               received,
               rot_out_x,
               rot_out_y,
               x_error,
               y_error
               ));
        end
        checks++;
        received++;
      end
    end
    done++;
  end

  //--------------------------------------------------------------------------
  // Reciprocal, two steps (32 to 16 bits) and one step (20 to 12 bits)
  for (genvar config_index = 0; config_index < 2; config_index++) begin : g_recip
    localparam int unsigned IN_W = (config_index == 0) ? 32 : 20;
    localparam int unsigned OUT_W = (config_index == 0) ? 16 : 12;

    logic                    in_valid;
    logic        [ IN_W-1:0] x;
    logic                    out_valid;
    logic        [OUT_W-1:0] man;
    logic signed [      7:0] exponent;
    logic                    zero;
    logic        [    127:0] data      [N_RECIP*2];

    ane_recip #(
        .IN_W (IN_W),
        .OUT_W(OUT_W)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .i_x    (x),
        .o_valid(out_valid),
        .o_man  (man),
        .o_exp  (exponent),
        .o_zero (zero)
    );

    initial begin
      int sent;
      #0 $readmemh($sformatf("%s/recip%0d.hex", vec_dir, IN_W), data);
      sent = 0;
      in_valid = 1'b0;
      @(posedge clk iff rst_n);
      #1;
      while (sent < int'(N_RECIP)) begin
        in_valid = $urandom_range(99) < VALID_PCT;
        if (in_valid) begin
          x = data[sent*2][IN_W-1:0];
          sent++;
        end
        @(posedge clk);
        #1;
      end
      in_valid = 1'b0;
    end

    initial begin
      int received;
      int shift;
      logic [127:0] inverse;
      longint expected;
      int error;
      received = 0;
      while (received < int'(N_RECIP)) begin
        @(posedge clk);
        if (rst_n && out_valid) begin
          inverse = data[received*2+1];
          if (data[received*2] == 0) begin
            if (zero !== 1'b1 || man !== '1) begin
              fail($sformatf("recip%0d: zero input gave man %h zero %0b", IN_W, man, zero));
            end
          end else begin
            // Golden mantissa at the exponent that the design chose
            shift = 64 + int'(IN_W) + int'(exponent) - (int'(OUT_W) - 1) - int'(FRAC);
            expected = longint'(inverse >> shift);
            error = abs_int((longint'(man) <<< FRAC) - expected);
            if (zero !== 1'b0 || $isunknown(
                    {man, exponent}
                ) || error > RECIP_BOUND || man[OUT_W-1] !== 1'b1) begin
              fail($sformatf(
                   "recip%0d vector %0d: x %0d gave man %0d exp %0d, error %0d/16",
                   IN_W,
                   received,
                   data[received*2],
                   man,
                   exponent,
                   error
                   ));
            end
          end
          checks++;
          received++;
        end
      end
      done++;
    end
  end

  //--------------------------------------------------------------------------
  // Finish
  initial begin
    int cycles;
    checks = 0;
    errors = 0;
    done   = 0;
    cycles = 0;
    while (done < 6) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: %0d of 6 checkers finished after %0d cycles", done, cycles);
        $finish;
      end
    end
    if (checks == 0) begin
      $error("no checks ran");
    end else if (errors == 0) begin
      $display("PASS tb_ane_math: %0d checks", checks);
    end
    $finish;
  end

endmodule
