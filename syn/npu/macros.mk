# Fakeram macros of the npu-control configuration, as od_ram_1p tiles its arrays with
# OD_ASAP7_MACROS (doc/common.rst, "RAM wrappers"): the two ITCM banks of 4096 x 78 (two 39-bit
# SECDED code words) on 2 x 2 fakeram7_2048x39 each (8 instances), the four X/Y DTCM banks of
# 8192 x 39 (32 data and 7 check bits) on 4 x 1 fakeram7_2048x39 each (16 instances), and the
# trace RAM of 1024 x 64 (doc/trace.rst) on 8 x 1 fakeram7_128x64, and the four data arrays of
# the instruction cache, 512 x 66 (doc/icache.rst, Arrays), on 2 x 2 fakeram7_256x34 each (16
# instances); 48 macros in all, as a Yosys (read_slang) elaboration of the macro build counts
# them (command in doc/common.rst). A macro missing from OD_MACROS stops synthesis (unknown
# module); OD_MACRO_COUNT is checked by make dv-macro-count.
OD_MACROS      = fakeram7_2048x39 fakeram7_128x64 fakeram7_256x34
OD_MACRO_COUNT = fakeram7_128x64:8 fakeram7_2048x39:24 fakeram7_256x34:16
