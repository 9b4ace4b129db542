// FFT and feeder word lengths, lane types and pipeline constants
package ane_fft_pkg;
  import ane_pkg::*;

  // Word lengths
  localparam int unsigned FFT_FRAC_W = 2;
  localparam int unsigned FFT_DATA_W = 22;
  localparam int unsigned FFT_LOG2_W = 4;

  // Each SDF core transforms one half of the window, so positions count pairs
  localparam int unsigned FFT_CORE_LOG2_MAX = FFT_LOG2_MAX - 1;
  localparam int unsigned FFT_POS_W = FFT_CORE_LOG2_MAX;

  // Internal sample, one per antenna lane
  typedef struct packed {
    logic signed [FFT_DATA_W-1:0] re;
    logic signed [FFT_DATA_W-1:0] im;
  } fft_word_t;

  typedef fft_word_t [N_ANT-1:0] fft_lanes_t;

  // Pipeline depth in cycles, input and output registers included
  localparam int unsigned FFT_SPLIT_CYCLES = 4;
  localparam int unsigned FFT_BFLY_CYCLES = 1;
  localparam int unsigned FFT_TWIDDLE_CYCLES = 4;
  localparam int unsigned FFT_BFLY_STAGES = FFT_CORE_LOG2_MAX;
  localparam int unsigned FFT_TWIDDLE_SITES = FFT_CORE_LOG2_MAX / 2 - 1;
  localparam int unsigned FFT_PIPE_CYCLES = 2 + FFT_SPLIT_CYCLES + FFT_BFLY_STAGES * FFT_BFLY_CYCLES
      + FFT_TWIDDLE_SITES * FFT_TWIDDLE_CYCLES;

  // Bins leave as DFT(x) / 2^S
  function automatic logic [FFT_LOG2_W-1:0] fft_scale(input bw_e bw);
    case (bw)
      BW_80, BW_160:   return FFT_LOG2_W'(6);
      BW_320, BW_RSVD: return FFT_LOG2_W'(7);
      default:         return FFT_LOG2_W'(7);
    endcase
  endfunction

  // Feeder sideband carried next to each sample
  typedef struct packed {
    logic first;
    logic last;
    logic dummy;
    tag_t tag;
  } feed_side_t;

endpackage
