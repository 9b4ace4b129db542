// Hermitian inverter against double-precision inverses, residual P P^-1 - I
module tb_ane_herm_inv;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  localparam int MAX_CASES = 4096;
  localparam int N_CLASSES = 15;
  localparam int WATCHDOG = 100000;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  herm_t p_in;
  herm_t pinv;

  always #1 clk = ~clk;

  ane_herm_inv u_dut (
      .i_clk (clk),
      .i_rst_n(rst_n),
      .i_p   (p_in),
      .o_pinv(pinv)
  );

  // Cases
  int n_cases;
  int case_cls[MAX_CASES];
  int case_nss[MAX_CASES];
  int case_ein[MAX_CASES];
  int case_p[MAX_CASES][16];
  real case_gold[MAX_CASES][16];
  real case_res_bound[MAX_CASES];
  real case_err_bound[MAX_CASES];
  real case_kappa[MAX_CASES];
  int case_singular[MAX_CASES];

  task automatic load_cases(input string path);
    int fd;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    n_cases = 0;
    while (!$feof(
        fd
    ) && n_cases < MAX_CASES) begin
      code = $fscanf(fd, "%d %d %d", case_cls[n_cases], case_nss[n_cases], case_ein[n_cases]);
      if (code != 3) begin
        break;
      end
      for (int k = 0; k < 16; k++) begin
        code = $fscanf(fd, "%d", case_p[n_cases][k]);
      end
      for (int k = 0; k < 16; k++) begin
        code = $fscanf(fd, "%f", case_gold[n_cases][k]);
      end
      code = $fscanf(
          fd,
          "%f %f %f %d",
          case_res_bound[n_cases],
          case_err_bound[n_cases],
          case_kappa[n_cases],
          case_singular[n_cases]
      );
      if (code != 4) $fatal(1, "case %0d: short line in %s", n_cases, path);
      n_cases++;
    end
    $fclose(fd);
  endtask

  // Full matrices from an upper triangle: index 0-3 diagonal, then pairs re/im
  typedef real mat_t[4][4][2];

  function automatic void to_full(input real upper[16], output mat_t m);
    int pairs[6][2] = '{'{0, 1}, '{0, 2}, '{0, 3}, '{1, 2}, '{1, 3}, '{2, 3}};
    for (int i = 0; i < 4; i++) begin
      m[i][i][0] = upper[i];
      m[i][i][1] = 0.0;
    end
    for (int k = 0; k < 6; k++) begin
      m[pairs[k][0]][pairs[k][1]][0] = upper[4+2*k];
      m[pairs[k][0]][pairs[k][1]][1] = upper[5+2*k];
      m[pairs[k][1]][pairs[k][0]][0] = upper[4+2*k];
      m[pairs[k][1]][pairs[k][0]][1] = -upper[5+2*k];
    end
  endfunction

  function automatic real cabs(input real re, input real im);
    return $sqrt(re * re + im * im);
  endfunction

  // Side information is carried through untouched, whatever the pass
  function automatic pass_e case_pass(input int id);
    case (id % 3)
      0: return PASS_HDR;
      1: return PASS_MIMO;
      default: return PASS_MID;
    endcase
  endfunction

  function automatic mfloat_t case_sigma2(input int id);
    return '{exp: 6'(id % 32), man: 12'(id)};
  endfunction

  // Drive
  int sent_cycle[MAX_CASES];
  int cycle = 0;
  int next_case = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    string vec_dir;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      vec_dir = ".";
    end
    load_cases({vec_dir, "/inv_cases.txt"});
    $display("loaded %0d cases", n_cases);
    p_in = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (next_case < n_cases) begin
      if ($urandom_range(0, 9) < 8) begin
        herm_t p;
        p = '0;
        p.side.valid = 1'b1;
        p.side.pass = case_pass(next_case);
        p.side.first = (next_case == 0);
        p.side.last = (next_case == n_cases - 1);
        p.side.ppdu = PPDU_W'(next_case);
        p.side.n_ss_m1 = 2'(case_nss[next_case]);
        p.side.tone = TONE_W'(next_case);
        p.side.sigma2 = case_sigma2(next_case);
        p.exp = mexp_t'(case_ein[next_case]);
        for (int i = 0; i < 4; i++) begin
          p.diag[i] = mval_t'(case_p[next_case][i]);
        end
        for (int k = 0; k < 6; k++) begin
          p.off[k].re = mval_t'(case_p[next_case][4+2*k]);
          p.off[k].im = mval_t'(case_p[next_case][5+2*k]);
        end
        p_in <= p;
        sent_cycle[next_case] = cycle;
        next_case++;
      end else begin
        p_in <= '0;
      end
      @(posedge clk);
    end
    p_in <= '0;
  end

  // Check
  int n_checks = 0;
  int n_errors = 0;
  int n_received = 0;
  real worst_res[N_CLASSES];
  real worst_err[N_CLASSES];
  int fails[N_CLASSES];

  initial begin
    for (int c = 0; c < N_CLASSES; c++) begin
      worst_res[c] = 0.0;
      worst_err[c] = 0.0;
      fails[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && pinv.side.valid) begin
      int   id;
      int   n;
      real  p_upper  [16];
      real  x_upper  [16];
      mat_t p_full;
      mat_t x_full;
      mat_t g_full;
      real  scale;
      real  res;
      real  err;
      real  gold_max;

      id = int'(pinv.side.tone);
      n  = case_nss[id] + 1;
      if ($isunknown(pinv.side.tone) || id != n_received) begin
        n_errors++;
        $error("case %0d came out in place of case %0d", id, n_received);
      end
      if (cycle - sent_cycle[id] - 1 != INV_LAT) begin
        n_errors++;
        $error("case %0d latency %0d, expected %0d", id, cycle - sent_cycle[id] - 1, INV_LAT);
      end
      if (pinv.side.ppdu !== PPDU_W'(id) || pinv.side.n_ss_m1 !== 2'(case_nss[id])
          || pinv.side.pass !== case_pass(
              id
          ) || pinv.side.sigma2 !== case_sigma2(
              id
          ) || pinv.side.first !== (id == 0) || pinv.side.last !== (id == n_cases - 1)) begin
        n_errors++;
        $error("case %0d side information changed", id);
      end
      n_checks += 3;

      for (int k = 0; k < 16; k++) begin
        p_upper[k] = real'(case_p[id][k]);
      end
      for (int i = 0; i < 4; i++) begin
        x_upper[i] = real'(pinv.diag[i]);
      end
      for (int k = 0; k < 6; k++) begin
        x_upper[4+2*k] = real'(pinv.off[k].re);
        x_upper[5+2*k] = real'(pinv.off[k].im);
      end
      to_full(p_upper, p_full);
      to_full(x_upper, x_full);
      to_full(case_gold[id], g_full);
      scale = 2.0 ** (real'(case_ein[id]) + real'(pinv.exp));

      res = 0.0;
      err = 0.0;
      gold_max = 0.0;
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          real acc_re;
          real acc_im;
          acc_re = 0.0;
          acc_im = 0.0;
          for (int k = 0; k < n; k++) begin
            acc_re += p_full[i][k][0] * x_full[k][j][0] - p_full[i][k][1] * x_full[k][j][1];
            acc_im += p_full[i][k][0] * x_full[k][j][1] + p_full[i][k][1] * x_full[k][j][0];
          end
          acc_re = acc_re * scale - ((i == j) ? 1.0 : 0.0);
          acc_im = acc_im * scale;
          if (cabs(acc_re, acc_im) > res) begin
            res = cabs(acc_re, acc_im);
          end
          if (cabs(g_full[i][j][0], g_full[i][j][1]) > gold_max) begin
            gold_max = cabs(g_full[i][j][0], g_full[i][j][1]);
          end
        end
      end
      scale = 2.0 ** real'(pinv.exp);
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          real d;
          d = cabs(x_full[i][j][0] * scale - g_full[i][j][0],
                   x_full[i][j][1] * scale - g_full[i][j][1]);
          if (d / gold_max > err) begin
            err = d / gold_max;
          end
        end
      end

      // The inverse of a singular P is zero, whatever its exponent
      if (case_singular[id] != 0) begin
        res = (pinv.diag === '0 && pinv.off === '0) ? 0.0 : 1.0;
        err = res;
      end

      if (res > worst_res[case_cls[id]]) begin
        worst_res[case_cls[id]] = res;
      end
      if (err > worst_err[case_cls[id]]) begin
        worst_err[case_cls[id]] = err;
      end
      if ($isunknown(
              {pinv.diag, pinv.off, pinv.exp}
          ) || res > case_res_bound[id] || err > case_err_bound[id]) begin
        fails[case_cls[id]]++;
        n_errors++;
        $error("case %0d class %0d kappa %.3g: residual %.3g (bound %.3g), error %.3g (bound %.3g)",
               id, case_cls[id], case_kappa[id], res, case_res_bound[id], err, case_err_bound[id]);
      end
      n_checks += 2;
      n_received++;
    end
  end

  // Finish
  initial begin
    wait (rst_n);
    while (n_received < n_cases || n_cases == 0) begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $error("watchdog: %0d of %0d cases out after %0d cycles", n_received, n_cases, cycle);
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    $display("class  worst residual  log2   worst error  log2  failures");
    for (int c = 0; c < N_CLASSES; c++) begin
      $display("%5d  %14.3e  %5.1f  %12.3e  %5.1f  %0d", c, worst_res[c], $ln(worst_res[c] + 1e-30)
               / $ln(2.0), worst_err[c], $ln(worst_err[c] + 1e-30) / $ln(2.0), fails[c]);
    end
    if (n_checks == 0) begin
      $error("no checks ran");
    end else if (n_errors != 0) begin
      $error("FAIL tb_ane_herm_inv: %0d errors in %0d checks", n_errors, n_checks);
    end else begin
      $display("PASS tb_ane_herm_inv: %0d cases, %0d checks", n_received, n_checks);
    end
    $finish;
  end

endmodule
