// Records, latencies and constant tables of the decision-directed update
package ane_track_pkg;

  import ane_pkg::*;
  import ane_mmse_pkg::*;

  // Timing, in cycles from a tone on the updater's input
  localparam int unsigned TRACK_Y_DELAY = 258;
  localparam int unsigned TRACK_ROT_ITER = 16;
  localparam int unsigned TRACK_HRD_LAT = 14;
  localparam int unsigned TRACK_LAT = 26;

  // The H store writes a write-back record one cycle after it is presented,
  // as it does the estimator's records
  localparam int unsigned HSTORE_WB_LAT = 1;

  // H store read to the write-back into its RAM. It must be odd, so that a
  // write-back never lands on a half in a cycle in which that half is read.
  localparam int unsigned TRACK_HLOOP_LAT = TRACK_LAT - TRACK_HRD_LAT + HSTORE_WB_LAT;

  // Refresh record to its weight write: the MMSE lane, behind one register
  // where the lane's latency is odd, so that the weight loop below is odd
  localparam int unsigned TRACK_LANE_REG = LANE_LAT % 2;
  localparam int unsigned TRACK_WR_LAT = TRACK_LANE_REG + LANE_LAT;

  // Weight read of a tone to its refresh write. The detector reads the
  // weights one cycle after the reader's tone. It must be odd, like the H
  // store's loop.
  localparam int unsigned TRACK_WRD_LAT = 1;
  localparam int unsigned TRACK_WLOOP_LAT = TRACK_Y_DELAY - TRACK_WRD_LAT + TRACK_LAT + TRACK_WR_LAT;

  // Decision levels and the unit-power factor
  localparam int unsigned LEVEL_W = 7;
  localparam int unsigned UNIT_MAN_W = 16;
  localparam int unsigned UNIT_EXP_W = 5;

  // Data pass tone from the pilot tracker
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic pilot;
    logic [PILOT_IDX_W-1:0] pidx;
    logic signed [TONE_W-1:0] tone;
    tag_t tag;
    cs16_t [N_SS_MAX-1:0] x;
    sinr_vec_t sinr;
    logic signed [ANGLE_W-1:0] phase;
  } upd_tone_t;

  // Refresh record to the H store write-back and the MMSE lane of the
  // tone's parity
  typedef struct packed {
    logic valid;
    logic skip;
    logic [PPDU_W-1:0] ppdu;
    logic [DSYM_W-1:0] dsym;
    logic [1:0] n_ss_m1;
    logic signed [TONE_W-1:0] tone;
    hmat_t h;
    mfloat_t sigma2;
  } href_t;

  // One decision: axis levels 2u - (2^a - 1)
  typedef struct packed {
    logic signed [LEVEL_W-1:0] re;
    logic signed [LEVEL_W-1:0] im;
  } level_t;

  // Unit-power factor 1 / sqrt(2 (M - 1) / 3) = man * 2^-exp, man in [2^15, 2^16)
  function automatic logic [UNIT_MAN_W-1:0] unit_man(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 16'd32768;
      MOD_QPSK:    return 16'd46341;
      MOD_QAM16:   return 16'd41449;
      MOD_QAM64:   return 16'd40450;
      MOD_QAM256:  return 16'd40211;
      MOD_QAM1024: return 16'd40152;
      default:     return 16'd40137;
    endcase
  endfunction

  function automatic logic [UNIT_EXP_W-1:0] unit_exp(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 5'd15;
      MOD_QPSK:    return 5'd16;
      MOD_QAM16:   return 5'd17;
      MOD_QAM64:   return 5'd18;
      MOD_QAM256:  return 5'd19;
      MOD_QAM1024: return 5'd20;
      default:     return 5'd21;
    endcase
  endfunction

  // Gate thresholds: -15, -12, -5, 1, 7, 13 and 19 dB
  function automatic mfloat_t gate_threshold(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return '{exp: -6'sd5, man: 12'd2072};
      MOD_QPSK:    return '{exp: -6'sd4, man: 12'd2068};
      MOD_QAM16:   return '{exp: -6'sd2, man: 12'd2591};
      MOD_QAM64:   return '{exp: 6'sd0, man: 12'd2578};
      MOD_QAM256:  return '{exp: 6'sd2, man: 12'd2566};
      MOD_QAM1024: return '{exp: 6'sd4, man: 12'd2554};
      default:     return '{exp: 6'sd6, man: 12'd2542};
    endcase
  endfunction

  // Value compare of two mini-floats, the threshold normalized and nonzero
  function automatic logic mfloat_below(input mfloat_t value, input mfloat_t threshold);
    if (value.man == '0) begin
      return 1'b1;
    end else if (value.exp != threshold.exp) begin
      return value.exp < threshold.exp;
    end else begin
      return value.man < threshold.man;
    end
  endfunction

  // Axis bits of the decision grid, BPSK on I only
  function automatic logic [2:0] axis_bits(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 3'd1;
      MOD_QPSK:    return 3'd1;
      MOD_QAM16:   return 3'd2;
      MOD_QAM64:   return 3'd3;
      MOD_QAM256:  return 3'd4;
      MOD_QAM1024: return 3'd5;
      default:     return 3'd6;
    endcase
  endfunction

  // Pilot sequence tables, built at elaboration from the two shift registers
  localparam int unsigned S7_LEN = 127;
  localparam int unsigned S9_LEN = 511;
  localparam int unsigned PILOT_MAX = 64;

  // Index into the 127-bit table, and the sum that is folded into it
  localparam int unsigned S7_IDX_W = $clog2(S7_LEN);
  localparam int unsigned S7_FOLD_W = S7_IDX_W + 1;

  function automatic logic [S7_LEN-1:0] s7_sequence();
    logic [6:0] state;
    logic [S7_LEN-1:0] bits;
    state = '1;
    for (int n = 0; n < S7_LEN; n++) begin
      bits[n] = state[6] ^ state[3];
      state   = {state[5:0], bits[n]};
    end
    return bits;
  endfunction

  function automatic logic [S9_LEN-1:0] s9_sequence();
    logic [8:0] state;
    logic [S9_LEN-1:0] bits;
    state = '1;
    for (int n = 0; n < S9_LEN; n++) begin
      bits[n] = state[8] ^ state[4];
      state   = {state[7:0], bits[n]};
    end
    return bits;
  endfunction

  // LTF bit of every pilot, by pilot index
  function automatic logic [PILOT_MAX-1:0] pilot_ltf_bits(input bw_e bw);
    logic [S9_LEN-1:0] s9;
    logic [PILOT_MAX-1:0] bits;
    int k_max;
    int pilots;
    int tone;
    int n;
    s9 = s9_sequence();
    k_max = int'(tone_max(bw));
    pilots = int'(n_pilots(bw));
    bits = '0;
    for (int p = 0; p < pilots; p++) begin
      if (p < pilots / 2) begin
        tone = -(int'(PILOT_FIRST) + int'(PILOT_STEP) * (pilots / 2 - 1 - p));
        n = tone + k_max;
      end else begin
        tone = int'(PILOT_FIRST) + int'(PILOT_STEP) * (p - pilots / 2);
        n = tone + k_max - 3;
      end
      bits[p] = s9[n%S9_LEN];
    end
    return bits;
  endfunction

endpackage
