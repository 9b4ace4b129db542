// Midamble fields of the case's PPDUs, from their headers
package ane_tb_mid_pkg;
  import ane_pkg::*;
  import ane_tb_pkg::*;

  localparam int HDR_MID_LSB = 17;
  localparam int BLOCK_SYMBOLS = 32;

  function automatic longint fft_points(int index);
    return longint'(fft_size(ppdu_bw(index)));
  endfunction

  function automatic longint cp_samples(int index);
    return longint'(cp_len(cp_e'(ppdu_table[index].cp), ppdu_bw(index)));
  endfunction

  // Midamble period M in data symbols, 0 for none
  function automatic int mid_period(int index);
    case (ppdu_table[index].hdr[HDR_MID_LSB+:2])
      2'd1: return 16;
      2'd2: return 32;
      2'd3: return 64;
      default: return 0;
    endcase
  endfunction

  // MID symbols per midamble
  function automatic int mid_symbols(int index);
    case (ppdu_table[index].n_ss)
      1: return 1;
      2: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int midamble_count(int index);
    int period;
    period = mid_period(index);
    if (period == 0 || ppdu_table[index].n_sym < 1) return 0;
    return (ppdu_table[index].n_sym - 1) / period;
  endfunction

  function automatic int midambles_before(int index, int dsym);
    int period;
    period = mid_period(index);
    if (period == 0) return 0;
    return dsym / period;
  endfunction

  // Samples of one whole midamble, CP 1/4 included
  function automatic longint midamble_samples(int index);
    return longint'(mid_symbols(index)) * 5 * fft_points(index) / 4;
  endfunction

  // Data and midamble samples of the PPDU
  function automatic longint payload_samples(int index);
    return longint'(ppdu_table[index].n_sym) * (fft_points(index) + cp_samples(index))
        + longint'(midamble_count(index)) * midamble_samples(index);
  endfunction

  // First sample from T0 of MID symbol m of midamble j, CP included
  function automatic longint mid_first(int index, int j, int m);
    longint n;
    n = fft_points(index);
    return 2 * n + 25 * n / 4
        + longint'(j) * longint'(mid_period(index)) * (n + cp_samples(index))
        + longint'((j - 1) * mid_symbols(index) + m) * 5 * n / 4;
  endfunction

  // Last sample from T0 of the window that the feeder takes before the last
  // MID symbol of midamble j: the MID symbol before it, or the data symbol
  // j M - 1 when the midamble has one symbol
  function automatic longint mid_before_last(int index, int j);
    longint n;
    n = fft_points(index);
    if (mid_symbols(index) > 1) return mid_first(index, j, mid_symbols(index) - 2) + 5 * n / 4 - 1;
    return mid_first(index, j, 0) - 1;
  endfunction

  // Sample position of an offset from T0, stretched by the sampling offset that
  // the PPDU's last sample shows
  function automatic longint from_t0(int index, longint offset);
    longint n;
    real stretch;
    n = fft_points(index);
    stretch = real'(ppdu_table[index].last + 1 - ppdu_table[index].t0)
        / real'(2 * n + 25 * n / 4 + payload_samples(index));
    return ppdu_table[index].t0 + longint'(real'(offset) * stretch);
  endfunction

endpackage
