-f rtl/common.f
dv/unit/common_math/tb_ane_math.sv
