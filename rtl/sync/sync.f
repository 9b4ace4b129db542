rtl/sync/ane_ltf_ref_rom.sv
rtl/sync/ane_ltf_ref.sv
rtl/sync/ane_ltf_corr.sv
rtl/sync/ane_pkt_det.sv
rtl/sync/ane_fine_metric.sv
rtl/sync/ane_fine_energy.sv
rtl/sync/ane_fine_cfo.sv
rtl/sync/ane_fine_timing.sv
