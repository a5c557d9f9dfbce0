# Fakeram macros of the npu-control configuration, as od_ram_1p tiles its arrays with
# OD_ASAP7_MACROS: ITCM banks of 4096 x 64 and X/Y DTCM banks of 8192 x 32 on 2048 x 39 macros
# (24 instances). A macro missing from this list stops synthesis (unknown module).
OD_MACROS = fakeram7_2048x39
