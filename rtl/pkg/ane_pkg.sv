// Shared types, numerology and inter-unit records of the receiver
package ane_pkg;

  // Sizes
  localparam int unsigned N_ANT = 4;
  localparam int unsigned ANT_CNT_W = $clog2(N_ANT + 1);
  localparam int unsigned N_SS_MAX = 4;
  localparam int unsigned FFT_N_MAX = 2048;
  localparam int unsigned FFT_LOG2_MAX = 11;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned SIG_W = 16;
  localparam int unsigned BIN_W = 16;
  localparam int unsigned TONE_W = 12;
  localparam int unsigned TONE_MAX_W = TONE_W - 1;
  localparam int unsigned BIN_IDX_W = 11;
  localparam int unsigned PAIR_IDX_W = BIN_IDX_W - 1;
  localparam int unsigned N_LANES = 2;
  localparam int unsigned SCNT_W = 32;
  localparam int unsigned PPDU_W = 8;
  localparam int unsigned DSYM_W = 9;
  localparam int unsigned NSYM_W = 10;
  localparam int unsigned OFFSET_W = 21;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned PILOT_IDX_W = 6;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned MAN_W = 12;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned MAX_BITS = 12;
  localparam int unsigned BEAT_LLRS = 48;
  localparam int unsigned BEAT_W = BEAT_LLRS * LLR_W;
  localparam int unsigned INGRESS_DEPTH = 4096;
  localparam int unsigned INGRESS_AW = 12;
  localparam int unsigned HDR_BITS = 48;
  localparam int unsigned HDR_INFO_W = 32;
  localparam int unsigned LDPC_W = 13;
  localparam int unsigned MID_PERIOD_W = 2;
  localparam int unsigned MID_IDX_W = 2;
  localparam int unsigned MID_CNT_W = 5;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned RPT_W = 256;
  localparam int unsigned FRAMER_FIFO_DEPTH = 128;
  localparam int unsigned SYMBUF_BANKS = 2;
  localparam int unsigned RSSI_W = 32;
  localparam int unsigned SAT_COUNT_W = 6;
  localparam int unsigned INSTANCE_W = 4;

  // Estimator outputs
  localparam int unsigned ICFO_SHIFT_W = 2;
  localparam int unsigned OMEGA_W = 32;
  localparam int unsigned EPS_W = 24;

  // Quarter-dB conversion
  localparam int unsigned QDB_VALUE_W = 32;
  localparam int unsigned QDB_EXP_W = 8;
  localparam int unsigned QDB_W = 16;

  // Register fields
  localparam int unsigned DET_THRESH_W = 16;
  localparam int unsigned DET_POWER_W = 2 * SAMPLE_W + 2 + FFT_LOG2_MAX - 4;
  localparam int unsigned DET_PLATEAU_W = 8;
  localparam int unsigned FT_WINDOW_W = 12;
  localparam int unsigned HDR_TIMEOUT_W = 16;
  localparam int unsigned LOSS_SHIFT_W = 4;
  localparam int unsigned SMOOTH_THRESH_W = 16;
  localparam int unsigned LLR_SHIFT_W = 4;
  localparam int unsigned TRACK_MU_W = 4;

  // Pilot grid: pilots at +-(PILOT_FIRST + PILOT_STEP * j)
  localparam int unsigned PILOT_FIRST = 17;
  localparam int unsigned PILOT_STEP = 30;
  localparam int unsigned ICFO_TONES = 16;

  // Fixed read latencies between units
  localparam int unsigned INGRESS_RD_LAT = 3;
  localparam int unsigned WSTORE_RD_LAT = 3;

  // Identification
  localparam logic [31:0] ANE_ID = 32'h414E_4558;
  localparam logic [31:0] ANE_VERSION = 32'h0001_0005;

  // Carrier and PPDU settings
  typedef enum logic [1:0] {
    BW_80   = 2'd0,
    BW_160  = 2'd1,
    BW_320  = 2'd2,
    BW_RSVD = 2'd3
  } bw_e;

  typedef enum logic [2:0] {
    MOD_BPSK    = 3'd0,
    MOD_QPSK    = 3'd1,
    MOD_QAM16   = 3'd2,
    MOD_QAM64   = 3'd3,
    MOD_QAM256  = 3'd4,
    MOD_QAM1024 = 3'd5,
    MOD_QAM4096 = 3'd6,
    MOD_RSVD    = 3'd7
  } mod_e;

  typedef enum logic [1:0] {
    CP_1_16 = 2'd0,
    CP_1_8  = 2'd1,
    CP_1_4  = 2'd2,
    CP_RSVD = 2'd3
  } cp_e;

  typedef enum logic [3:0] {
    KIND_LTF1  = 4'd0,
    KIND_LTF2  = 4'd1,
    KIND_HDR   = 4'd2,
    KIND_MLTF1 = 4'd3,
    KIND_MLTF2 = 4'd4,
    KIND_MLTF3 = 4'd5,
    KIND_MLTF4 = 4'd6,
    KIND_DATA  = 4'd7,
    KIND_MID   = 4'd8
  } kind_e;

  // Midamble period code of the header: 0 none, then 16, 32 and 64 symbols
  typedef enum logic [MID_PERIOD_W-1:0] {
    MID_NONE = 2'd0,
    MID_16   = 2'd1,
    MID_32   = 2'd2,
    MID_64   = 2'd3
  } mid_period_e;

  typedef enum logic [3:0] {
    ABORT_NONE        = 4'd0,
    ABORT_HDR_CRC     = 4'd1,
    ABORT_HDR_RANGE   = 4'd2,
    ABORT_HDR_TIMEOUT = 4'd3,
    ABORT_OVERFLOW    = 4'd4,
    ABORT_SIG_LOSS    = 4'd5,
    ABORT_RESET_CFG   = 4'd6
  } abort_e;

  // Samples and bins
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } cs12_t;

  typedef struct packed {
    logic signed [SIG_W-1:0] re;
    logic signed [SIG_W-1:0] im;
  } cs16_t;

  typedef cs12_t [N_ANT-1:0] ant12_t;
  typedef cs16_t [N_ANT-1:0] ant16_t;

  // Two samples or bins per antenna: [0] first, [1] second of the pair
  typedef ant12_t [1:0] ant12_pair_t;
  typedef ant16_t [1:0] ant16_pair_t;

  // Unsigned mini-float: man * 2^(exp - MAN_W + 1), man normalized unless zero
  typedef struct packed {
    logic signed [EXP_W-1:0] exp;
    logic [MAN_W-1:0] man;
  } mfloat_t;

  // Symbol tag carried from the feeder to the framer. A MID symbol carries
  // the index of the data symbol that follows its midamble in dsym, and its
  // own index within the midamble in mid.
  typedef struct packed {
    logic [PPDU_W-1:0] ppdu;
    kind_e kind;
    logic [DSYM_W-1:0] dsym;
    logic [MID_IDX_W-1:0] mid;
    logic last;
    logic [OFFSET_W-1:0] offset;
  } tag_t;

  // Decoded header fields
  typedef struct packed {
    logic [LDPC_W-1:0] ldpc;
    mid_period_e mid_period;
    logic [NSYM_W-1:0] n_sym;
    cp_e cp;
    mod_e modulation;
    logic [1:0] n_ss_m1;
  } hdr_fields_t;

  // Per-PPDU context entry, indexed by ppdu[0]
  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    logic hdr_ok;
    logic aborted;
    hdr_fields_t hdr;
    logic [SCNT_W-1:0] ltf_cnt;
    logic [NCO_W-1:0] cfo;
  } ctx_t;

  typedef ctx_t [1:0] ctx_table_t;

  // Live carrier settings
  typedef struct packed {
    bw_e bw;
    logic [N_ANT-1:0] ant_mask;
  } carrier_t;

  // Decision-directed update settings, latched per PPDU
  typedef struct packed {
    logic enable;
    logic [TRACK_MU_W-1:0] mu;
  } track_cfg_t;

  typedef track_cfg_t [1:0] track_table_t;

  // Refresh write pointer: the last refresh record that the updater issued
  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    logic [DSYM_W-1:0] dsym;
    logic signed [TONE_W-1:0] tone;
  } refresh_ptr_t;

  // Configuration from the register block
  typedef struct packed {
    logic enable;
    carrier_t carrier;
    logic [DET_THRESH_W-1:0] det_thresh;
    logic [DET_PLATEAU_W-1:0] det_plateau;
    logic [FT_WINDOW_W-1:0] ft_window;
    logic [HDR_TIMEOUT_W-1:0] hdr_timeout;
    logic [LOSS_SHIFT_W-1:0] loss_shift;
    logic [SMOOTH_THRESH_W-1:0] smooth_thresh;
    logic smooth_off;
    logic [LLR_SHIFT_W-1:0] llr_shift;
    logic dbg_en;
    track_cfg_t track;
  } cfg_t;

  // Live samples from the ingress buffer
  typedef struct packed {
    logic valid;
    logic [SCNT_W-1:0] cnt;
    ant12_t s;
  } live_t;

  // Packet detection
  typedef struct packed {
    logic valid;
    logic [SCNT_W-1:0] cnt;
    logic [NCO_W-1:0] coarse_cfo;
  } det_t;

  // Fine timing verdict
  typedef struct packed {
    logic valid;
    logic found;
    logic [SCNT_W-1:0] ltf_cnt;
    logic [NCO_W-1:0] cfo;
  } sync_t;

  // Symbol descriptor from the sequencer to the feeder
  typedef struct packed {
    logic [SCNT_W-1:0] start_cnt;
    logic [NCO_W-1:0] cfo;
    tag_t tag;
  } desc_t;

  // Feeder to FFT, window samples n and n + N/2 in s[0] and s[1]
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic dummy;
    ant16_pair_t s;
    tag_t tag;
  } fft_in_t;

  // FFT to symbol buffer, bins 2k and 2k + 1 in y[0] and y[1], k in
  // bit-reversed order
  typedef struct packed {
    logic valid;
    logic [PAIR_IDX_W-1:0] pair;
    logic last;
    ant16_pair_t y;
    tag_t tag;
  } fft_out_t;

  // Integer CFO verdict of the estimator
  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    logic signed [ICFO_SHIFT_W-1:0] shift;
  } icfo_t;

  // Training tones to the estimator, two adjacent tones per cycle:
  // y[0] at tone and y[1] at tone + 1
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic signed [TONE_W-1:0] tone;
    ant16_pair_t y;
    tag_t tag;
  } train_t;

  // HDR and DATA tones to the detector
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic pilot;
    logic [PILOT_IDX_W-1:0] pidx;
    logic signed [TONE_W-1:0] tone;
    ant16_t y;
    tag_t tag;
  } ytone_t;

  // Channel estimate per tone, H[rx][stream]
  typedef enum logic [1:0] {
    PASS_HDR     = 2'd0,
    PASS_MIMO    = 2'd1,
    PASS_MID     = 2'd2,
    PASS_REFRESH = 2'd3
  } pass_e;

  typedef cs16_t [N_SS_MAX-1:0] hrow_t;

  typedef struct packed {
    logic valid;
    pass_e pass;
    logic first;
    logic last;
    logic [PPDU_W-1:0] ppdu;
    logic [1:0] n_ss_m1;
    logic signed [TONE_W-1:0] tone;
    hrow_t [N_ANT-1:0] h;
    mfloat_t sigma2;
  } hrec_t;

  // One record per MMSE lane: lane 0 takes the even tone, lane 1 the odd one
  typedef hrec_t [N_LANES-1:0] hrec_lanes_t;

  // Phase and slope prior for the pilot tracker
  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    logic signed [ANGLE_W-1:0] phase0;
    logic signed [OMEGA_W-1:0] omega;
    logic signed [ANGLE_W-1:0] ramp;
    logic signed [EPS_W-1:0] eps;
  } prior_t;

  // Weight record per tone, G[stream][rx]
  typedef cs16_t [N_ANT-1:0] grow_t;

  typedef struct packed {
    grow_t [N_SS_MAX-1:0] g;
    logic signed [N_SS_MAX-1:0][EXP_W-1:0] exp;
    mfloat_t [N_SS_MAX-1:0] sinr;
  } wrec_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic signed [TONE_W-1:0] tone;
  } wrd_t;

  // Weight pass status per bank. mid_done counts the midamble passes of the
  // bank's PPDU whose last tone has been written.
  typedef struct packed {
    logic [1:0] hdr_done;
    logic [1:0] mimo_done;
    logic [1:0][MID_CNT_W-1:0] mid_done;
  } wflag_t;

  typedef mfloat_t [N_SS_MAX-1:0] sinr_vec_t;

  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    sinr_vec_t mean_sinr;
  } sinr_rpt_t;

  // Equalized tones, Q8 grid on each axis
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic pilot;
    logic [PILOT_IDX_W-1:0] pidx;
    logic signed [TONE_W-1:0] tone;
    cs16_t [N_SS_MAX-1:0] x;
    sinr_vec_t sinr;
    tag_t tag;
  } eq_t;

  // Soft bits per tone
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [MAX_BITS-1:0] llr_tone_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [3:0] n_bits;
    llr_tone_t [N_SS_MAX-1:0] llr;
    tag_t tag;
  } llr_rec_t;

  // LLR output TUSER
  typedef struct packed {
    logic [DSYM_W-1:0] dsym;
    logic [PPDU_W-1:0] ppdu;
    logic abort;
    logic last_sym;
    logic first_sym;
    logic last_beat;
    logic first_beat;
    logic [1:0] stream;
  } llr_user_t;

  localparam int unsigned LLR_USER_W = $bits(llr_user_t);

  // Debug tap record. The tap shows HDR and DATA tones only, whose kinds
  // fit the tap's three-bit field.
  localparam int unsigned DBG_KIND_W = 3;

  typedef struct packed {
    cs16_t [N_SS_MAX-1:0] x;
    logic signed [TONE_W-1:0] tone;
    logic [DSYM_W-1:0] dsym;
    logic [DBG_KIND_W-1:0] kind;
    logic [PPDU_W-1:0] ppdu;
  } dbg_t;

  localparam int unsigned DBG_W = $bits(dbg_t);

  // Abort broadcast
  typedef struct packed {
    logic valid;
    logic [PPDU_W-1:0] ppdu;
    abort_e reason;
  } abort_t;

  // Per-PPDU report record
  typedef struct packed {
    logic [63:0] reserved;
    logic [7:0] mid_count;
    logic [15:0] sat_count;
    logic [SCNT_W-1:0] ltf_cnt;
    logic [NCO_W-1:0] cfo;
    logic [3:0][7:0] snr_qdb;
    logic [QDB_W-1:0] rssi_qdb;
    logic [HDR_INFO_W-1:0] hdr_info;
    logic [7:0] flags;
    abort_e reason;
    logic [3:0] kind;
    logic [PPDU_W-1:0] ppdu;
  } report_t;

  // Events counted by the register block
  typedef struct packed {
    logic ppdu_ok;
    logic false_alarm;
    logic hdr_crc;
    logic hdr_range;
    logic hdr_timeout;
    logic overflow;
    logic sig_loss;
    logic rpt_drop;
    logic hdr_stale;
    logic detect;
    logic commit_refused;
    logic midamble;
  } stat_ev_t;

  // Numerology helpers
  function automatic logic [3:0] fft_log2(input bw_e bw);
    case (bw)
      BW_80:   return 4'd9;
      BW_160:  return 4'd10;
      default: return 4'd11;
    endcase
  endfunction

  function automatic logic [11:0] fft_size(input bw_e bw);
    return 12'd1 << fft_log2(bw);
  endfunction

  function automatic logic [TONE_MAX_W-1:0] tone_max(input bw_e bw);
    case (bw)
      BW_80:   return 11'd241;
      BW_160:  return 11'd481;
      default: return 11'd961;
    endcase
  endfunction

  function automatic logic [6:0] n_pilots(input bw_e bw);
    case (bw)
      BW_80:   return 7'd16;
      BW_160:  return 7'd32;
      default: return 7'd64;
    endcase
  endfunction

  function automatic logic [10:0] n_data_tones(input bw_e bw);
    case (bw)
      BW_80:   return 11'd464;
      BW_160:  return 11'd928;
      default: return 11'd1856;
    endcase
  endfunction

  function automatic logic [9:0] cp_len(input cp_e cp, input bw_e bw);
    logic [11:0] n;
    n = fft_size(bw);
    case (cp)
      CP_1_16: return 10'(n >> 4);
      CP_1_8:  return 10'(n >> 3);
      default: return 10'(n >> 2);
    endcase
  endfunction

  function automatic logic [3:0] bits_per_tone(input mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 4'd1;
      MOD_QPSK:    return 4'd2;
      MOD_QAM16:   return 4'd4;
      MOD_QAM64:   return 4'd6;
      MOD_QAM256:  return 4'd8;
      MOD_QAM1024: return 4'd10;
      default:     return 4'd12;
    endcase
  endfunction

  // Midambles
  function automatic logic [2:0] mid_log2(input mid_period_e period);
    return 3'(period) + 3'd3;
  endfunction

  function automatic logic [2:0] n_mid(input logic [1:0] n_ss_m1);
    case (n_ss_m1)
      2'd0:    return 3'd1;
      2'd1:    return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

endpackage
