// Records and word lengths of the MMSE weight pipeline
package ane_mmse_pkg;

  import ane_pkg::*;

  // Word lengths
  localparam int unsigned M_W = 24;
  localparam int unsigned MEXP_W = 12;
  localparam int unsigned P_FRAC = 8;
  localparam int unsigned P_RAW_W = 2 * SIG_W + 3 + P_FRAC;
  localparam int unsigned RECIP_OUT_W = 24;
  localparam int unsigned RECIP_EXP_W = 8;
  localparam int unsigned H_DELAY_AW = 7;

  // Pipeline latencies
  localparam int unsigned RECIP_LAT = 8;
  localparam int unsigned NORM_LAT = 2;
  localparam int unsigned GRAM_LAT = 3 + NORM_LAT;
  localparam int unsigned WFORM_LAT = RECIP_LAT + 8 + NORM_LAT;
  localparam int unsigned INV_OUT_LAT = 7 + 2 * NORM_LAT;

  // Inverter schedule, in cycles after its input register
  localparam int unsigned INV_ST_CN = 2 + NORM_LAT;
  localparam int unsigned INV_ST_C = INV_ST_CN + 2;
  localparam int unsigned INV_ST_FN = INV_ST_C + 4 + NORM_LAT;
  localparam int unsigned INV_ST_RA = INV_ST_CN + RECIP_LAT;
  localparam int unsigned INV_ST_Q = (INV_ST_FN > INV_ST_RA) ? INV_ST_FN : INV_ST_RA;
  localparam int unsigned INV_ST_EN = INV_ST_Q + 3 + NORM_LAT;
  localparam int unsigned INV_ST_DE = INV_ST_EN + 2 + NORM_LAT;
  localparam int unsigned INV_ST_RE = INV_ST_DE + RECIP_LAT;
  localparam int unsigned INV_ST_KN = INV_ST_EN + 4 + NORM_LAT;
  localparam int unsigned INV_ST_LN = INV_ST_KN + 3 + NORM_LAT;
  localparam int unsigned INV_ST_F = (INV_ST_RE > INV_ST_LN) ? INV_ST_RE : INV_ST_LN;
  localparam int unsigned INV_LAT = 1 + INV_ST_F + INV_OUT_LAT;

  // Lane record to its weight write
  localparam int unsigned LANE_LAT = GRAM_LAT + INV_LAT + WFORM_LAT;

  // Identity padding of unused streams after scale-in
  localparam logic signed [M_W-1:0] PAD_ONE = M_W'(1) <<< (M_W - 2);

  typedef logic signed [M_W-1:0] mval_t;
  typedef logic signed [MEXP_W-1:0] mexp_t;
  typedef logic [M_W-1:0] mman_t;

  // Exponent range. Sums of exponents saturate to it instead of wrapping, and
  // an all-zero group takes the lowest exponent.
  localparam mexp_t MEXP_MIN = {1'b1, {(MEXP_W - 1) {1'b0}}};
  localparam mexp_t MEXP_MAX = {1'b0, {(MEXP_W - 1) {1'b1}}};

  typedef logic signed [MEXP_W+1:0] mexp_wide_t;

  function automatic mexp_t exp_sat(input mexp_wide_t sum);
    if (sum > mexp_wide_t'(MEXP_MAX)) begin
      return MEXP_MAX;
    end else if (sum < mexp_wide_t'(MEXP_MIN)) begin
      return MEXP_MIN;
    end else begin
      return mexp_t'(sum);
    end
  endfunction

  function automatic mexp_t exp_add(input mexp_t a, input mexp_t b);
    return exp_sat(mexp_wide_t'(a) + mexp_wide_t'(b));
  endfunction

  // Difference of two exponents, exact in the wide type
  function automatic mexp_wide_t exp_diff(input mexp_t a, input mexp_t b);
    return mexp_wide_t'(a) - mexp_wide_t'(b);
  endfunction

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

  // Products and sums inside the inverter
  localparam int unsigned INV_PROD_W = 2 * M_W;
  localparam int unsigned INV_SUM_W = 2 * M_W + 2;

  typedef logic signed [INV_PROD_W-1:0] inv_prod_t;
  typedef logic signed [INV_SUM_W-1:0] inv_sum_t;

  typedef struct packed {
    inv_prod_t rr;
    inv_prod_t ii;
    inv_prod_t ri;
    inv_prod_t ir;
  } inv_cprod_t;

  typedef struct packed {
    inv_sum_t re;
    inv_sum_t im;
  } inv_csum_t;

  // Difference of two products over two stages: the low half with its
  // borrow, then the high half
  localparam int unsigned INV_LOW_W = INV_SUM_W / 2;
  localparam int unsigned INV_HIGH_W = INV_SUM_W - INV_LOW_W;

  typedef struct packed {
    logic [INV_HIGH_W-1:0] a_high;
    logic [INV_HIGH_W-1:0] b_high;
    logic [INV_LOW_W:0] low;
  } inv_split_diff_t;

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
    logic [PPDU_W-1:0] ppdu;
    logic signed [TONE_W-1:0] tone;
    wrec_t w;
    mfloat_t sinr_scale;
  } wwr_t;

  typedef wwr_t [N_LANES-1:0] wwr_lanes_t;
  typedef herm_t [N_LANES-1:0] herm_lanes_t;

  // Tone stores: an even-tone and an odd-tone half of 960 words each
  localparam int unsigned HALF_DEPTH = 960;
  localparam int unsigned HALF_AW = $clog2(HALF_DEPTH);
  localparam int unsigned HSTORE_RD_LAT = 2;

  typedef hrow_t [N_ANT-1:0] hmat_t;

  // H store read: one pair word, per-half enables ([0] even half)
  typedef struct packed {
    logic [N_LANES-1:0] valid;
    logic [HALF_AW-1:0] word;
  } hrd_t;

  typedef struct packed {
    logic [N_LANES-1:0]  valid;
    hmat_t [N_LANES-1:0] h;
  } hwords_t;

  localparam mfloat_t MFLOAT_ONE = '{exp: '0, man: MAN_W'(1) << (MAN_W - 1)};

  // Tones -961..-2 count 0..959 and 2..961 count 960..1919, and tone k sits
  // at word count / 2 of half k mod 2, so both tones of an ascending pair
  // share one word
  function automatic logic [HALF_AW-1:0] tone_word(input logic signed [TONE_W-1:0] tone);
    logic signed [TONE_W-1:0] count;
    count = (tone < 0) ? tone + TONE_W'(961) : tone + TONE_W'(958);
    return HALF_AW'(count >>> 1);
  endfunction

  // Four partial products of a complex multiply
  function automatic inv_cprod_t inv_cmul_parts(input mcplx_t a, input mcplx_t b);
    inv_cprod_t p;
    p.rr = a.re * b.re;
    p.ii = a.im * b.im;
    p.ri = a.re * b.im;
    p.ir = a.im * b.re;
    return p;
  endfunction

  function automatic inv_split_diff_t inv_diff_low(input inv_prod_t a, input inv_prod_t b);
    inv_split_diff_t d;
    d.a_high = INV_HIGH_W'(a >>> INV_LOW_W);
    d.b_high = INV_HIGH_W'(b >>> INV_LOW_W);
    d.low = {1'b0, a[INV_LOW_W-1:0]} - {1'b0, b[INV_LOW_W-1:0]};
    return d;
  endfunction

  function automatic inv_sum_t inv_diff_high(input inv_split_diff_t d);
    return {d.a_high - d.b_high - INV_HIGH_W'(d.low[INV_LOW_W]), d.low[INV_LOW_W-1:0]};
  endfunction

  function automatic inv_prod_t inv_mul(input mval_t a, input mval_t b);
    return a * b;
  endfunction

  // Scalar mantissa times a signed entry
  function automatic inv_sum_t inv_mul_man(input mval_t a, input mman_t m);
    return INV_SUM_W'(a) * $signed({1'b0, m});
  endfunction

  // Off-diagonal slot of entry (row, col), row < col. Rows and columns run
  // from 0 to 3, so only two bits of each are read.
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
