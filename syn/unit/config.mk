# ORFS design configuration for one unit synthesized as the top (make synth-unit UNIT=<module>).
# The unit's ports are timed as if registered outside (syn/od_unit.sdc). OD_UNIT and OD_CFG come
# from syn/syn.mk on the command line; a unit with the configuration parameter gets Cfg set to the
# configuration's struct, other units elaborate with their parameter defaults.
OD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
OD_CFG     ?= npu
include $(OD_SYN_DIR)/common.mk
# A unit may instantiate the RAM wrapper with any size: every fakeram7 macro is available.
OD_MACROS = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib)))

# A unit whose folder list is not yet named in rtl/od_dsp.f brings that list along.
OD_UNIT_LIST  := $(firstword $(shell grep -l '/$(OD_UNIT)\.sv$$' $(OD_ROOT)/rtl/*/*.f 2>/dev/null))
OD_UNIT_FILES := $(addprefix $(OD_ROOT)/,$(filter %.sv,$(shell cat $(OD_UNIT_LIST) 2>/dev/null)))
OD_SV_FILES   += $(filter-out $(OD_SV_FILES),$(OD_UNIT_FILES))
# Layout wrappers of unit instances with other parameters than the unit's defaults (the ITCM
# bank controller and arbiter): syn/unit/<name>.sv, only when that name is the unit.
OD_SV_FILES   += $(wildcard $(OD_SYN_DIR)/unit/$(OD_UNIT).sv)

OD_CFG_STRUCT_npu    = od_pkg::OD_CFG_NPU_CONTROL
OD_CFG_STRUCT_sensor = od_pkg::OD_CFG_SENSOR_HUB
OD_UNIT_SRC := $(firstword $(filter %/$(OD_UNIT).sv,$(OD_SV_FILES)))
OD_CFG_PARAM    := parameter +(od_pkg::)?od_cfg_t +Cfg
OD_UNIT_HAS_CFG := $(shell grep -lE '$(OD_CFG_PARAM)' $(OD_UNIT_SRC) 2>/dev/null)

export DESIGN_NAME        = $(OD_UNIT)
export DESIGN_NICKNAME    = $(OD_UNIT)_$(OD_CFG)
export VERILOG_TOP_PARAMS = $(if $(OD_UNIT_HAS_CFG),Cfg $(OD_CFG_STRUCT_$(OD_CFG)))
export SDC_FILE           = $(OD_SYN_DIR)/od_unit.sdc

# Floorplan for make pnr of one unit. A unit of a few cells at 40 % gets a die of a few microns,
# whose rows have no room for a flop beside the tap cells (detailed placement fails): such units
# get a utilization of their own.
OD_PNR_UTIL_od_rst_sync   = 2
# od_retire_port has two retire records in and out (about 5,700 ports) for some 3,000 flops: at
# 40 % its die edge has too few pin positions (IO placement, PPL-0024)
OD_PNR_UTIL_od_retire_port = 8
# od_pnr_itcm_arb (the ITCM arbiter, 64-bit fetch, slave and debug ports; 1,277 ports): at 40 %
# its die perimeter is 107.6 um where the pins need 122.6 um (PPL-0024); 25 % gives 136 um
OD_PNR_UTIL_od_pnr_itcm_arb = 25
# od_core_wb (the W stage: both slots' records in and the retire records out, 5,221 ports): at
# 40 % its die perimeter is 343.8 um where the pins need 501.2 um (PPL-0024); 15 % gives 561 um
OD_PNR_UTIL_od_core_wb = 15
# od_core_dbg (1,017 ports for a few hundred cells) and od_core_ex (3,977 ports): at 40 % the die
# perimeters are 68.4 um and 348.7 um where the pins need 97.6 um and 381.8 um (PPL-0024)
OD_PNR_UTIL_od_core_dbg = 15
OD_PNR_UTIL_od_core_ex = 30
# od_icache_port (250 cells, 22 um2): at 40 % a die of 9.5 um, where the hold buffers of the
# clock-tree step found no room (detailed placement, DPL-0036)
OD_PNR_UTIL_od_icache_port = 10
# od_trace_in (the two retire records in, 2,270 ports): at 40 % its die perimeter is 131.8 um
# where the pins need 217.9 um (PPL-0024); 12 % gives 240 um
OD_PNR_UTIL_od_trace_in = 12
# od_lsu_fault (179 cells), od_lsu_ext (293 cells, 374 ports), od_lsu_periph (352 cells) and
# od_lsu_dtcm (762 cells): at 40 % od_lsu_fault's die had no room for the hold buffers of the
# clock-tree step (DPL-0036) and od_lsu_ext's perimeter no room for its pins (PPL-0024)
OD_PNR_UTIL_od_lsu_fault  = 10
OD_PNR_UTIL_od_lsu_ext    = 10
OD_PNR_UTIL_od_lsu_periph = 10
OD_PNR_UTIL_od_lsu_dtcm   = 15
export CORE_UTILIZATION   ?= $(or $(OD_PNR_UTIL_$(OD_UNIT)),40)
export PLACE_DENSITY      ?= 0.60
