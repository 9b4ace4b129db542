rtl/estim/ane_chest_pkg.sv
rtl/estim/ane_chest_lseq.sv
rtl/estim/ane_chest_store.sv
rtl/estim/ane_chest_angle.sv
rtl/estim/ane_chest_derot.sv
rtl/estim/ane_chest_smooth.sv
rtl/estim/ane_chest_mfloat.sv
rtl/estim/ane_chest_icfo.sv
rtl/estim/ane_chest_ltf.sv
rtl/estim/ane_chest_noise.sv
rtl/estim/ane_chest_mimo.sv
rtl/estim/ane_chest.sv
