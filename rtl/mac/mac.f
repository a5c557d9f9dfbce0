rtl/mac/od_mac_pkg.sv
rtl/mac/od_mac_mul.sv
rtl/mac/od_mac_lane.sv
rtl/mac/od_mac_e1.sv
rtl/mac/od_mac_acc.sv
rtl/mac/od_mac_extract.sv
rtl/mac/od_mac.sv
