# Proof of the shadow stack (od_shadow_stack) through the checker bound by
# od_shadow_stack_bind.sv: count, empty and full equal to a reference count, count within the
# depth, spilled count equal to its reference, window 0 with no entry, under one operation per
# cycle (assumed). Tasks: shadow_depth = 1, 2 (sensor-hub), 4 (npu-control) and 15 (the largest
# the odssctl count field holds). abc pdr.
# Run: sby -f od_shadow_stack.sby (or dv/formal/run.sh for all proofs).
[tasks]
depth1
depth2
depth4
depth15

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D FORMAL -f od_shadow_stack.f --top od_shadow_stack_formal_top -G Depth=1
depth2: read_slang -D FORMAL -f od_shadow_stack.f --top od_shadow_stack_formal_top -G Depth=2
depth4: read_slang -D FORMAL -f od_shadow_stack.f --top od_shadow_stack_formal_top -G Depth=4
depth15: read_slang -D FORMAL -f od_shadow_stack.f --top od_shadow_stack_formal_top -G Depth=15
prep -top od_shadow_stack_formal_top
memory_map
opt_clean

[files]
od_shadow_stack.f
../../../rtl/pkg/od_pkg.sv
../../../rtl/pkg/od_isa_pkg.sv
../../../rtl/irq/od_irq_pkg.sv
../../../rtl/trap/od_trap_pkg.sv
../../../rtl/trap/od_shadow_stack.sv
od_shadow_stack_props.sv
od_shadow_stack_bind.sv
od_shadow_stack_formal_top.sv
