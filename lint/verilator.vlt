`verilator_config
// Waivers for Verilator -Wall. Each has its reason.
// Package constants are shared by all units; no single configuration uses every one of them.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"
// The field extractors of od_isa_pkg take the whole instruction word and return one field.
lint_off -rule UNUSEDSIGNAL -file "rtl/pkg/od_isa_pkg.sv"
// od_pkg functions take the whole configuration struct and read the fields they need.
lint_off -rule UNUSEDSIGNAL -file "rtl/pkg/od_pkg.sv"
