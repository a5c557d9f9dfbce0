rtl/hwloop/od_hwloop.sv
