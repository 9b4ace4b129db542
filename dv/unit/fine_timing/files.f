-f rtl/common.f
-f rtl/macro_models.f
rtl/sync/ane_ltf_ref_rom.sv
rtl/sync/ane_ltf_ref.sv
rtl/sync/ane_fine_energy.sv
rtl/sync/ane_fine_cfo.sv
rtl/sync/ane_fine_timing.sv
dv/unit/fine_timing/ane_fine_metric.sv
dv/unit/fine_timing/tb_ane_fine_timing.sv
