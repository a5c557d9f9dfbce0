rtl/fetch/od_btb.sv
rtl/fetch/od_bht.sv
rtl/fetch/od_ras.sv
rtl/fetch/od_itt.sv
rtl/fetch/od_bpred.sv
rtl/fetch/od_fetch.sv
