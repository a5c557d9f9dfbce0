# Settings shared by every OpenROAD-flow-scripts (ORFS) run of Omaha-DSP on ASAP7.
# Included by syn/<cfg>/config.mk and syn/unit/config.mk, which the ORFS Makefile reads as
# DESIGN_CONFIG. Paths are absolute so the flow can run from any folder.
OD_ROOT     ?= $(abspath $(OD_SYN_DIR)/..)
OD_FILELIST ?= $(OD_ROOT)/rtl/od_dsp.f

# Sources: the top file list and the unit lists it names with -f (one level, as rtl/od_dsp.f is
# written); +incdir+ lines become include folders.
OD_F_LINES  := $(shell cd $(OD_ROOT) && cat $(OD_FILELIST) $$(sed -n 's/^-f *//p' $(OD_FILELIST)))
OD_SV_FILES := $(addprefix $(OD_ROOT)/,$(filter %.sv %.v,$(OD_F_LINES)))
OD_INCDIRS  := $(addprefix $(OD_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(OD_F_LINES))))

export PLATFORM            = asap7
export VERILOG_FILES       = $(OD_SV_FILES)
export VERILOG_INCLUDE_DIRS = $(OD_INCDIRS)
# OD_ASAP7_MACROS: the RAM wrapper maps arrays above 4096 bits onto the fakeram macros (also in
# the simulation macro build, with models). OD_ASAP7_CELLS: synthesis only, the clock gate
# instantiates the platform's integrated clock-gate cell ICGx1_ASAP7_75t_R (doc/common.rst,
# "Clock gate"); simulation, lint and the elaboration check keep the latch-and-AND model. The flow
# adds SYNTHESIS itself.
export VERILOG_DEFINES     = -D OD_ASAP7_MACROS -D OD_ASAP7_CELLS

# Front end and mapping. Without -noabc the early generic ABC pass turns adders into ripple
# chains; the Kogge-Stone carry map of the flow is kept and the ASAP7 adder cell map is off.
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export SYNTH_HIERARCHICAL  = 0

# The SDCs compute their periods, which the flow's period scan cannot read: give ABC the core
# period directly (ps).
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Corners: synthesis maps against the slow corner (WC, 0.63 V, 100 C); timing after the flow is
# checked at WC and BC. The fakeram macros have one Liberty view, used at both corners.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair (clock-tree and global-route steps) works on estimated parasitics and stops at
# zero slack; the extracted wires of the routed layout move the fast-corner hold slack by a few
# picoseconds (od_tcm_bank: -1.4 ps at BC after a repair to zero). The repair keeps 20 ps.
export HOLD_SLACK_MARGIN   = 20
# Setup repair likewise: od_tcm_arb met after the global-route repair and lost 1.1 ps at WC on
# the extracted wires of the routed layout (a port-to-port path, dbg_req_i to starve_o). The
# repair keeps 20 ps of setup slack where it can.
export SETUP_SLACK_MARGIN  = 20
# The repair may insert buffers up to 60 % of the instances (syn/od_repair.tcl: the ports' hold
# budget needs a buffer on most input-to-flop paths of a unit with many ports)
export PRE_CTS_TCL          = $(OD_SYN_DIR)/od_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OD_SYN_DIR)/od_repair.tcl

# Macros: OD_MACROS (set by the configuration's macros.mk) names the fakeram7 macros the RAM
# wrapper instantiates in that configuration.
OD_MACRO_LEF_DIR           = $(PLATFORM_DIR)/lef
OD_MACRO_LIB_DIR           = $(PLATFORM_DIR)/lib/NLDM
export ADDITIONAL_LEFS     = $(foreach m,$(OD_MACROS),$(OD_MACRO_LEF_DIR)/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(OD_MACROS),$(OD_MACRO_LIB_DIR)/$(m).lib)
export MACRO_PLACE_HALO    = 2 2

# The crossing table and its procedures, sourced by both SDCs (syn/od_xing.tcl)
export OD_XING_TCL         = $(OD_SYN_DIR)/od_xing.tcl
