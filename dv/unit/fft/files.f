-f rtl/common.f
-f rtl/macro_models.f
rtl/fft/ane_fft_pkg.sv
rtl/fft/ane_fft_twiddle_pkg.sv
rtl/fft/ane_fft_twiddle_lut.sv
rtl/fft/ane_fft_bfly.sv
rtl/fft/ane_fft_twiddle.sv
rtl/fft/ane_fft_split.sv
rtl/fft/ane_fft_sdf.sv
rtl/fft/ane_fft.sv
dv/unit/fft/tb_ane_fft.sv
