rtl/trap/od_csr.sv
rtl/trap/od_trap.sv
