rtl/pkg/ane_pkg.sv
rtl/mmse/ane_mmse_pkg.sv
rtl/mmse/ane_lane_mux.sv
dv/unit/lane_mux/tb_ane_lane_mux.sv
