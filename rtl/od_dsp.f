-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/debug/debug.f
-f rtl/irq/irq.f
-f rtl/fpu/fpu.f
-f rtl/mac/mac.f
-f rtl/icache/icache.f
-f rtl/fetch/fetch.f
-f rtl/align/align.f
-f rtl/decode/decode.f
-f rtl/exec/exec.f
-f rtl/trap/trap.f
-f rtl/biu/biu.f
-f rtl/lsu/lsu.f
-f rtl/tcm/tcm.f
-f rtl/hwloop/hwloop.f
-f rtl/core/core.f
-f rtl/trace/trace.f
-f rtl/top/top.f
