// Sources of the od_icache_port proof, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_icache_port.sv
od_icache_port_props.sv
od_icache_port_bind.sv
od_icache_port_formal_top.sv
