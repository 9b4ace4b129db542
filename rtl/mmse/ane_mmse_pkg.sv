// Records and word lengths of the MMSE weight pipeline
package ane_mmse_pkg;

  import ane_pkg::*;

  // Word lengths
  localparam int unsigned M_W = 24;
  localparam int unsigned MEXP_W = 12;
  localparam int unsigned P_FRAC = 8;
  localparam int unsigned P_RAW_W = 2 * SIG_W + 3 + P_FRAC;
  localparam int unsigned RECIP_OUT_W = 24;
  localparam int unsigned H_DELAY_AW = 7;

  // Pipeline latencies
  localparam int unsigned RECIP_LAT = 8;
  localparam int unsigned NORM_LAT = 2;
  localparam int unsigned GRAM_LAT = 3 + NORM_LAT;
  localparam int unsigned WFORM_LAT = RECIP_LAT + 7 + NORM_LAT;
  localparam int unsigned INV_OUT_LAT = 7 + 2 * NORM_LAT;
  localparam int unsigned INV_SCHUR = 3 + NORM_LAT + ((2 + NORM_LAT > RECIP_LAT) ?
      4 + 2 * NORM_LAT : 2 + NORM_LAT + RECIP_LAT);
  localparam int unsigned INV_LAT = 1 + INV_SCHUR + ((2 + NORM_LAT + RECIP_LAT > 4 + 2 * NORM_LAT) ?
      2 + NORM_LAT + RECIP_LAT : 4 + 2 * NORM_LAT) + INV_OUT_LAT;

  // Identity padding of unused streams after scale-in
  localparam logic signed [M_W-1:0] PAD_ONE = M_W'(1) <<< (M_W - 2);

  typedef logic signed [M_W-1:0] mval_t;
  typedef logic signed [MEXP_W-1:0] mexp_t;

  typedef struct packed {
    mval_t re;
    mval_t im;
  } mcplx_t;

  // 2x2 Hermitian block: two real diagonals and the upper entry
  typedef struct packed {
    mval_t  m00;
    mval_t  m11;
    mcplx_t m01;
  } herm2_t;

  typedef mcplx_t [1:0][1:0] cmat2_t;

  // Side information of a tone, carried along the pipeline
  typedef struct packed {
    logic valid;
    pass_e pass;
    logic first;
    logic last;
    logic [PPDU_W-1:0] ppdu;
    logic [1:0] n_ss_m1;
    logic signed [TONE_W-1:0] tone;
    mfloat_t sigma2;
  } mside_t;

  // Upper triangle of a 4x4 Hermitian matrix, value = entry * 2^exp.
  // Off-diagonal order: 01, 02, 03, 12, 13, 23.
  typedef struct packed {
    mside_t side;
    mexp_t exp;
    mval_t [N_SS_MAX-1:0] diag;
    mcplx_t [5:0] off;
  } herm_t;

  // Weight write from the weight former to the store
  typedef struct packed {
    logic valid;
    pass_e pass;
    logic first;
    logic last;
    logic bank;
    logic signed [TONE_W-1:0] tone;
    wrec_t w;
    mfloat_t sinr_scale;
  } wwr_t;

  localparam mfloat_t MFLOAT_ONE = '{exp: '0, man: MAN_W'(1) << (MAN_W - 1)};

  // Off-diagonal slot of entry (row, col), row < col
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned off_index(input int unsigned row, input int unsigned col);
    case ({
      2'(row), 2'(col)
    })
      4'b0001: return 0;
      4'b0010: return 1;
      4'b0011: return 2;
      4'b0110: return 3;
      4'b0111: return 4;
      default: return 5;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
