# Unbounded proof: k-induction at the depth below
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ane_llr_packer_formal ane_pkg.sv ane_framer_pkg.sv ane_llr_packer.sv ane_llr_packer_formal.sv
prep -top ane_llr_packer_formal

[files]
../../rtl/pkg/ane_pkg.sv
../../rtl/backend/ane_framer_pkg.sv
../../rtl/backend/ane_llr_packer.sv
ane_llr_packer_formal.sv
