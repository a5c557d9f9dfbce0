# ORFS design configuration: od_dsp_top in the npu-control configuration on ASAP7.
# Run through syn/syn.mk (make synth CFG=npu); synthesis and timing only (see doc/timing.rst).
OD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(OD_SYN_DIR)/common.mk
include $(OD_SYN_DIR)/npu/macros.mk

export DESIGN_NAME        = od_dsp_top
export DESIGN_NICKNAME    = od_dsp_npu
export VERILOG_TOP_PARAMS = Cfg od_pkg::OD_CFG_NPU_CONTROL
export SDC_FILE           = $(OD_SYN_DIR)/od_dsp_flow.sdc
export OD_DSP_SDC         = $(OD_SYN_DIR)/od_dsp.sdc
