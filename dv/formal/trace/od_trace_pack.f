// Sources of the od_trace_pack proof, in compilation order (names as copied by SymbiYosys)
od_pkg.sv
od_trace_pkg.sv
od_trace_pack.sv
od_trace_pack_props.sv
od_trace_pack_bind.sv
od_trace_pack_formal_top.sv
