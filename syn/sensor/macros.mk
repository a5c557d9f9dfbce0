# Fakeram macros of the sensor-hub configuration, as od_ram_1p tiles its arrays with
# OD_ASAP7_MACROS: ITCM banks of 512 x 64 on 128 x 64 macros (16 instances) and X/Y DTCM banks
# of 512 x 32 on 256 x 32 macros (8 instances). A macro missing from this list stops synthesis
# (unknown module).
OD_MACROS = fakeram7_128x64 fakeram7_256x32
