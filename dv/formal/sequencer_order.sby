# Unbounded proof with the detector free to fire while MLTF4 is held
[options]
mode prove
depth 7

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORCED_DETECT --top ane_sequencer_formal ane_pkg.sv ane_delay.sv ane_ram_1r1w.sv ane_fifo.sv ane_seq_qdb.sv ane_seq_issue.sv ane_seq_report.sv ane_sequencer.sv ane_sequencer_formal.sv
prep -top ane_sequencer_formal

[files]
../../rtl/pkg/ane_pkg.sv
../../rtl/common/ane_delay.sv
../../rtl/common/ane_ram_1r1w.sv
../../rtl/common/ane_fifo.sv
../../rtl/ctrl/ane_seq_qdb.sv
../../rtl/ctrl/ane_seq_issue.sv
../../rtl/ctrl/ane_seq_report.sv
../../rtl/ctrl/ane_sequencer.sv
ane_sequencer_formal.sv
