rtl/biu/od_biu_pkg.sv
rtl/biu/od_biu_rd.sv
rtl/biu/od_biu_wr.sv
rtl/biu/od_biu.sv
