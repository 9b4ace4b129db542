-f rtl/common.f
-f rtl/macro_models.f
-f rtl/mmse.f
dv/unit/mmse/tb_ane_mmse.sv
