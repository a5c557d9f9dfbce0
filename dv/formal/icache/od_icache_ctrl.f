// Sources of the od_icache_ctrl proof, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_icache_pkg.sv
od_icache_ctrl.sv
od_icache_ctrl_props.sv
od_icache_ctrl_bind.sv
od_icache_ctrl_formal_top.sv
