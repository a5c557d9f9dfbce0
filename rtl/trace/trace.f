rtl/trace/od_trace_pkg.sv
rtl/trace/od_trace_in.sv
rtl/trace/od_trace_ev.sv
rtl/trace/od_trace_ser.sv
rtl/trace/od_trace_pack.sv
rtl/trace/od_trace_sink.sv
rtl/trace/od_trace_regs.sv
rtl/trace/od_trace_apb.sv
rtl/trace/od_trace.sv
