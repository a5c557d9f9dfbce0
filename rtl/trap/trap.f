rtl/trap/od_csr.sv
rtl/trap/od_trap_pkg.sv
rtl/trap/od_shadow_stack.sv
rtl/trap/od_trap_seq.sv
rtl/trap/od_trap_regs.sv
rtl/trap/od_trap.sv
rtl/trap/od_pmp_pkg.sv
rtl/trap/od_pmp.sv
