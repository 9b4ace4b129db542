rtl/pkg/ane_pkg.sv
rtl/ctrl/ane_csr.sv
dv/unit/csr/tb_ane_csr.sv
