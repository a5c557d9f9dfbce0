rtl/top/od_dsp_top.sv
