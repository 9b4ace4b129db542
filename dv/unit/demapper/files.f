rtl/pkg/ane_pkg.sv
rtl/common/ane_delay.sv
rtl/backend/ane_demap_axis.sv
rtl/backend/ane_demap_llr.sv
rtl/backend/ane_demapper.sv
dv/unit/demapper/tb_ane_demapper.sv
