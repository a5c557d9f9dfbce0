`verilator_config
// Waivers for Verilator -Wall on the top-level test bench (make lint-tb). Each has its reason;
// every other warning of the bench is fixed in its source.

// Class properties and interface signals are read and written through class handles and
// virtual interfaces (a monitor reads vif.retire, a test sets cfg.config_error). Verilator's
// usage analysis does not follow those references and reports each such member as unused,
// undriven or both. Waived in the class files and in the interface the classes reach through
// a virtual interface only: local variables and arguments of the bench's functions, and the
// signals of tb_top and of the backdoor interface, are still checked.
lint_off -rule UNUSEDSIGNAL -file "dv/env/*" -match "Signal is not used: *"
lint_off -rule UNUSEDSIGNAL -file "dv/env/*" -match "Bits of signal are not used: *"
lint_off -rule UNUSEDSIGNAL -file "dv/env/*" -match "Signal is not driven, nor used: *"
lint_off -rule UNDRIVEN -file "dv/env/*" -match "Signal is not driven: *"
lint_off -rule UNUSEDSIGNAL -file "dv/tests/*" -match "Signal is not used: *"
lint_off -rule UNUSEDSIGNAL -file "dv/unit/irq/od_irq_model.svh" -match "Signal is not used: *"
lint_off -rule UNUSEDSIGNAL -file "dv/tb/od_tb_if.sv" -match "Signal is not used: *"

// The interface carries the 64 interrupt pins of the widest configuration, which the interrupt
// agent drives in every configuration; tb_top connects the configured number (16 in
// sensor-hub) to the design.
lint_off -rule UNUSEDSIGNAL -file "dv/tb/od_tb_if.sv" -match "Bits of signal are not used: 'irq'*"

// A function takes a whole record (retire record, AXI request or response, configuration,
// instruction word, an int index) and reads the fields and bits it needs, as the design's
// package functions do; Verilator also reports the index temporaries it makes for foreach.
lint_off -rule UNUSEDSIGNAL -file "dv/*" -match "Bits of function variable are not used: *"

// Arguments of an interface method that an implementation does not need: the prototypes of
// the abstract backdoor, the empty default group_done() of a retire listener and the
// coverage collector's group_done(), which samples the group without its cycle.
lint_off -rule UNUSEDSIGNAL -file "dv/env/od_backdoor.svh" -match "Function variable is not used: *"
lint_off -rule UNUSEDSIGNAL -file "dv/env/od_retire_listener.svh" -match "*: 'cycle'"
lint_off -rule UNUSEDSIGNAL -file "dv/env/od_coverage.svh" -match "Function variable is not used: 'cycle'"

// Covergroups: Verilator builds each covergroup as a class with the members __Vint, option and
// type_option, the methods get_inst_coverage(covered_bins, total_bins) and set_inst_name(name),
// and declares each argument of sample() both as a member and as the method's argument; it
// reports those generated declarations at the covergroup.
lint_off -rule UNUSEDSIGNAL -file "dv/env/*coverage.svh" -match "Function variable is not used: 'covered_bins'"
lint_off -rule UNUSEDSIGNAL -file "dv/env/*coverage.svh" -match "Function variable is not used: 'total_bins'"
lint_off -rule UNUSEDSIGNAL -file "dv/env/*coverage.svh" -match "Function variable is not used: 'name'"
lint_off -rule VARHIDDEN -file "dv/env/*coverage.svh" -match "Declaration of signal hides declaration in upper scope: 's_*'"

// The design's reset synchronizer: its assertions (compiled in the bench, not in the design's
// lint, which defines SYNTHESIS) sample the asynchronously reset chain at the clock; no logic
// is built from that.
lint_off -rule SYNCASYNCNET -file "rtl/common/od_rst_sync.sv"
// The combined reset: its chain is a flop vector whose last bit is the reset of other flops, so
// the vector is both flopped and used as an asynchronous reset (in the bench, where the full
// hierarchy is linted); the chain samples its request at the clock by design.
lint_off -rule SYNCASYNCNET -file "rtl/common/od_rst_both.sv"
