rtl/pkg/ane_pkg.sv
-f rtl/macro_models.f
dv/gate/ane_ofdmrx_gates_wrap.sv
dv/gate/tb_ane_gate_reset.sv
