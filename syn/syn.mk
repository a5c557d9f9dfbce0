# Synthesis and timing of Omaha-DSP on ASAP7 with OpenROAD-flow-scripts (ORFS); included by the
# top Makefile, run from the repository root. doc/timing.rst lists the results.
#   make synth [CFG=npu|sensor]             od_dsp_top: ORFS synthesis with the fakeram macros,
#                                           then the slow-corner (WC) report against syn/od_dsp.sdc
#                                           in build/syn/<cfg>/ (timing.rpt, summary.txt)
#   make synth-unit UNIT=<module> [CFG=]    one module (or a layout wrapper of syn/unit) as the
#                                           top, ports timed as registered
#                                           (syn/od_unit.sdc); build/syn/unit/<unit>_<cfg>/
#   make synth-units [CFG=]                 synth-unit for every module of SYN_UNITS, one line each;
#                                           at most two at once with -j2
#   make pnr [CFG=sensor] [UNIT=<module>]   ORFS to a routed layout (unit by unit, see below),
#                                           then syn/pnr_report.tcl: both corners with parasitics
#                                           (setup and hold), routed nets, router DRC; fails on
#                                           a missing figure, a DRC, an open or a negative
#                                           slack. Hours.
#   make gls [GLS_TEST=<test>]              the sensor netlist of make synth CFG=sensor runs a
#                                           top-level test program in Icarus from X; every
#                                           control output known after reset (build/syn/gls/)
# Options: SYN_NUM_CORES (2), SYN_PATHS (20 paths in the report), SYN_STRICT=1 (synth fails on a
# negative slack), OD_UNIT_IO_PCT (unit ports get that share of the period as I/O delay),
# SYN_HIER=1 (hierarchical synthesis, to locate a path in the units), SYN_ABC_PS (ABC target).
SYN_ROOT      ?= $(CURDIR)
SYN_BUILD     ?= $(SYN_ROOT)/build/syn
FLOW_HOME     ?= /opt/orfs/flow
SYN_NUM_CORES ?= 2
SYN_PATHS     ?= 20
SYN_STRICT    ?= 0
CFG           ?= npu
SYN_CONFIGS   := npu sensor

# Units measured by synth-units: every module of these folders' file lists except packages.
SYN_UNIT_DIRS ?= common fetch align decode exec lsu tcm trap core mac fpu hwloop irq biu debug trace \
                 icache
SYN_UNIT_LISTS = $(wildcard $(addprefix $(SYN_ROOT)/rtl/,$(join $(SYN_UNIT_DIRS),\
                   $(patsubst %,/%.f,$(SYN_UNIT_DIRS)))))
SYN_UNITS     ?= $(filter-out %_pkg,$(basename $(notdir $(shell cat $(SYN_UNIT_LISTS) 2>/dev/null \
                   | grep '\.sv$$'))))

export TMPDIR := /tmp

# One ORFS call: $(1) design config, $(2) work folder, $(3) target, $(4) extra variables.
syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
             WORK_HOME=$(2) NUM_CORES=$(SYN_NUM_CORES) OD_ROOT=$(SYN_ROOT) $(SYN_HIER_VARS) \
             $(4) $(3)

# SYN_HIER=1 keeps the module hierarchy through synthesis (modules above the flow's size
# threshold), so every cell of a reported path names its unit; a diagnostic, written to folders
# with the suffix _hier, as flat synthesis gives the better timing.
# SYN_ABC_PS sets the delay target of ABC's mapping (ps); the timing report stays at the SDC's
# periods. ABC trades delay for area up to its target, so with the target at the period the
# slacks of a large design gather just above zero; a tighter target shows which paths have real
# margin. Folders get the suffix _abc<ps> when it differs from 2500.
SYN_ABC_PS    ?= 2500
SYN_HIER      ?= 0
SYN_HIER_VARS  = $(if $(filter 1,$(SYN_HIER)),SYNTH_HIERARCHICAL=1) \
                 ABC_CLOCK_PERIOD_IN_PS=$(SYN_ABC_PS)
SYN_ABC_SFX    = $(if $(filter-out 2500,$(SYN_ABC_PS)),_abc$(SYN_ABC_PS))
SYN_HIER_SFX   = $(if $(filter 1,$(SYN_HIER)),_hier)$(SYN_ABC_SFX)

# The report of one stage; $(1) names the variable set: $(1)_MK config, _WORK work folder,
# _DIR output folder, _ODB database, _TTL title, _VARS flow variables, _ENV report environment.
syn_report = OD_ODB=$($(1)_ODB) OD_OUT=$($(1)_DIR) OD_PATHS=$(SYN_PATHS) OD_TITLE="$($(1)_TTL)" \
             $($(1)_ENV) \
             $(call syn_orfs,$($(1)_MK),$($(1)_WORK),run,$(SYN_REPORT_RUN) $($(1)_VARS)) \
             > $($(1)_DIR)/report.log 2>&1 || { tail -20 $($(1)_DIR)/report.log; exit 1; }
SYN_REPORT_RUN = RUN_SCRIPT=$(SYN_ROOT)/syn/report.tcl

# Front-end diagnostics when synthesis fails (the flow's log hides slang's messages): slang on the
# file list of rtl/od_dsp.f, top $(1), macros and cells left unknown.
SLANG ?= slang
syn_diag = cd $(SYN_ROOT) && $(SLANG) --quiet -DSYNTHESIS -DOD_ASAP7_MACROS -DOD_ASAP7_CELLS \
             --ignore-unknown-modules -f rtl/od_dsp.f --top $(1) 2>&1 | grep -A3 'error:' | head -24

# Verdict from a summary: fails when SYN_STRICT=1 (or for pnr) and a slack is negative, on a
# combinational loop, which makes the figures meaningless, on a path between two clocks that
# no crossing constraint of the SDC names (crossings.rpt), on a design of two clocks with no
# path under a crossing word's max delay (its crossings hidden by a clock group, or unnamed), or
# on an unrouted net (pnr).
syn_verdict = awk -v strict=$(2) \
  '/^wns_setup_|^wns_hold/ { if ($$2 != "none" && $$2 < 0) bad = 1 } \
  /^comb_loops/ { if ($$2 > 0) loop = 1 } /^xing_other/ { if ($$2 > 0) xing = 1 } \
  /^xing_named/ { named = $$2 } /^clocks/ { nclk = $$2 } \
  /^unrouted_nets/ { if ($$2 > 0) unr = 1 } \
  { print "  " $$0 } \
  END { if (loop) print "  COMBINATIONAL LOOPS (see check_setup.rpt): timing not valid"; \
  if (xing) print "  CLOCK CROSSINGS OUTSIDE THE NAMED CROSSINGS (see crossings.rpt)"; \
  if (nclk > 1 && named == 0) { print "  TWO CLOCKS AND NO NAMED CROSSING (see crossings.rpt)"; \
  xing = 1 } \
  if (unr) print "  UNROUTED NETS (see unrouted.rpt)"; \
  if (bad) print "  TIMING MISSED (negative slack)"; else if (!loop) print "  timing met"; \
  exit ((bad || loop || xing || unr) && strict) ? 1 : 0 }' $(1)

.PHONY: synth synth-unit synth-units synth-clean pnr

# ------------------------------------------------------------------------------------------------
# Whole design, one configuration
# ------------------------------------------------------------------------------------------------
SYN_CFG_DIR  = $(SYN_BUILD)/$(CFG)$(SYN_HIER_SFX)
SYN_CFG_WORK = $(SYN_CFG_DIR)/orfs
SYN_CFG_MK   = $(SYN_ROOT)/syn/$(CFG)/config.mk
SYN_CFG_RES  = $(SYN_CFG_WORK)/results/asap7/od_dsp_$(CFG)/base
SYN_CFG_ODB  = $(SYN_CFG_RES)/1_synth.odb
SYN_CFG_TTL  = od_dsp_top $(CFG) after synthesis (ideal clocks)

synth:
	@test -f $(SYN_CFG_MK) || { echo "synth: no configuration '$(CFG)' ($(SYN_CONFIGS))"; exit 1; }
	@rm -rf $(SYN_CFG_DIR) && mkdir -p $(SYN_CFG_DIR)
	@echo "synth $(CFG): ORFS synthesis (log: $(SYN_CFG_DIR)/synth.log)"
	@$(call syn_orfs,$(SYN_CFG_MK),$(SYN_CFG_WORK),synth) > $(SYN_CFG_DIR)/synth.log 2>&1 || \
	  { grep -E 'ERROR|[Ee]rror:' $(SYN_CFG_DIR)/synth.log | head -20; \
	    $(call syn_diag,od_dsp_top); echo "synth $(CFG): FAILED"; exit 1; }
	@cp $(SYN_CFG_WORK)/reports/asap7/od_dsp_$(CFG)/base/synth_stat.txt $(SYN_CFG_DIR)/
	@$(call syn_report,SYN_CFG)
	@echo "synth $(CFG): $(SYN_CFG_DIR)/timing.rpt"
	@$(call syn_verdict,$(SYN_CFG_DIR)/summary.txt,$(SYN_STRICT))

# ------------------------------------------------------------------------------------------------
# One unit
# ------------------------------------------------------------------------------------------------
SYN_UNIT_NAME = $(UNIT)_$(CFG)
SYN_UNIT_DIR  = $(SYN_BUILD)/unit/$(SYN_UNIT_NAME)$(SYN_HIER_SFX)
SYN_UNIT_WORK = $(SYN_UNIT_DIR)/orfs
SYN_UNIT_MK   = $(SYN_ROOT)/syn/unit/config.mk
SYN_UNIT_VARS = OD_UNIT=$(UNIT) OD_CFG=$(CFG)
SYN_UNIT_RES  = $(SYN_UNIT_WORK)/results/asap7/$(SYN_UNIT_NAME)/base
SYN_UNIT_ODB  = $(SYN_UNIT_RES)/1_synth.odb
SYN_UNIT_TTL  = $(UNIT) $(CFG) unit after synthesis (registered ports)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<module>"; exit 1; }
	@grep -qs '/$(UNIT)\.sv$$' $(SYN_ROOT)/rtl/*/*.f || test -f $(SYN_ROOT)/syn/unit/$(UNIT).sv || \
	  { echo "synth-unit $(UNIT): FAILED (in no rtl/*/*.f file list and no syn/unit wrapper)"; \
	    exit 1; }
	@rm -rf $(SYN_UNIT_DIR) && mkdir -p $(SYN_UNIT_DIR)
	@$(call syn_orfs,$(SYN_UNIT_MK),$(SYN_UNIT_WORK),synth,$(SYN_UNIT_VARS)) \
	  > $(SYN_UNIT_DIR)/synth.log 2>&1 || \
	  { grep -E 'ERROR|[Ee]rror:' $(SYN_UNIT_DIR)/synth.log | head -20; \
	    $(call syn_diag,$(UNIT)); \
	    echo "synth-unit $(UNIT) $(CFG): FAILED (log: $(SYN_UNIT_DIR)/synth.log)"; exit 1; }
	@$(call syn_report,SYN_UNIT)
	@rm -rf $(SYN_UNIT_WORK)/objects
	@awk '$$1 == "wns_setup_WC" { w = $$2 } $$1 == "path1" { $$1 = ""; p = $$0 } \
	  $$1 == "std_cells" { c = $$2 } END { printf "%-18s %-6s slack %8s ps  cells %7s  %s\n", \
	  "$(UNIT)", "$(CFG)", w, c, p }' $(SYN_UNIT_DIR)/summary.txt | tee $(SYN_UNIT_DIR)/line.txt

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))
	@echo "synth-units $(CFG): $(words $(SYN_UNITS)) units; reports in $(SYN_BUILD)/unit/"

synth-unit-%:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$* CFG=$(CFG)

# ------------------------------------------------------------------------------------------------
# Place and route (release check; not part of CI)
# ------------------------------------------------------------------------------------------------
# The release takes the smallest shipped configuration (sensor) to routed layout, whole or, past
# 40,000 cells, unit by unit from one config and SDC with a repeated unit once. The sensor top
# synthesizes to more than 100,000 cells, so make pnr runs the units of SYN_PNR_UNITS, each as
# the top with syn/unit/config.mk and syn/od_unit.sdc; UNIT=<module> runs one unit,
# SYN_PNR_WHOLE=1 the whole top with syn/<cfg>/config.mk. The list is every module od_dsp_top
# and od_core's sub-units (od_core_front, od_core_exec, od_core_cs) instantiate (keep it in step
# with them); od_tcm_bank and od_tcm_arb run with their default parameters (the X DTCM), their
# ITCM instances through the wrappers syn/unit/od_pnr_itcm_bank.sv and od_pnr_itcm_arb.sv
# (no logic of their own), and od_retire_port holds the top level's registers. od_trace (about
# 48,000 cells) runs as its sub-modules; its own few registers (the flush flag) are in no unit.
# od_lsu (about 34,000 cells; its placement did not end within 2 h 50 min) runs as its
# sub-modules (od_agu, od_store_buffer, od_lsu_fault, od_lsu_dtcm, od_lsu_ext, od_lsu_periph,
# od_lsu_data); its own E2 record register and steering logic are in no unit.
# A unit's ports get SYN_PNR_IO_PCT (30) % of the period as input and output delay, the
# block-boundary budget of syn/od_dsp.sdc: the registered-port model of synth-unit has no clock
# insertion delay at its inputs and would show false hold violations once the clock tree exists.
SYN_PNR_IO_PCT ?= 30
SYN_PNR_UNITS ?= od_rst_sync od_retire_port od_trap od_tcm_bank od_pnr_itcm_bank od_tcm_arb \
                 od_pnr_itcm_arb od_branch_file od_pmp od_biu od_core_dbg od_dbg od_csr \
                 od_axi_slave od_mac od_core_wb od_core_fp od_align od_irq_ctrl od_core_id \
                 od_core_fe od_core_ex od_agu od_store_buffer od_lsu_fault od_lsu_dtcm \
                 od_lsu_ext od_lsu_periph od_lsu_data od_trace_in od_trace_ev od_trace_ser \
                 od_trace_pack od_trace_sink od_trace_regs od_trace_apb od_icache od_icache_port
SYN_PNR_WHOLE ?= 0
SYN_PNR_CFG  = $(if $(filter command line,$(origin CFG)),$(CFG),sensor)
SYN_PNR_NAME = $(if $(UNIT),$(UNIT)_$(SYN_PNR_CFG),od_dsp_$(SYN_PNR_CFG))
SYN_PNR_DIR  = $(SYN_BUILD)/pnr/$(SYN_PNR_NAME)
SYN_PNR_WORK = $(SYN_PNR_DIR)/orfs
SYN_PNR_MK   = $(if $(UNIT),$(SYN_UNIT_MK),$(SYN_ROOT)/syn/$(SYN_PNR_CFG)/config.mk)
SYN_PNR_VARS = $(if $(UNIT),OD_UNIT=$(UNIT) OD_CFG=$(SYN_PNR_CFG) OD_UNIT_IO_PCT=$(SYN_PNR_IO_PCT))
SYN_PNR_RES  = $(SYN_PNR_WORK)/results/asap7/$(SYN_PNR_NAME)/base
SYN_PNR_RPT  = $(SYN_PNR_WORK)/reports/asap7/$(SYN_PNR_NAME)/base
SYN_PNR_ODB  = $(SYN_PNR_RES)/6_final.odb
SYN_PNR_ONE  = $(UNIT)$(filter 1,$(SYN_PNR_WHOLE))
SYN_PNR_ALL  = $(if $(SYN_PNR_ONE),pnr-one,$(addprefix pnr-unit-,$(SYN_PNR_UNITS)))

.PHONY: pnr-one pnr-report
pnr: $(SYN_PNR_ALL)

pnr-unit-%:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-one UNIT=$* \
	  CFG=$(SYN_PNR_CFG)

# A unit's figures: syn/pnr_report.tcl reads the final database with the extracted parasitics,
# the final SDC and the router's DRC report and writes summary.txt (setup and hold per corner
# with the worst paths, routed and unrouted signal nets, router DRC violations, run time) and
# paths.rpt; the recipe fails when a figure is missing (a result or report the flow did not
# write, a script error), on a DRC violation, an unrouted net or a negative slack.
SYN_PNR_LOGS = $(SYN_PNR_WORK)/logs/asap7/$(SYN_PNR_NAME)/base
SYN_PNR_KEYS = $(foreach c,WC BC,wns_setup_$(c) path_setup_$(c) wns_hold_$(c) path_hold_$(c)) \
               signal_nets unrouted_nets std_cells drc_violations run_time_s
pnr-one:
	@rm -rf $(SYN_PNR_DIR) && mkdir -p $(SYN_PNR_DIR) && date +%s > $(SYN_PNR_DIR)/start.txt
	@echo "pnr $(SYN_PNR_NAME): ORFS to the final layout (log: $(SYN_PNR_DIR)/flow.log)"
	@$(call syn_orfs,$(SYN_PNR_MK),$(SYN_PNR_WORK),finish,$(SYN_PNR_VARS)) \
	  > $(SYN_PNR_DIR)/flow.log 2>&1 || \
	  { grep -E 'ERROR|[Ee]rror:' $(SYN_PNR_DIR)/flow.log | head -20; \
	    echo "  last step: $$(ls -t $(SYN_PNR_LOGS)/*.log 2>/dev/null | head -1)"; \
	    echo "  run time: $$(( $$(date +%s) - $$(cat $(SYN_PNR_DIR)/start.txt) )) s"; \
	    echo "pnr $(SYN_PNR_NAME): FAILED"; exit 1; }
	@$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT) CFG=$(SYN_PNR_CFG) \
	  OD_START=$$(cat $(SYN_PNR_DIR)/start.txt)

# The report of a finished layout (also alone: make pnr-report UNIT=<module> OD_START=<epoch>)
pnr-report:
	@OD_ODB=$(SYN_PNR_ODB) OD_SPEF=$(SYN_PNR_RES)/6_final.spef OD_SDC=$(SYN_PNR_RES)/6_final.sdc \
	  OD_DRC=$(SYN_PNR_RPT)/5_route_drc.rpt OD_OUT=$(SYN_PNR_DIR) OD_CORNERS="WC BC" \
	  OD_START=$(or $(OD_START),$$(cat $(SYN_PNR_DIR)/start.txt)) \
	  $(call syn_orfs,$(SYN_PNR_MK),$(SYN_PNR_WORK),run,RUN_SCRIPT=$(SYN_ROOT)/syn/pnr_report.tcl \
	  $(SYN_PNR_VARS)) > $(SYN_PNR_DIR)/report.log 2>&1; \
	  grep 'pnr_report:' $(SYN_PNR_DIR)/report.log | grep -v summary.txt; \
	  for k in $(SYN_PNR_KEYS); do grep -q "^$$k " $(SYN_PNR_DIR)/summary.txt 2>/dev/null || \
	    { echo "pnr $(SYN_PNR_NAME): no $$k in the report (log: $(SYN_PNR_DIR)/report.log)"; \
	      exit 1; }; done
	@awk '{ k = $$1; $$1 = ""; v[k] = substr($$0, 2) } END { printf "%-22s cells %7s setup WC" \
	  " %8s BC %8s hold WC %8s BC %8s drc %s nets %s unrouted %s %s s\n", "$(SYN_PNR_NAME)", \
	  v["std_cells"], v["wns_setup_WC"], v["wns_setup_BC"], v["wns_hold_WC"], v["wns_hold_BC"], \
	  v["drc_violations"], v["signal_nets"], v["unrouted_nets"], v["run_time_s"] }' \
	  $(SYN_PNR_DIR)/summary.txt | tee $(SYN_PNR_DIR)/line.txt
	@awk '/^wns_/ { if ($$2 < 0) bad = 1 } /^drc_violations|^unrouted_nets/ { if ($$2 > 0) bad = 1 } \
	  END { if (bad) { print "  LAYOUT CHECK FAILED"; exit 1 } print "  layout check met" }' \
	  $(SYN_PNR_DIR)/summary.txt

# ------------------------------------------------------------------------------------------------
# Gate-level check of the sensor-hub netlist (release check beside make pnr; not part of CI)
# ------------------------------------------------------------------------------------------------
# make gls [GLS_TEST=<test>] runs the netlist of make synth CFG=sensor (run that first) in Icarus
# with the platform's cell models, read in place, and the macro models of syn/gls: every flop
# starts unknown, the program of a top-level test of the sensor-hub suite runs from the TCMs to
# its store to tohost (limit: the test's cycle count in dv/tests/tests.list), and every control
# output must be known from the reset release on (syn/gls/od_gls_tb.sv). The test's plusargs
# other than its limits are not applied. Writes $(GLS_DIR)/sim.log; fails unless "GLS PASS".
GLS_TEST       ?= rv32i_alu
GLS_DIR         = $(SYN_BUILD)/gls/$(GLS_TEST)_sensor
GLS_NETLIST     = $(SYN_BUILD)/sensor/orfs/results/asap7/od_dsp_sensor/base/1_2_yosys.v
GLS_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS       = $(addprefix $(GLS_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v \
                    INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v \
                    SIMPLE_RVT_TT_201020.v)
GLS_MACROS      = $(patsubst %,$(SYN_ROOT)/syn/gls/%.v,\
                    $(shell sed -n 's/^OD_MACROS *= *//p' $(SYN_ROOT)/syn/sensor/macros.mk))
GLS_MAX_CYCLES  = $(shell awk '$$1 == "$(GLS_TEST)" && $$3 ~ /sensor/ { print $$4 }' \
                    $(SYN_ROOT)/dv/tests/tests.list)
GLS_PROG        = $(DV_BUILD)/sw/sensor/$(GLS_TEST)
IVERILOG       ?= iverilog
VVP            ?= vvp

.PHONY: gls
gls: $(GLS_PROG).args
	@test -n "$(GLS_MAX_CYCLES)" || \
	  { echo "gls: $(GLS_TEST) is no sensor-hub test of dv/tests/tests.list"; exit 1; }
	@test -f $(GLS_NETLIST) || \
	  { echo "gls: no sensor-hub netlist ($(GLS_NETLIST)); run make synth CFG=sensor"; exit 1; }
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	@$(YOSYS) -q -l $(GLS_DIR)/ports.log -p "read_slang -f $(SYN_ROOT)/rtl/pkg/pkg.f \
	  $(SYN_ROOT)/syn/gls/od_gls_ports.sv --top od_gls_ports; proc; opt_clean; \
	  write_verilog -noattr $(GLS_DIR)/od_gls_ports.v"
	@python3 $(SYN_ROOT)/syn/gls/gls_prep.py $(GLS_NETLIST) $(GLS_PROG) $(GLS_DIR) \
	  $(DV_REGIONS_sensor)
	@echo "gls $(GLS_TEST): compiling the netlist (log: $(GLS_DIR)/compile.log)"
	@$(IVERILOG) -g2012 -o $(GLS_DIR)/sim.vvp -I $(GLS_DIR) -I $(SYN_ROOT)/syn/gls -s od_gls_tb \
	  $(GLS_CELLS) \
	  $(GLS_MACROS) $(GLS_DIR)/od_gls_ports.v $(GLS_NETLIST) $(SYN_ROOT)/syn/gls/od_gls_tb.sv \
	  > $(GLS_DIR)/compile.log 2>&1 || { grep -v '^.*sorry: ifnone' $(GLS_DIR)/compile.log \
	  | head -20; echo "gls $(GLS_TEST): FAILED (compile)"; exit 1; }
	@echo "gls $(GLS_TEST): simulating (log: $(GLS_DIR)/sim.log)"
	@$(VVP) -n $(GLS_DIR)/sim.vvp $$(cat $(GLS_PROG).args) +max_cycles=$(GLS_MAX_CYCLES) \
	  > $(GLS_DIR)/sim.log 2>&1; tail -4 $(GLS_DIR)/sim.log
	@grep -q '^GLS PASS' $(GLS_DIR)/sim.log

synth-clean:
	rm -rf $(SYN_BUILD)
