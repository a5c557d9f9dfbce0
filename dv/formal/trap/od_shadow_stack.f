// Sources of the od_shadow_stack proofs, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_isa_pkg.sv
od_irq_pkg.sv
od_trap_pkg.sv
od_shadow_stack.sv
od_shadow_stack_props.sv
od_shadow_stack_bind.sv
od_shadow_stack_formal_top.sv
