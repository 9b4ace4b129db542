rtl/backend/ane_demap_axis.sv
rtl/backend/ane_demap_llr.sv
rtl/backend/ane_demapper.sv
rtl/backend/ane_detector.sv
rtl/backend/ane_track_angle_mul.sv
rtl/backend/ane_track_est.sv
rtl/backend/ane_pilot_track.sv
rtl/backend/ane_framer_pkg.sv
rtl/backend/ane_llr_packer.sv
rtl/backend/ane_llr_framer.sv
