# Fakeram macros of the sensor-hub configuration, as od_ram_1p tiles its arrays with
# OD_ASAP7_MACROS (28 instances of the two kinds after synthesis). A macro missing from this
# list stops synthesis (unknown module).
OD_MACROS = fakeram7_128x64 fakeram7_256x32
