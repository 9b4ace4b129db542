rtl/pkg/ane_pkg.sv
rtl/common/ane_ram_sp.sv
-f rtl/macro_models.f
rtl/symbuf/ane_symbuf.sv
dv/unit/symbuf_track/tb_ane_symbuf_track.sv
