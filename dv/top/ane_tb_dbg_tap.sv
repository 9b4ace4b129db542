// Debug tap reader: tone order and EVM of the equalized tones on the Q8 grid
module ane_tb_dbg_tap
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  logic [DBG_W-1:0] i_data
);

  // Symbol being shown
  bit in_symbol;
  bit [PPDU_W-1:0] ppdu;
  kind_e kind;
  bit [DSYM_W-1:0] dsym;
  int last_tone;
  int tones;

  // Per-symbol EVM of the lower and upper half band under +TAP_DETAIL
  bit detail = $test$plusargs("TAP_DETAIL");
  real band_error[2];
  real band_model_error[2];
  real band_ideal[2];

  // DATA tones of received PPDUs as the tap shows them, under +TAP_DUMP=file:
  // case index, data symbol, tone, then I and Q of streams 0 to 3
  int dump = 0;
  string dump_path;

  initial begin
    if ($value$plusargs("TAP_DUMP=%s", dump_path)) begin
      dump = $fopen(dump_path, "w");
      if (dump == 0) $fatal(1, "cannot open %s", dump_path);
    end
  end

  function automatic bw_e symbol_bw();
    if (ppdu_table.size() == 0) return bw_e'(summary_int("bw", 0));
    return ppdu_bw(case_index(int'(ppdu)));
  endfunction

  function automatic void close_symbol();
    int expected;
    expected = int'(n_data_tones(symbol_bw()));

    // An abort can cut the symbol on the tap of a PPDU that may be aborted
    if (tones != expected && ppdu_table.size() != 0 && may_abort(case_index(int'(ppdu)))) begin
      $display("tap PPDU %0d kind %0d symbol %0d: %0d tones before the abort", ppdu, kind, dsym,
               tones);
      if (kind == KIND_DATA)
        tap_cut_symbols[case_index(int'(ppdu))] = tap_cut_symbols.exists(case_index(int'(ppdu)))
            ? tap_cut_symbols[case_index(int'(ppdu))] + 1 : 1;
    end else
      check(tones == expected, $sformatf("tap PPDU %0d kind %0d symbol %0d: %0d tones, expected %0d",
                                         ppdu, kind, dsym, tones, expected));
    if (detail && kind == KIND_DATA && band_ideal[0] > 0.0 && band_ideal[1] > 0.0)
      $display("tap PPDU %0d symbol %0d: EVM lower %0.2f upper %0.2f dB, model %0.2f %0.2f dB",
               ppdu, dsym, db10(band_error[0], band_ideal[0]), db10(band_error[1], band_ideal[1]),
               db10(band_model_error[0], band_ideal[0]), db10(band_model_error[1], band_ideal[1]));
    in_symbol = 1'b0;
    if (dump != 0) $fflush(dump);
  endfunction

  function automatic void add_tone(dbg_t record);
    int index;
    int present;
    bit [31:0] key;
    eq_exp_t expected;
    real error_i, error_q, model_i, model_q, ideal_i, ideal_q;
    int band;

    index = case_index(int'(record.ppdu));
    if (!reason_allowed(index, REASON_OK) && record.kind == KIND_DATA) return;
    key = eq_key(index, int'(record.kind), int'(record.dsym), int'(record.tone));
    if (!eq_table.exists(key)) begin
      check(0, $sformatf("tap PPDU %0d kind %0d symbol %0d tone %0d not in the model", record.ppdu,
                         record.kind, record.dsym, record.tone));
      return;
    end
    expected = eq_table[key];
    present = (record.kind == KIND_DATA) ? ppdu_table[index].n_ss : 1;
    if (dump != 0 && record.kind == KIND_DATA)
      $fdisplay(dump, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", index, record.dsym,
                $signed(record.tone), $signed(record.x[0].re), $signed(record.x[0].im),
                $signed(record.x[1].re), $signed(record.x[1].im), $signed(record.x[2].re),
                $signed(record.x[2].im), $signed(record.x[3].re), $signed(record.x[3].im));
    band = $signed(record.tone) > 0;
    for (int i = 0; i < present; i++) begin
      ideal_i = real'($signed(expected.ideal[2*i]));
      ideal_q = real'($signed(expected.ideal[2*i+1]));
      model_i = real'($signed(expected.x[2*i]));
      model_q = real'($signed(expected.x[2*i+1]));
      error_i = real'($signed(record.x[i].re)) - ideal_i;
      error_q = real'($signed(record.x[i].im)) - ideal_q;
      if (record.kind == KIND_DATA) begin
        tap_error_power += error_i * error_i + error_q * error_q;
        tap_ideal_power += ideal_i * ideal_i + ideal_q * ideal_q;
        tap_model_power += (real'($signed(record.x[i].re)) - model_i) ** 2
                         + (real'($signed(record.x[i].im)) - model_q) ** 2;
        tap_data_tones++;
        band_error[band] += error_i * error_i + error_q * error_q;
        band_model_error[band] += (model_i - ideal_i) ** 2 + (model_q - ideal_q) ** 2;
        band_ideal[band] += ideal_i * ideal_i + ideal_q * ideal_q;

        // Last data symbols of each PPDU, for the update's benefit
        if (int'(record.dsym) >= ppdu_table[index].n_sym - summary_int("evm_tail_symbols", 0)
            && summary.exists("evm_tail_symbols")) begin
          tap_tail_error_power += error_i * error_i + error_q * error_q;
          tap_tail_ideal_power += ideal_i * ideal_i + ideal_q * ideal_q;
          if (i == 0) tap_tail_tones++;
        end
      end else begin
        tap_hdr_error_power += error_i * error_i + error_q * error_q;
        tap_hdr_ideal_power += ideal_i * ideal_i + ideal_q * ideal_q;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    dbg_t record;
    if (!i_rst_n) begin
      in_symbol = 1'b0;
    end else if (i_valid) begin
      record = dbg_t'(i_data);
      tap_records++;
      if (in_symbol && (record.ppdu != ppdu || record.kind != kind || record.dsym != dsym))
        close_symbol();
      if (!in_symbol) begin
        in_symbol = 1'b1;
        ppdu = record.ppdu;
        kind = kind_e'(record.kind);
        dsym = record.dsym;
        tones = 0;
        last_tone = -100000;
        band_error = '{0.0, 0.0};
        band_model_error = '{0.0, 0.0};
        band_ideal = '{0.0, 0.0};
        check(record.kind == KIND_HDR || record.kind == KIND_DATA,
              $sformatf("tap PPDU %0d shows kind %0d", record.ppdu, record.kind));
      end
      check(int'(record.tone) > last_tone && is_data_tone(symbol_bw(), int'(record.tone)),
            $sformatf("tap PPDU %0d kind %0d symbol %0d: tone %0d after %0d", record.ppdu,
                      record.kind, record.dsym, record.tone, last_tone));
      last_tone = int'(record.tone);
      tones++;
      if (ppdu_table.size() != 0) add_tone(record);
      if (tones == int'(n_data_tones(symbol_bw()))) close_symbol();
    end
  end

endmodule
