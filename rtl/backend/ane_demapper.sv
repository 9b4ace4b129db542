// Soft demapper: exact max-log per axis for Gray PAM, scaled by the stream's
// SINR, the constellation's unit-power factor and 2^llr_shift / 16.
// Every bit of every stream has its own metric and scaler, so one tone is
// taken per cycle with a fixed latency. HDR is demapped as one BPSK stream,
// DATA by the modulation and stream count in its context entry.
module ane_demapper
  import ane_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  eq_t                          i_eq,
    input  ctx_table_t                   i_ctx,
    input  logic       [LLR_SHIFT_W-1:0] i_llr_shift,
    output llr_rec_t                     o_llr,
    output logic                         o_sat_valid,
    output logic       [     PPDU_W-1:0] o_sat_ppdu,
    output logic       [SAT_COUNT_W-1:0] o_sat_count
);

  localparam int unsigned AXIS_BITS = MAX_BITS / 2;
  localparam int unsigned D_W = 25;
  localparam int unsigned PRODUCT_W = MAN_W + 16;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned AXIS_LATENCY = 4;
  localparam int unsigned LLR_LATENCY = 3;
  // Input register to scaler output
  localparam int unsigned CORE_LATENCY = 1 + AXIS_LATENCY + LLR_LATENCY;
  // Input to output, as given on the unit page
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = CORE_LATENCY + 1;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned SCALE_DELAY = AXIS_LATENCY - 2;

  // Unit-power factor 3 / (2 (M - 1)) = CONST_MAN * 2^-CONST_EXP, mantissa in [2^15, 2^16)
  function automatic logic [15:0] const_man(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 16'd32768;
      MOD_QPSK:    return 16'd32768;
      MOD_QAM16:   return 16'd52429;
      MOD_QAM64:   return 16'd49932;
      MOD_QAM256:  return 16'd49345;
      MOD_QAM1024: return 16'd49200;
      default:     return 16'd49165;
    endcase
  endfunction

  function automatic logic [4:0] const_exp(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 5'd15;
      MOD_QPSK:    return 5'd16;
      MOD_QAM16:   return 5'd19;
      MOD_QAM64:   return 5'd21;
      MOD_QAM256:  return 5'd23;
      MOD_QAM1024: return 5'd25;
      default:     return 5'd27;
    endcase
  endfunction

  // Input register and context lookup
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic keep;
  mod_e modulation_nxt;
  logic [2:0] n_ss_nxt;

  always_comb begin
    ctx = i_ctx[i_eq.tag.ppdu[0]];
    keep = i_eq.valid && !i_eq.pilot && ctx.valid && !ctx.aborted && ctx.ppdu == i_eq.tag.ppdu
      && (i_eq.tag.kind == KIND_HDR || i_eq.tag.kind == KIND_DATA);
    if (i_eq.tag.kind == KIND_HDR) begin
      modulation_nxt = MOD_BPSK;
      n_ss_nxt = 3'd1;
    end else begin
      modulation_nxt = ctx.hdr.modulation;
      n_ss_nxt = 3'(ctx.hdr.n_ss_m1) + 3'd1;
    end
  end

  eq_t eq_r;
  logic valid_r;
  mod_e modulation_r;
  logic [2:0] n_ss_r;
  logic [2:0] axis_bits_r;
  logic [3:0] n_bits_r;
  logic [LLR_SHIFT_W-1:0] llr_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= keep;
    end
  end

  always_ff @(posedge i_clk) begin
    eq_r <= i_eq;
    modulation_r <= modulation_nxt;
    n_ss_r <= n_ss_nxt;
    n_bits_r <= bits_per_tone(modulation_nxt);
    axis_bits_r <= modulation_nxt == MOD_BPSK ? 3'd1 : 3'(bits_per_tone(modulation_nxt) >> 1);
    llr_shift_r <= i_llr_shift;
  end

  // Scale per stream: SINR mantissa times the unit-power mantissa, shift from the exponents
  logic [N_SS_MAX-1:0][PRODUCT_W-1:0] product_r;
  logic [N_SS_MAX-1:0][  SHIFT_W-1:0] shift_r;
  logic [N_SS_MAX-1:0][  SCALE_W-1:0] scale_r;
  logic [N_SS_MAX-1:0][  SHIFT_W-1:0] shift_d_r;
  logic [N_SS_MAX-1:0][  SCALE_W-1:0] scale_d;
  logic [N_SS_MAX-1:0][  SHIFT_W-1:0] shift_d;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      product_r[s] <= eq_r.sinr[s].man * const_man(modulation_r);
      shift_r[s] <= SHIFT_W'(11) + SHIFT_W'(const_exp(
          modulation_r
      )) - SHIFT_W'(eq_r.sinr[s].exp) - SHIFT_W'(llr_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SS_MAX; s++) begin
      scale_r[s]   <= product_r[s][PRODUCT_W-1-:SCALE_W];
      shift_d_r[s] <= shift_r[s];
    end
  end

  ane_delay #(
      .WIDTH(N_SS_MAX * (SCALE_W + SHIFT_W)),
      .DELAY(SCALE_DELAY)
  ) u_scale_delay (
      .i_clk(i_clk),
      .i_d  ({scale_r, shift_d_r}),
      .o_q  ({scale_d, shift_d})
  );

  // Metrics and soft bits, slot j of an axis is the bit of weight 2^j
  logic [N_SS_MAX-1:0][1:0][AXIS_BITS-1:0][D_W-1:0] metric;
  logic [N_SS_MAX-1:0][1:0][AXIS_BITS-1:0][LLR_W-1:0] slot_llr;
  logic [N_SS_MAX-1:0][1:0][AXIS_BITS-1:0] slot_sat;

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_stream
    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      ane_demap_axis #(
          .X_W          (SIG_W),
          .MAX_AXIS_BITS(AXIS_BITS),
          .D_W          (D_W)
      ) u_axis (
          .i_clk      (i_clk),
          .i_x        (axis == 0 ? eq_r.x[s].re : eq_r.x[s].im),
          .i_axis_bits(axis_bits_r),
          .o_metric   (metric[s][axis])
      );

      for (genvar j = 0; j < AXIS_BITS; j++) begin : g_slot
        ane_demap_llr #(
            .D_W    (D_W),
            .SCALE_W(SCALE_W),
            .SHIFT_W(SHIFT_W)
        ) u_llr (
            .i_clk   (i_clk),
            .i_metric(metric[s][axis][j]),
            .i_scale (scale_d[s]),
            .i_shift (shift_d[s]),
            .o_llr   (slot_llr[s][axis][j]),
            .o_sat   (slot_sat[s][axis][j])
        );
      end
    end
  end

  // Control alongside the datapath
  logic [CORE_LATENCY-2:0] valid_pipe_r;
  // Only some fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  eq_t eq_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] n_ss_d;
  logic [2:0] axis_bits_d;
  logic [3:0] n_bits_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[CORE_LATENCY-3:0], valid_r};
    end
  end

  ane_delay #(
      .WIDTH($bits(eq_t) + 10),
      .DELAY(CORE_LATENCY - 1)
  ) u_ctrl_delay (
      .i_clk(i_clk),
      .i_d  ({eq_r, n_ss_r, axis_bits_r, n_bits_r}),
      .o_q  ({eq_d, n_ss_d, axis_bits_d, n_bits_d})
  );

  // Bit order: first the I axis from its top slot down, then the Q axis
  llr_tone_t [N_SS_MAX-1:0] llr_nxt;
  logic [SAT_COUNT_W-1:0] sat_count_nxt;

  always_comb begin
    int unsigned a;
    logic [2:0] slot;
    logic [1:0][7:0][LLR_W-1:0] axis_llr;
    a = int'(axis_bits_d);
    slot = '0;
    for (int s = 0; s < N_SS_MAX; s++) begin
      // Padded to eight slots so that every index stays inside the array
      axis_llr = '0;
      for (int axis = 0; axis < 2; axis++) begin
        axis_llr[axis][AXIS_BITS-1:0] = slot_llr[s][axis];
      end
      for (int b = 0; b < MAX_BITS; b++) begin
        llr_nxt[s][b] = '0;
        if (s < int'(n_ss_d) && b < int'(n_bits_d)) begin
          if (b < a) begin
            slot = 3'(a - 1 - b);
            llr_nxt[s][b] = axis_llr[0][slot];
          end else begin
            slot = 3'(2 * a - 1 - b);
            llr_nxt[s][b] = axis_llr[1][slot];
          end
        end
      end
    end
  end

  // Saturation count
  // Bit b < a reads I slot a-1-b and bit b >= a reads Q slot 2a-1-b, so the
  // slots in use form a mask per axis and the count is one sum of masked
  // flags. A running sum under the bit tests made a chain far past the clock.
  logic [1:0][AXIS_BITS-1:0] slot_used;

  always_comb begin
    int unsigned a;
    int unsigned n;
    a = int'(axis_bits_d);
    n = int'(n_bits_d);
    for (int j = 0; j < int'(AXIS_BITS); j++) begin
      slot_used[0][j] = (j < a) && (j + n >= a);
      slot_used[1][j] = (j < a) && (j + n >= 2 * a);
    end
  end

  always_comb begin
    sat_count_nxt = '0;
    for (int s = 0; s < N_SS_MAX; s++) begin
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < int'(AXIS_BITS); j++) begin
          sat_count_nxt = sat_count_nxt + SAT_COUNT_W'(slot_sat[s][axis][j]
              && slot_used[axis][j] && (s < int'(n_ss_d)));
        end
      end
    end
  end

  // Outputs
  logic out_valid;

  assign out_valid = valid_pipe_r[CORE_LATENCY-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr.valid <= 1'b0;
      o_sat_valid <= 1'b0;
    end else begin
      o_llr.valid <= out_valid;
      o_sat_valid <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr.first <= eq_d.first;
    o_llr.last <= eq_d.last;
    o_llr.n_bits <= n_bits_d;
    o_llr.llr <= llr_nxt;
    o_llr.tag <= eq_d.tag;
    o_sat_ppdu <= eq_d.tag.ppdu;
    o_sat_count <= sat_count_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  a_sat_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sat_valid |-> o_sat_count <= 6'(o_llr.n_bits) * 6'd4)
  else $error("ane_demapper: %0d saturated LLRs at %0d bits per stream", o_sat_count, o_llr.n_bits);

  a_axis_bits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> axis_bits_r inside {[3'd1 : 3'd6]})
  else $error("ane_demapper: %0d bits per axis", axis_bits_r);
`endif

endmodule
