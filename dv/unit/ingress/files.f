-f rtl/common.f
-f rtl/macro_models.f
-f rtl/ingress.f
dv/unit/ingress/tb_ane_ingress.sv
