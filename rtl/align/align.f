rtl/align/od_rvc_expand.sv
rtl/align/od_fetch_queue.sv
rtl/align/od_align.sv
rtl/align/od_loop_buffer.sv
