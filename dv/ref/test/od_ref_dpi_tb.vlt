`verilator_config
// od_pkg declares the constants and helpers of every unit; this test elaborates only the few
// the reference model's SystemVerilog class uses, so unused-declaration warnings from the
// package are expected here (they are checked where the package is used in full).
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/od_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/od_pkg.sv"
