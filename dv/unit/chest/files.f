-f rtl/common.f
-f rtl/macro_models.f
-f rtl/estim/ane_chest.f
dv/unit/chest/tb_ane_chest.sv
