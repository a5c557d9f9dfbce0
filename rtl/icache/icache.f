rtl/icache/od_icache_pkg.sv
rtl/icache/od_icache_arrays.sv
rtl/icache/od_icache_fill.sv
rtl/icache/od_icache_state.sv
rtl/icache/od_icache_ctrl.sv
rtl/icache/od_icache_regs.sv
rtl/icache/od_icache.sv
rtl/icache/od_icache_port.sv
