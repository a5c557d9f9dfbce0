+incdir+rtl/pkg
rtl/pkg/od_pkg.sv
rtl/pkg/od_isa_pkg.sv
rtl/pkg/od_axi_pkg.sv
rtl/pkg/od_apb_pkg.sv
rtl/pkg/od_tcm_pkg.sv
