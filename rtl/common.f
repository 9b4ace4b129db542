rtl/pkg/ane_pkg.sv
rtl/common/ane_cordic_pkg.sv
rtl/common/ane_recip_pkg.sv
rtl/common/ane_delay.sv
rtl/common/ane_ram_sp.sv
rtl/common/ane_ram_1r1w.sv
rtl/common/ane_fifo.sv
rtl/common/ane_cmul.sv
rtl/common/ane_cordic_vec.sv
rtl/common/ane_cordic_rot.sv
rtl/common/ane_recip.sv
