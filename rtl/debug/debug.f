rtl/debug/od_dbg_pkg.sv
rtl/debug/od_dbg_apb.sv
rtl/debug/od_dbg_run.sv
rtl/debug/od_dbg_access.sv
rtl/debug/od_dbg_exec.sv
rtl/debug/od_dbg_core.sv
rtl/debug/od_dbg.sv
