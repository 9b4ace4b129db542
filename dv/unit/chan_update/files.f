-f rtl/common.f
-f rtl/macro_models.f
rtl/mmse/ane_mmse_pkg.sv
-f rtl/track/ane_track.f
dv/unit/chan_update/tb_ane_chan_update_bench.sv
dv/unit/chan_update/tb_ane_chan_update.sv
