rtl/exec/od_alu.sv
rtl/exec/od_mul.sv
rtl/exec/od_div.sv
rtl/exec/od_branch_file.sv
rtl/exec/od_branch_unit.sv
