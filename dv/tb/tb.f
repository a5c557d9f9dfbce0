// Test-bench files of the top level (after the design file lists and the reference model)
dv/tb/od_tb_cfg_pkg.sv
dv/tb/od_apb_if.sv
dv/tb/od_tb_if.sv
dv/tb/od_tb_ecc_pkg.sv
dv/tb/od_tb_backdoor_if.sv
dv/env/od_env_pkg.sv
dv/tb/od_tb_backdoor_pkg.sv
dv/tests/od_test_pkg.sv
dv/tb/tb_top.sv
