rtl/core/od_core_pkg.sv
rtl/core/od_core_id.sv
rtl/core/od_core_ex.sv
rtl/core/od_core_retire.sv
rtl/core/od_core_wb.sv
rtl/core/od_core_fe.sv
rtl/core/od_core_fp.sv
rtl/core/od_core_dbg.sv
rtl/core/od_core_front.sv
rtl/core/od_core_exec.sv
rtl/core/od_core_cs.sv
rtl/core/od_core.sv
