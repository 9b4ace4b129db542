# Unbounded proof: k-induction at the depth below
[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ane_symbuf_hold_formal ane_pkg.sv ane_symbuf.sv ane_ram_sp.sv ane_symbuf_hold_formal.sv
prep -top ane_symbuf_hold_formal

[files]
../../rtl/pkg/ane_pkg.sv
../../rtl/symbuf/ane_symbuf.sv
stubs/ane_ram_sp.sv
ane_symbuf_hold_formal.sv
