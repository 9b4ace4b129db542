rtl/mmse/ane_mmse_pkg.sv
rtl/mmse/ane_mmse_norm.sv
rtl/mmse/ane_herm_inv_out.sv
rtl/mmse/ane_herm_inv_det.sv
rtl/mmse/ane_herm_inv_cmat.sv
rtl/mmse/ane_herm_inv_schur.sv
rtl/mmse/ane_herm_inv_kl.sv
rtl/mmse/ane_herm_inv.sv
rtl/mmse/ane_gram.sv
rtl/mmse/ane_wform_rpt.sv
rtl/mmse/ane_wform.sv
rtl/mmse/ane_wstore.sv
rtl/mmse/ane_hstore.sv
rtl/mmse/ane_lane_mux.sv
