rtl/pkg/ane_pkg.sv
rtl/common/ane_delay.sv
rtl/common/ane_cmul.sv
rtl/backend/ane_detector.sv
dv/unit/detector/tb_ane_detector.sv
