rtl/top/od_retire_port.sv
rtl/top/od_dsp_top.sv
