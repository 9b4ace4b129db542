# Unbounded proof by induction: every assertion of the harness, the
# invariants included, holds one cycle after any state in which they all do
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top ane_wstore_formal ane_pkg.sv ane_mmse_pkg.sv ane_recip_pkg.sv ane_delay.sv ane_ram_sp.sv ane_ram_1r1w.sv fakeregfile_128x64.sv ane_cmul.sv ane_recip.sv ane_mmse_norm.sv ane_wform_rpt.sv ane_wform.sv ane_wstore.sv ane_detector.sv ane_wstore_formal.sv
hierarchy -top ane_wstore_formal
proc
flatten
# Cut the logic that reaches no assertion (the weight and detector data
# paths) bit by bit before the design is optimized, so that neither the
# optimizer nor the solver sees it. Registers and multiplexers are mapped
# to single bits first, because splitcells alone peels a shift register
# one bit per pass over the whole design.
simplemap t:$dff t:$mux
opt_clean -purge
splitcells
opt_clean -purge
prep -top ane_wstore_formal
# The same cut on what the optimizer made, then registers of the one-entry
# arrays left
simplemap t:$dff t:$sdff t:$dffe t:$sdffe t:$sdffce t:$mux
opt_clean -purge
splitcells
opt_clean -purge
memory_map
splitcells
simplemap t:$dff t:$sdff t:$dffe t:$sdffe t:$sdffce
opt_clean -purge

[files]
../../rtl/pkg/ane_pkg.sv
../../rtl/mmse/ane_mmse_pkg.sv
../../rtl/common/ane_recip_pkg.sv
../../rtl/common/ane_delay.sv
stubs/ane_ram_sp.sv
../../rtl/common/ane_ram_1r1w.sv
../../rtl/macro_models/fakeregfile_128x64.sv
../../rtl/common/ane_cmul.sv
../../rtl/common/ane_recip.sv
../../rtl/mmse/ane_mmse_norm.sv
../../rtl/mmse/ane_wform_rpt.sv
../../rtl/mmse/ane_wform.sv
../../rtl/mmse/ane_wstore.sv
../../rtl/backend/ane_detector.sv
ane_wstore_formal.sv
