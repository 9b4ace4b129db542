// Types private to the LLR framer
package ane_framer_pkg;

  import ane_pkg::*;

  localparam int unsigned COUNT_W = $clog2(BEAT_LLRS + 1);

  // Fields shared by every beat of one symbol and stream
  typedef struct packed {
    logic [PPDU_W-1:0] ppdu;
    logic [DSYM_W-1:0] dsym;
    logic [1:0] n_ss_m1;
    logic last_sym;
  } beat_info_t;

  // One FIFO entry
  typedef struct packed {
    beat_info_t info;
    logic first_beat;
    logic last_beat;
    logic [COUNT_W-1:0] count;
    logic [BEAT_W-1:0] data;
  } beat_t;

  localparam int unsigned BEAT_ENTRY_W = $bits(beat_t);

endpackage
