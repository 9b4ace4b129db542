`verilator_config
// Waivers for the lint target, each with its reason
// Package numerology constants are shared with the documents and testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ane_pkg.sv"
// The TUSER field name comes from the interface page and only clashes with C++
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/ane_pkg.sv" -match "*abort*"
