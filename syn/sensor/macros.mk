# Fakeram macros of the sensor-hub configuration, as od_ram_1p tiles its arrays with
# OD_ASAP7_MACROS (doc/common.rst, "RAM wrappers"): the two ITCM banks of 512 x 78 (two 39-bit
# SECDED code words; the third column holds bits 64 to 77) on 2 x 3 fakeram7_256x32 each (12
# instances, none removed by synthesis), the four X/Y DTCM banks of 512 x 39
# (32 data and 7 check bits) on 4 x 1 fakeram7_128x64 each (16 instances), and the trace RAM of
# 128 x 64 (doc/trace.rst) on one fakeram7_128x64, and the four data arrays of the instruction
# cache, 128 x 66 (doc/icache.rst, Arrays), on 2 x 3 fakeram7_64x25 each (24 instances); 53
# macros in all, as a Yosys (read_slang) elaboration of the macro build counts them (command in
# doc/common.rst).
# A macro missing from OD_MACROS stops synthesis (unknown module); OD_MACRO_COUNT is checked by
# make dv-macro-count.
OD_MACROS      = fakeram7_128x64 fakeram7_256x32 fakeram7_64x25
OD_MACRO_COUNT = fakeram7_128x64:17 fakeram7_256x32:12 fakeram7_64x25:24
