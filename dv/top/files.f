-f rtl/ane_ofdmrx.f
-f rtl/macro_models.f
-f dv/top/tb.f
