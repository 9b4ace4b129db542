// Testbench stand-in for the fine-timing metric, played by label from
// metrics.txt. Correlations keep one size and change only their sign. The
// second metric of label L comes with the primary of label L + N/8, as the
// second correlator's window starting at sample L + N/8 gives it.
module ane_fine_metric
  import ane_pkg::*;
#(
    parameter int unsigned TAPS = FFT_N_MAX / 8,
    parameter int unsigned GROUPS = TAPS / 8,
    parameter int unsigned HYPS = 2,
    parameter int unsigned CORR_W = 20,
    parameter int unsigned METRIC_W = CORR_W + 3
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic  [ N_ANT-1:0]                             i_ant_mask,
    input  live_t                                          i_live,
    input  logic  [  TAPS-1:0]                             i_neg_re,
    input  logic  [  TAPS-1:0]                             i_neg_im,
    input  logic  [  TAPS-1:0]                             i_second_neg_re,
    input  logic  [  TAPS-1:0]                             i_second_neg_im,
    input  logic                                           i_alt_en,
    input  logic  [GROUPS-1:0][         1:0]               i_alt_rot,
    output logic                                           o_tap_valid,
    output logic  [SCNT_W-1:0]                             o_tap_label,
    output logic                                           o_valid,
    output logic  [  HYPS-1:0][METRIC_W-1:0]               o_metric,
    output logic  [  HYPS-1:0][METRIC_W-1:0]               o_metric2,
    output logic  [SCNT_W-1:0]                             o_label,
    output logic  [  HYPS-1:0][   N_ANT-1:0][2*CORR_W-1:0] o_vec
);

  // Cycles from the live sample that completes a window to the tap label, and
  // on to the metric. The testbench's METRIC_LATENCY is their sum.
  localparam int unsigned TAP_STAGES = 1;
  localparam int unsigned METRIC_STAGES = 20;
  localparam int unsigned STAGES = TAP_STAGES + METRIC_STAGES;
  localparam logic signed [CORR_W-1:0] AMPLITUDE = CORR_W'(1 << (CORR_W - 3));

  // Played values by label
  int unsigned metric_coarse[int unsigned];
  int unsigned metric_other[int unsigned];
  int unsigned metric2_coarse[int unsigned];
  int unsigned metric2_other[int unsigned];
  int unsigned signs[int unsigned];

  initial begin
    string vec_dir;
    int fd;
    int count;
    int unsigned label;
    int unsigned coarse;
    int unsigned other;
    int unsigned coarse2;
    int unsigned other2;
    int unsigned sign_bits;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = ".";
    fd = $fopen({vec_dir, "/metrics.txt"}, "r");
    if (fd == 0) $fatal(1, "ane_fine_metric stand-in: no metrics.txt in %s", vec_dir);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "ane_fine_metric stand-in: empty metrics.txt");
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, "%d %d %d %d %d %d", label, coarse, other, coarse2, other2, sign_bits) != 6)
      begin
        $fatal(1, "ane_fine_metric stand-in: metrics.txt ends at line %0d", k + 2);
      end
      metric_coarse[label] = coarse;
      metric_other[label] = other;
      metric2_coarse[label] = coarse2;
      metric2_other[label] = other2;
      signs[label] = sign_bits;
    end
    $fclose(fd);
  end

  // Label pipe
  logic [STAGES-1:0] valid_pipe_r;
  logic [STAGES-1:0][SCNT_W-1:0] label_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[STAGES-2:0], i_live.valid};
    end
    label_pipe_r <= {label_pipe_r[STAGES-2:0], i_live.cnt - SCNT_W'(TAPS - 1)};
  end

  assign o_tap_valid = valid_pipe_r[TAP_STAGES-1];
  assign o_tap_label = label_pipe_r[TAP_STAGES-1];
  assign o_valid = valid_pipe_r[STAGES-1];
  assign o_label = label_pipe_r[STAGES-1];

  // Playback
  function automatic logic [2*CORR_W-1:0] corr_of(input bit negative, input bit enabled);
    logic signed [CORR_W-1:0] part;
    part = negative ? -AMPLITUDE : AMPLITUDE;
    return enabled ? {part, part} : '0;
  endfunction

  always_comb begin
    int unsigned label;
    int unsigned sign_bits;
    label = o_label;
    sign_bits = signs.exists(label) ? signs[label] : 0;
    o_metric[0] = METRIC_W'(metric_coarse.exists(label) ? metric_coarse[label] : 0);
    o_metric[1] = i_alt_en ? METRIC_W'(metric_other.exists(label) ? metric_other[label] : 0) : '0;
    o_metric2[0] = METRIC_W'(metric2_coarse.exists(label) ? metric2_coarse[label] : 0);
    o_metric2[1] = i_alt_en ? METRIC_W'(metric2_other.exists(label) ? metric2_other[label] : 0) :
        '0;
    for (int ant = 0; ant < N_ANT; ant++) begin
      o_vec[0][ant] = corr_of(sign_bits[0], i_ant_mask[ant]);
      o_vec[1][ant] = corr_of(sign_bits[1], i_ant_mask[ant] && i_alt_en);
    end
  end

endmodule
