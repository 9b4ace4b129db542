-f rtl/common.f
-f rtl/macro_models.f
rtl/fft/ane_fft_pkg.sv
rtl/fft/ane_nco.sv
rtl/fft/ane_feeder.sv
dv/unit/feeder/tb_ane_feeder.sv
