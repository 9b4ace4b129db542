// Quarter-dB value 40 log10(x) of x = i_value * 2^i_exp, zero for a zero value
module ane_seq_qdb
  import ane_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic        [QDB_VALUE_W-1:0] i_value,
    input  logic signed [  QDB_EXP_W-1:0] i_exp,
    output logic                          o_valid,
    output logic signed [      QDB_W-1:0] o_qdb
);

  // 40 log10(2) in Q10
  localparam logic signed [15:0] QDB_PER_OCTAVE = 16'sd12330;
  localparam int unsigned FRAC_BITS = 10;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned SUM_W = 26;

  logic [4:0] lead;
  logic [31:0] normalized;
  logic [INDEX_W-1:0] index;

  logic valid_r;
  logic zero_r;
  logic signed [8:0] octave_r;
  logic [INDEX_W-1:0] index_r;
  logic [13:0] fraction;
  logic sum_valid_r;
  logic sum_zero_r;
  logic signed [SUM_W-1:0] sum_r;
  logic out_valid_r;
  logic signed [QDB_W-1:0] qdb_r;

  // 40 log10(1 + (i + 0.5) / 32) in Q10. Each entry sits at the middle of
  // its step, which keeps the error under 0.2 dB.
  function automatic logic [13:0] log_table(input logic [INDEX_W-1:0] i);
    case (i)
      5'd0: return 14'd276;
      5'd1: return 14'd815;
      5'd2: return 14'd1338;
      5'd3: return 14'd1846;
      5'd4: return 14'd2341;
      5'd5: return 14'd2821;
      5'd6: return 14'd3290;
      5'd7: return 14'd3746;
      5'd8: return 14'd4190;
      5'd9: return 14'd4624;
      5'd10: return 14'd5048;
      5'd11: return 14'd5462;
      5'd12: return 14'd5866;
      5'd13: return 14'd6261;
      5'd14: return 14'd6648;
      5'd15: return 14'd7026;
      5'd16: return 14'd7397;
      5'd17: return 14'd7760;
      5'd18: return 14'd8116;
      5'd19: return 14'd8465;
      5'd20: return 14'd8807;
      5'd21: return 14'd9142;
      5'd22: return 14'd9472;
      5'd23: return 14'd9795;
      5'd24: return 14'd10113;
      5'd25: return 14'd10425;
      5'd26: return 14'd10732;
      5'd27: return 14'd11033;
      5'd28: return 14'd11330;
      5'd29: return 14'd11621;
      5'd30: return 14'd11908;
      default: return 14'd12191;
    endcase
  endfunction

  // Leading one
  always_comb begin
    lead = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      if (i_value[b]) begin
        lead = 5'(unsigned'(b));
      end
    end
  end

  assign normalized = i_value << (5'd31 - lead);
  assign index = normalized[30-:INDEX_W];

  wire unused_bits;

  assign unused_bits = ^{normalized[31], normalized[30-INDEX_W:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      sum_valid_r <= valid_r;
      out_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    zero_r   <= (i_value == '0);
    octave_r <= 9'(signed'({1'b0, lead})) + 9'(i_exp);
    index_r  <= index;
  end

  // Octaves times 40 log10(2), plus the fraction
  assign fraction = log_table(index_r);

  always_ff @(posedge i_clk) begin
    sum_zero_r <= zero_r;
    sum_r <= SUM_W'(octave_r) * SUM_W'(QDB_PER_OCTAVE) + SUM_W'(signed'({1'b0, fraction}));
  end

  always_ff @(posedge i_clk) begin
    if (sum_zero_r) begin
      qdb_r <= '0;
    end else begin
      qdb_r <= QDB_W'((sum_r + SUM_W'(1 << (FRAC_BITS - 1))) >>> FRAC_BITS);
    end
  end

  assign o_valid = out_valid_r;
  assign o_qdb   = qdb_r;

endmodule
