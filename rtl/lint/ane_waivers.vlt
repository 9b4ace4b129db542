`verilator_config
// Waivers for the lint target, each with its reason
// HDR_BITS is used only by the testbench's header decoder, which imports this package
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ane_pkg.sv" -match "*'HDR_BITS'*"
// The TUSER field name comes from the interface page and only clashes with C++
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/ane_pkg.sv" -match "*abort*"
