-f rtl/common.f
-f rtl/macro_models.f
dv/unit/common_ram/tb_ane_ram.sv
