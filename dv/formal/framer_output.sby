# Unbounded proof: k-induction at the depth below
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ane_llr_framer_formal ane_pkg.sv ane_framer_pkg.sv ane_llr_packer.sv ane_fifo.sv ane_llr_framer.sv ane_llr_framer_formal.sv
prep -top ane_llr_framer_formal

[files]
../../rtl/pkg/ane_pkg.sv
../../rtl/backend/ane_framer_pkg.sv
../../rtl/backend/ane_llr_packer.sv
stubs/ane_fifo.sv
../../rtl/backend/ane_llr_framer.sv
ane_llr_framer_formal.sv
