rtl/lsu/od_agu_upd.sv
rtl/lsu/od_agu.sv
rtl/lsu/od_store_buffer.sv
rtl/lsu/od_lsu_periph.sv
rtl/lsu/od_lsu_fault.sv
rtl/lsu/od_lsu_dtcm.sv
rtl/lsu/od_lsu_ext.sv
rtl/lsu/od_lsu_data.sv
rtl/lsu/od_lsu.sv
