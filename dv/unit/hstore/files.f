-f rtl/common.f
-f rtl/macro_models.f
-f rtl/mmse.f
dv/unit/hstore/tb_ane_hstore.sv
