-f rtl/common.f
-f rtl/macro_models.f
rtl/mmse/ane_mmse_pkg.sv
rtl/track/ane_track_pkg.sv
rtl/track/ane_refresh_loop.sv
dv/unit/refresh_loop/tb_ane_refresh_loop.sv
