rtl/ctrl/ane_seq_qdb.sv
rtl/ctrl/ane_seq_issue.sv
rtl/ctrl/ane_seq_report.sv
rtl/ctrl/ane_sequencer.sv
rtl/ctrl/ane_csr.sv
