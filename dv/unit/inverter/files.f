-f rtl/common.f
rtl/mmse/ane_mmse_pkg.sv
rtl/mmse/ane_mmse_norm.sv
rtl/mmse/ane_herm_inv_out.sv
rtl/mmse/ane_herm_inv_det.sv
rtl/mmse/ane_herm_inv_cmat.sv
rtl/mmse/ane_herm_inv_schur.sv
rtl/mmse/ane_herm_inv_kl.sv
rtl/mmse/ane_herm_inv.sv
dv/unit/inverter/tb_ane_herm_inv.sv
