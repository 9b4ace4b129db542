// CORDIC constant tables, generated once from atan(2^-i) and the gain product
package ane_cordic_pkg;

  localparam int unsigned CORDIC_ITER_MAX = 31;

  // atan(2^-i) in units of 2^-32 turn
  function automatic logic [31:0] cordic_atan(input int unsigned i);
    case (i)
      0: return 32'd536870912;
      1: return 32'd316933406;
      2: return 32'd167458907;
      3: return 32'd85004756;
      4: return 32'd42667331;
      5: return 32'd21354465;
      6: return 32'd10679838;
      7: return 32'd5340245;
      8: return 32'd2670163;
      9: return 32'd1335087;
      10: return 32'd667544;
      11: return 32'd333772;
      12: return 32'd166886;
      13: return 32'd83443;
      14: return 32'd41722;
      15: return 32'd20861;
      16: return 32'd10430;
      17: return 32'd5215;
      18: return 32'd2608;
      19: return 32'd1304;
      20: return 32'd652;
      21: return 32'd326;
      22: return 32'd163;
      23: return 32'd81;
      24: return 32'd41;
      25: return 32'd20;
      26: return 32'd10;
      27: return 32'd5;
      28: return 32'd3;
      29: return 32'd1;
      30: return 32'd1;
      31: return 32'd0;
      default: return 32'd0;
    endcase
  endfunction

  // Product of 1 / sqrt(1 + 2^-2i) over the first n iterations, Q0.32
  function automatic logic [31:0] cordic_gain(input int unsigned n);
    case (n)
      1: return 32'd3037000500;
      2: return 32'd2716375826;
      3: return 32'd2635271635;
      4: return 32'd2614921743;
      5: return 32'd2609829388;
      6: return 32'd2608555990;
      7: return 32'd2608237621;
      8: return 32'd2608158028;
      9: return 32'd2608138129;
      10: return 32'd2608133154;
      11: return 32'd2608131911;
      12: return 32'd2608131600;
      13: return 32'd2608131522;
      14: return 32'd2608131503;
      15: return 32'd2608131498;
      16: return 32'd2608131497;
      default: return 32'd2608131496;
    endcase
  endfunction

endpackage
