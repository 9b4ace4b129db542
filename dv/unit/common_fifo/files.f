-f rtl/common.f
-f rtl/macro_models.f
dv/unit/common_fifo/tb_ane_fifo.sv
