dv/top/ane_tb_pkg.sv
dv/top/ane_tb_mid_pkg.sv
dv/top/ane_tb_frontend.sv
dv/top/ane_tb_hdr_decoder.sv
dv/top/ane_tb_llr_sink.sv
dv/top/ane_tb_rpt_sink.sv
dv/top/ane_tb_dbg_tap.sv
dv/top/ane_tb_targets.sv
dv/top/ane_tb_midamble.sv
dv/top/ane_tb_cover.sv
dv/top/ane_tb_train_start.sv
dv/top/tb_ane_ofdmrx.sv
