rtl/pkg/ane_pkg.sv
rtl/common/ane_ram_1r1w.sv
rtl/common/ane_fifo.sv
rtl/macro_models/fakeregfile_128x64.sv
rtl/backend/ane_framer_pkg.sv
rtl/backend/ane_llr_packer.sv
rtl/backend/ane_llr_framer.sv
dv/unit/framer/tb_ane_llr_framer.sv
