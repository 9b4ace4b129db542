-f rtl/common.f
-f rtl/macro_models.f
-f rtl/sync/sync.f
dv/unit/sync/tb_ane_sync.sv
