+define+ANE_GATE_NETLIST
rtl/pkg/ane_pkg.sv
-f rtl/macro_models.f
dv/gate/ane_ofdmrx_gates_wrap.sv
-f dv/top/tb.f
