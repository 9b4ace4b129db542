// Word lengths and constants of the channel estimator
package ane_chest_pkg;
  import ane_pkg::*;

  // Datapath widths
  localparam int unsigned ROT_ITER = 16;
  localparam int unsigned ANGLE_ITER = 16;
  localparam int unsigned NORM_W = 20;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned PAIR_ACC_W = 56;
  localparam int unsigned NOISE_ACC_W = 56;
  localparam int unsigned Z_SHIFT = 10;
  localparam int unsigned Z_W = 20;
  localparam int unsigned EPS_SCALE_W = 24;
  localparam int unsigned HALF_DEPTH = 1024;
  localparam int unsigned HALF_AW = 10;
  localparam int unsigned STORE_W = N_ANT * 2 * BIN_W;
  localparam int unsigned DEROT_LATENCY = ROT_ITER + 8;
  localparam int unsigned SCALE_W = 16;

  // Training groups: four MLTF symbols, or 1, 2 or 4 MID symbols, all but
  // the last of them stored
  localparam int unsigned N_MLTF = 4;
  localparam int unsigned N_STORE = N_MLTF - 1;

  typedef struct packed {
    logic [SCALE_W-1:0] man;
    logic signed [7:0]  exp;
  } noise_scale_t;

  // Noise scale 1 / (2 n_act n_occ) for the LTF difference, as man * 2^(-15 - exp)
  function automatic noise_scale_t ltf_noise_scale(input bw_e bw,
                                                   input logic [ANT_CNT_W-1:0] n_act);
    noise_scale_t scale;
    logic signed [7:0] bw_exp;
    case (bw)
      BW_80:   bw_exp = 8'sd0;
      BW_160:  bw_exp = 8'sd1;
      default: bw_exp = 8'sd2;
    endcase
    case (n_act)
      3'd1:    scale = '{man: 16'd34953, exp: 8'sd10 + bw_exp};
      3'd2:    scale = '{man: 16'd34953, exp: 8'sd11 + bw_exp};
      3'd3:    scale = '{man: 16'd46603, exp: 8'sd12 + bw_exp};
      default: scale = '{man: 16'd34953, exp: 8'sd12 + bw_exp};
    endcase
    return scale;
  endfunction

  // 2^40 / (N (k_max + 2)), which turns the slope angle into eps with 16
  // fraction bits
  function automatic logic [EPS_SCALE_W-1:0] eps_scale(input bw_e bw);
    case (bw)
      BW_80:   return 24'd8837381;
      BW_160:  return 24'd2223068;
      default: return 24'd557498;
    endcase
  endfunction

  // Segment ends of the occupied band, where smoothing and the noise
  // second difference have no neighbour on one side
  function automatic logic is_band_edge(input logic signed [TONE_W-1:0] tone,
                                        input logic [TONE_MAX_W-1:0] k_max);
    logic signed [TONE_W-1:0] edge_pos;
    edge_pos = signed'(TONE_W'(k_max));
    return (tone == -edge_pos) || (tone == -TONE_W'(2)) || (tone == TONE_W'(2)) ||
        (tone == edge_pos);
  endfunction

  // Row of a tone in the even-tone or odd-tone half of a store. The parity
  // picks the half and the sign bit is implied by the range.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HALF_AW-1:0] half_addr(input logic signed [TONE_W-1:0] tone);
    return tone[HALF_AW:1] + HALF_AW'(HALF_DEPTH / 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_occupied(input logic signed [TONE_W-1:0] tone,
                                       input logic [TONE_MAX_W-1:0] k_max);
    int magnitude;
    magnitude = (tone < 0) ? -int'(tone) : int'(tone);
    return (magnitude >= 2) && (magnitude <= int'(k_max));
  endfunction

endpackage
