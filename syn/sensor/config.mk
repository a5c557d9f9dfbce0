# ORFS design configuration: od_dsp_top in the sensor-hub configuration on ASAP7, the smallest
# shipped configuration, which make pnr takes to a routed layout.
OD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(OD_SYN_DIR)/common.mk
include $(OD_SYN_DIR)/sensor/macros.mk

export DESIGN_NAME        = od_dsp_top
export DESIGN_NICKNAME    = od_dsp_sensor
export VERILOG_TOP_PARAMS = Cfg od_pkg::OD_CFG_SENSOR_HUB
export SDC_FILE           = $(OD_SYN_DIR)/od_dsp_flow.sdc
export OD_DSP_SDC         = $(OD_SYN_DIR)/od_dsp.sdc

# Floorplan and placement for make pnr with SYN_PNR_WHOLE=1. The utilization is of all instance
# area, the 24 macros (about 8,600 um2) included, and leaves room for channels, halos and routing.
export CORE_UTILIZATION   ?= 30
export CORE_ASPECT_RATIO  ?= 1
export CORE_MARGIN        ?= 2
export PLACE_DENSITY      ?= 0.55
export MACRO_PLACE_CHANNEL ?= 4 4
