rtl/pkg/ane_pkg.sv
rtl/common/ane_cordic_pkg.sv
rtl/common/ane_delay.sv
rtl/common/ane_cmul.sv
rtl/common/ane_ram_1r1w.sv
rtl/common/ane_cordic_vec.sv
rtl/common/ane_cordic_rot.sv
-f rtl/macro_models.f
rtl/mmse/ane_mmse_pkg.sv
rtl/track/ane_track_pkg.sv
rtl/backend/ane_track_angle_mul.sv
rtl/backend/ane_track_est.sv
rtl/backend/ane_pilot_track.sv
dv/unit/tracker/tb_ane_pilot_track.sv
