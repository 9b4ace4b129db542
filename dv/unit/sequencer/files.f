rtl/pkg/ane_pkg.sv
rtl/common/ane_delay.sv
rtl/common/ane_ram_1r1w.sv
rtl/common/ane_fifo.sv
rtl/ctrl/ane_seq_qdb.sv
rtl/ctrl/ane_seq_issue.sv
rtl/ctrl/ane_seq_report.sv
rtl/ctrl/ane_sequencer.sv
dv/unit/sequencer/tb_ane_sequencer.sv
