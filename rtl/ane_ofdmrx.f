-f rtl/common.f
-f rtl/ingress.f
-f rtl/sync/sync.f
-f rtl/fft.f
-f rtl/symbuf.f
-f rtl/estim/ane_chest.f
-f rtl/mmse.f
-f rtl/track/ane_track.f
-f rtl/backend.f
-f rtl/ctrl.f
rtl/top/ane_dbg_tap.sv
rtl/top/ane_ofdmrx.sv
