# dv/dv.mk: top-level verification flow, included by the top Makefile. Everything is built
# into $(DV_BUILD).
#
#   make dv-sw                  build every test program (dv/tests/cases, generated streams)
#                               for both configurations
#   make dv-build CFG=npu|sensor  verilate the test bench with the design
#   make dv-test                run the suite of dv/tests/tests.list in both configurations
#                               (use make -j); prints 'N passed, N failed', fails on any failure
#   make dv-qemu                compare user-level programs (base ISA and F) with QEMU: the
#                               design's commit log and the reference model's
#   make dv-qemu-ref            the same for the reference model alone (no design needed)
#   make dv-spike               compare the same programs with Spike (--isa=rv32imfc
#                               --log-commits): the design's commit log and the model's
#   make dv-spike-ref           the same for the reference model alone (no design needed)
#   make dv-ref-run             run every program on the reference model alone
#   make dv-cov                 functional coverage of the last suite run (covergroup bins)
#   make dv-irq-latency         worst interrupt entry, return and tail chain of every interrupt
#                               test of the last suite run (IRQWORST lines of the logs)
#   make dv-trace-figures       loop_fir and ctrl_ipc with and without the instruction trace:
#                               equal figures required, trace bytes per instruction printed
#   make dv-macro-test          the tests of DV_MACRO_TESTS on the macro build of the bench
#                               (OD_ASAP7_MACROS, macro models of dv/macros), both configurations,
#                               after dv-macro-count
#   make dv-macro-count         macro instances of the macro build (Yosys elaboration) against
#                               syn/<cfg>/macros.mk, both configurations
#
# Design files: RTL_FILES (set by the top Makefile) and the file lists DV_RTL_F (rtl/*.f).

DV_DIR       ?= dv
DV_BUILD     ?= build/dv
DV_PYTHON    ?= python3
DV_VERILATOR ?= verilator
DV_QEMU      ?= qemu-riscv32
# Spike: the one that .ci/run installs into build/tools/spike (Python venv), else spike on PATH
DV_SPIKE     ?= $(firstword $(wildcard build/tools/spike/bin/spike) spike)
RV_PREFIX    ?= riscv64-unknown-elf-
DV_MARCH     ?= rv32imfc_zicsr_zifencei
DV_MABI      ?= ilp32f
CFG          ?= npu
DV_RTL_F     ?= $(wildcard rtl/*.f)
RTL_FILES    ?=
DV_REF_FILES ?= $(wildcard $(DV_DIR)/ref/*.cc) $(DV_DIR)/ref/od_ref_pkg.sv
DV_PKG_FILES ?= rtl/pkg/od_pkg.sv rtl/pkg/od_isa_pkg.sv
DV_REF_DEPS  := $(DV_REF_FILES) $(wildcard $(DV_DIR)/ref/*.svh $(DV_DIR)/ref/*.h)
DV_JOBS      ?= 4

DV_CC      := $(RV_PREFIX)gcc
DV_NM      := $(RV_PREFIX)nm
DV_CFLAGS  := -march=$(DV_MARCH) -mabi=$(DV_MABI) -nostdlib -nostartfiles -static -g \
              -Wl,--no-warn-rwx-segments \
              -I$(DV_DIR)/sw -Isw/include -L$(DV_DIR)/sw
# Shipped software linked into every program: the shadow-stack spill and fill handlers
DV_SW_LIB  := sw/od_ss_handlers.S
DV_SW_DEPS := $(DV_DIR)/sw/crt0.S $(DV_DIR)/sw/od_dsp_asm.h $(DV_DIR)/sw/od_test.h \
              $(DV_DIR)/sw/od_irq.h $(DV_DIR)/sw/od_pmp_test.h $(DV_DIR)/sw/od_trace_test.h \
              $(DV_DIR)/sw/od_sections.ld $(DV_DIR)/sw/elf2img.py \
              $(DV_SW_LIB) sw/include/od_dsp_regs.h sw/include/od_ss.h \
              $(wildcard $(DV_DIR)/tests/cases/*.inc)
DV_CASES   := $(patsubst $(DV_DIR)/tests/cases/%.S,%,$(wildcard $(DV_DIR)/tests/cases/*.S)) \
              $(patsubst $(DV_DIR)/tests/cases/%.c,%,$(wildcard $(DV_DIR)/tests/cases/*.c))
# C test programs: freestanding, no library; float code inline (F), no math errno
DV_CCFLAGS := -O2 -ffreestanding -fno-math-errno -Wall -Werror

# Memory regions per configuration (od_pkg::OD_CFG_NPU_CONTROL, OD_CFG_SENSOR_HUB)
DV_REGIONS_npu    := --region itcm:0x0:65536 --region xdtcm:0x20000:65536 \
                     --region ydtcm:0x30000:65536
DV_REGIONS_sensor := --region itcm:0x0:8192 --region xdtcm:0x20000:4096 \
                     --region ydtcm:0x30000:4096

DV_VFLAGS := --binary --timing --assert --coverage-user --x-assign unique --x-initial unique \
             --timescale 1ns/1ps --build-jobs $(DV_JOBS) \
             -Irtl/pkg -I$(DV_DIR)/env -I$(DV_DIR)/tests -I$(DV_DIR)/ref -I$(DV_DIR)/tb \
             -I$(DV_DIR)/unit/irq \
             -CFLAGS -I$(abspath $(DV_DIR)/ref)
# The model-only bench has no covergroups (and writes no coverage file); every delay of its
# classes is nonzero (the interrupt driver's pin phase is at least 50 ps) and it has no #0 of
# tb_top, so it is built without zero-delay scheduling
DV_VFLAGS_REF := $(filter-out --coverage-user,$(DV_VFLAGS)) --no-sched-zero-delay
# Code coverage of the design (make coverage): line and branch points in the suite's bench.
# DV_CODE_COV=0 builds the bench without them.
DV_CODE_COV   ?= 1
DV_VFLAGS     += $(if $(filter 1,$(DV_CODE_COV)),--coverage-line)
DV_VDEFS_npu    :=
DV_VDEFS_sensor := +define+OD_CFG_SENSOR
# Interrupt probes of the test bench (dv/tb/od_tb_irq_probe.svh): compiled when the top level
# instantiates the interrupt controller and the trap unit has its interrupt hooks; without them
# the interrupt tests fail. DV_IRQ_PROBES=0 or 1 overrides the detection.
DV_IRQ_PROBES ?= $(if $(and $(shell grep -lE '^\s*od_irq_ctrl\s*(#|u_)' rtl/top/od_dsp_top.sv \
                   2>/dev/null),$(shell grep -lE 'output.*irq_kill_o' rtl/trap/od_trap.sv \
                   2>/dev/null)),1,0)
DV_VDEFS_IRQ  := $(if $(filter 1,$(DV_IRQ_PROBES)),+define+OD_TB_IRQ_PROBES)

.PHONY: dv-sw dv-build dv-test dv-qemu dv-qemu-ref dv-spike dv-spike-ref dv-ref-run dv-cov \
        dv-irq-latency dv-clean \
        dv-force dv-macro-test dv-macro-count dv-trace-figures

# ---------------------------------------------------------------------------------------------
# Suite rules generated from the test list
# ---------------------------------------------------------------------------------------------
$(DV_BUILD)/tests.mk: $(DV_DIR)/tests/tests.list $(DV_DIR)/scripts/dv_tests.py
	@mkdir -p $(@D)
	$(DV_PYTHON) $(DV_DIR)/scripts/dv_tests.py mk $< $@

-include $(DV_BUILD)/tests.mk

# ---------------------------------------------------------------------------------------------
# Programs: ELF, per-region images (elf2img.py) and the symbol plusargs (nm): tohost, result,
# and the event instructions of the interrupt sweep tests (sweep_at, sweep_op0..2: od_irq_sweep)
# ---------------------------------------------------------------------------------------------
define DV_SW_RULES
$(DV_BUILD)/sw/$(1)/%.elf: $(DV_DIR)/tests/cases/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_$(1) -T$(DV_DIR)/sw/od_$(1).ld $(DV_DIR)/sw/crt0.S $$< \
	  $(DV_SW_LIB) -o $$@

$(DV_BUILD)/sw/$(1)/%.elf: $(DV_BUILD)/gen/$(1)/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_$(1) -T$(DV_DIR)/sw/od_$(1).ld $(DV_DIR)/sw/crt0.S $$< \
	  $(DV_SW_LIB) -o $$@

$(DV_BUILD)/sw/$(1)/%.elf: $(DV_DIR)/tests/cases/%.c $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) $(DV_CCFLAGS) -DOD_CFG_$(1) -T$(DV_DIR)/sw/od_$(1).ld \
	  $(DV_DIR)/sw/crt0.S $$< $(DV_SW_LIB) -o $$@

$(DV_BUILD)/gen/$(1)/%.S: $(DV_DIR)/gen/od_gen.py
	@mkdir -p $$(@D)
	$(DV_PYTHON) $(DV_DIR)/gen/od_gen.py --cfg $(1) --seed-name $$* -o $$@

# The QEMU user-mode build of a program: OD_QEMU_USER replaces the machine-mode write that
# enables the FP state (OD_FP_INIT, mstatus.FS) by a 4-byte no-op, so every address is the same
$(DV_BUILD)/sw/$(1)-qemu/%.elf: $(DV_DIR)/tests/cases/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_$(1) -DOD_QEMU_USER -T$(DV_DIR)/sw/od_$(1).ld \
	  $(DV_DIR)/sw/crt0.S $$< $(DV_SW_LIB) -o $$@

$(DV_BUILD)/sw/$(1)-qemu/%.elf: $(DV_BUILD)/gen/$(1)/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_$(1) -DOD_QEMU_USER -T$(DV_DIR)/sw/od_$(1).ld \
	  $(DV_DIR)/sw/crt0.S $$< $(DV_SW_LIB) -o $$@

$(DV_BUILD)/sw/$(1)-qemu/%.elf: $(DV_DIR)/tests/cases/%.c $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) $(DV_CCFLAGS) -DOD_CFG_$(1) -DOD_QEMU_USER -T$(DV_DIR)/sw/od_$(1).ld \
	  $(DV_DIR)/sw/crt0.S $$< $(DV_SW_LIB) -o $$@

$(DV_BUILD)/sw/$(1)/%.args: $(DV_BUILD)/sw/$(1)/%.elf
	$(DV_PYTHON) $(DV_DIR)/sw/elf2img.py $$< $$(basename $$@) $(DV_REGIONS_$(1))
	$(DV_NM) $$< | awk '$$$$3 == "tohost" { printf "+tohost=%s ", $$$$1 } \
	  $$$$3 == "result" { printf "+result=%s ", $$$$1 } \
	  $$$$3 ~ /^sweep_(at|op[012])/ { printf "+irq_%s=%s ", $$$$3, $$$$1 } END { print "" }' > $$@
	@grep -q tohost $$@ || { echo "$$<: no tohost symbol"; rm -f $$@; exit 1; }
endef
$(foreach c,npu sensor,$(eval $(call DV_SW_RULES,$(c))))

DV_SW_ALL := $(foreach c,npu sensor,$(foreach p,$(sort $(DV_CASES) $(DV_GENS_$(c))),\
               $(DV_BUILD)/sw/$(c)/$(p).args))

dv-sw: $(DV_SW_ALL)

# Keep the ELF files and generated sources (intermediate files of the pattern chains)
.SECONDARY:

# ---------------------------------------------------------------------------------------------
# Test bench builds
# ---------------------------------------------------------------------------------------------
DV_TB_FILES := $(shell sed -e 's,//.*,,' $(DV_DIR)/tb/tb.f 2>/dev/null)
DV_TB_SRCS  := $(DV_TB_FILES) $(wildcard $(DV_DIR)/env/*.svh) $(wildcard $(DV_DIR)/tests/*.svh) \
               $(wildcard $(DV_DIR)/tb/*.svh) $(DV_DIR)/unit/irq/od_irq_model.svh
# Property checkers of the formal proofs, bound into the design (dv/formal/*/NAME_bind.sv with
# NAME_props.sv): the proved properties also run as concurrent assertions in every test
DV_BIND_FILES := $(foreach b,$(sort $(wildcard $(DV_DIR)/formal/*/od_*_bind.sv)),\
                   $(b:_bind.sv=_props.sv) $(b))
DV_TB_SRCS    += $(DV_BIND_FILES)
# The design: RTL_FILES when the top Makefile gives them, else the file lists
DV_RTL_ARGS := $(if $(strip $(RTL_FILES)),$(RTL_FILES),$(foreach f,$(DV_RTL_F),-f $(f)))
DV_RTL_SRCS := $(RTL_FILES) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*/*.f)

$(DV_BUILD)/sim_%/simv: $(DV_TB_SRCS) $(DV_REF_DEPS) $(DV_RTL_SRCS) $(DV_RTL_F)
	@test -n "$(strip $(DV_RTL_F) $(RTL_FILES))" || \
	  { echo "dv-build: no design files (rtl/*.f or RTL_FILES)"; exit 1; }
	@mkdir -p $(@D)
	$(DV_VERILATOR) $(DV_VFLAGS) $(DV_VDEFS_$*) $(DV_VDEFS_IRQ) --top-module tb_top -Mdir $(@D) \
	  -o simv \
	  $(DV_RTL_ARGS) $(DV_BIND_FILES) $(DV_REF_FILES) $(DV_TB_FILES) \
	  > $(@D)/verilate.log 2>&1 || { tail -40 $(@D)/verilate.log; exit 1; }

$(DV_BUILD)/ref_%/simv: $(DV_DIR)/tb/tb_ref_only.sv $(DV_DIR)/tb/od_tb_cfg_pkg.sv \
                        $(DV_DIR)/tb/od_tb_if.sv $(DV_DIR)/env/od_env_pkg.sv \
                        $(wildcard $(DV_DIR)/env/*.svh) $(DV_REF_DEPS)
	@mkdir -p $(@D)
	$(DV_VERILATOR) $(DV_VFLAGS_REF) $(DV_VDEFS_$*) --top-module tb_ref_only -Mdir $(@D) -o simv \
	  $(DV_PKG_FILES) $(DV_REF_FILES) $(DV_DIR)/tb/od_tb_cfg_pkg.sv $(DV_DIR)/tb/od_tb_if.sv \
	  $(DV_DIR)/env/od_env_pkg.sv $(DV_DIR)/tb/tb_ref_only.sv \
	  > $(@D)/verilate.log 2>&1 || { tail -40 $(@D)/verilate.log; exit 1; }

dv-build: $(DV_BUILD)/sim_$(CFG)/simv

# ---------------------------------------------------------------------------------------------
# Suite: one result file per test and configuration, always rerun
# ---------------------------------------------------------------------------------------------
dv-force:

$(DV_RESULTS_npu) $(DV_RESULTS_sensor): dv-force

dv-test: $(DV_RESULTS_npu) $(DV_RESULTS_sensor)
	@$(DV_PYTHON) $(DV_DIR)/scripts/summary.py --known $(DV_DIR)/tests/known_failures.list $^

# ---------------------------------------------------------------------------------------------
# Macro build: the RAM wrappers tile their large arrays onto the ASAP7 macros (OD_ASAP7_MACROS)
# as in synthesis, simulated by the models of dv/macros. A subset of the suite runs on it: its
# rules are those of tests.mk with the macro bench (macro_CFG) and the folder macro_run.
# ---------------------------------------------------------------------------------------------
DV_MACRO_F     := $(DV_DIR)/macros/macros.f
DV_MACRO_FILES := $(shell sed -e 's,//.*,,' $(DV_MACRO_F) 2>/dev/null)
DV_MACRO_TESTS ?= rv32i_ldst dsp_stbuf dsp_dual_load rand_mem_alias_1 reset_mid_stbuf loop_fir \
                  axi_ldst axi_slave_traffic axi_wrap_corner

$(DV_BUILD)/macro_%/simv: $(DV_TB_SRCS) $(DV_REF_DEPS) $(DV_RTL_SRCS) $(DV_RTL_F) \
                          $(DV_MACRO_F) $(DV_MACRO_FILES)
	@test -n "$(strip $(DV_MACRO_FILES))" || \
	  { echo "dv-macro: no macro models ($(DV_MACRO_F))"; exit 1; }
	@mkdir -p $(@D)
	$(DV_VERILATOR) $(DV_VFLAGS) $(DV_VDEFS_$*) $(DV_VDEFS_IRQ) +define+OD_ASAP7_MACROS \
	  --top-module tb_top -Mdir $(@D) -o simv \
	  $(DV_RTL_ARGS) $(DV_MACRO_FILES) $(DV_BIND_FILES) $(DV_REF_FILES) $(DV_TB_FILES) \
	  > $(@D)/verilate.log 2>&1 || { tail -40 $(@D)/verilate.log; exit 1; }

$(DV_BUILD)/macro_tests.mk: $(DV_BUILD)/tests.mk
	sed -n -e '\,^$$(DV_BUILD)/run/,,/^$$/{s,$$(DV_BUILD)/run/,$$(DV_BUILD)/macro_run/,g' \
	  -e 's,$$(DV_BUILD)/sim_,$$(DV_BUILD)/macro_,g;p}' $< > $@

-include $(DV_BUILD)/macro_tests.mk

DV_MACRO_RESULTS := $(foreach c,npu sensor,$(patsubst $(DV_BUILD)/run/%,$(DV_BUILD)/macro_run/%,\
                      $(filter $(addprefix $(DV_BUILD)/run/$(c)/,$(addsuffix .result,\
                      $(DV_MACRO_TESTS))),$(DV_RESULTS_$(c)))))

$(DV_MACRO_RESULTS): dv-force

# The macro count reads the platform views under FLOW_HOME (syn/syn.mk sets it)
dv-macro-count:
	@fail=0; for c in npu sensor; do FLOW_HOME=$(FLOW_HOME) $(DV_DIR)/macros/count_macros.sh \
	  $$c $(DV_BUILD)/macro_count || fail=1; done; test $$fail -eq 0

dv-macro-test: dv-macro-count $(DV_MACRO_RESULTS)
	@fail=0; for t in $(DV_MACRO_TESTS); do case " $(DV_MACRO_RESULTS) " in *"/$$t.result "*) ;; \
	  *) echo "FAIL $$t: not in $(DV_DIR)/tests/tests.list"; fail=1;; esac; done; \
	$(DV_PYTHON) $(DV_DIR)/scripts/summary.py --known $(DV_DIR)/tests/known_failures.list \
	  $(DV_MACRO_RESULTS) && test $$fail -eq 0

# QEMU comparison (user-level programs of the npu configuration, base ISA and F). The 'fpu'
# log item adds fcsr and the FPRs to the state QEMU prints before every instruction.
# ---------------------------------------------------------------------------------------------
DV_QEMU_CMP := $(DV_PYTHON) $(DV_DIR)/scripts/qemu_cmp.py

$(DV_BUILD)/qemu/%.qemu.log: $(DV_BUILD)/sw/npu-qemu/%.elf
	@mkdir -p $(@D)
	@timeout 60 $(DV_QEMU) -B 0x10000000 -one-insn-per-tb -d nochain,cpu,fpu -D $@ $< \
	  || { echo "$<: QEMU run failed"; rm -f $@; exit 1; }

dv-qemu-ref: $(DV_BUILD)/ref_npu/simv \
             $(foreach t,$(DV_QEMU_TESTS),$(DV_BUILD)/qemu/$(word 2,$(subst :, ,$(t))).qemu.log \
               $(DV_BUILD)/sw/npu/$(word 2,$(subst :, ,$(t))).args)
	@$(DV_PYTHON) $(DV_DIR)/scripts/qemu_suite.py --mode ref --build $(DV_BUILD) \
	  --tests "$(DV_QEMU_TESTS)"

dv-qemu: $(DV_BUILD)/ref_npu/simv \
         $(foreach t,$(DV_QEMU_TESTS),$(DV_BUILD)/qemu/$(word 2,$(subst :, ,$(t))).qemu.log \
           $(DV_BUILD)/run/npu/$(word 1,$(subst :, ,$(t))).result)
	@$(DV_PYTHON) $(DV_DIR)/scripts/qemu_suite.py --mode all --build $(DV_BUILD) \
	  --tests "$(DV_QEMU_TESTS)"

# Spike comparison (the programs of the QEMU comparison, npu configuration). Spike's debug
# module and boot ROM sit at address 0, so the program runs in supervisor mode under Sv32
# translation: virtual 0 (the design's addresses) maps to Spike's memory at physical
# 0x8000_0000 (dv/sw/od_spike_boot.S). The Spike image is the program linked with the boot code
# (od_spike.ld), checked to hold the design's image byte for byte, with its sections' load
# addresses moved up by DV_SPIKE_PHYS and the symbols tohost and fromhost (Spike's host
# interface; fromhost is the double word after tohost and result, written only in answer to a
# host call, never for an exit) at their physical addresses.
# ---------------------------------------------------------------------------------------------
DV_OBJCOPY         := $(RV_PREFIX)objcopy
DV_SPIKE_PHYS      := 0x80000000
DV_SPIKE_BOOT      := 0x90000000:0x4000
DV_SPIKE_PC        := $(word 1,$(subst :, ,$(DV_SPIKE_BOOT)))
DV_SPIKE_MAX_INSNS := 1000000
DV_SPIKE_SRCS      := $(DV_DIR)/sw/od_spike_boot.S $(DV_DIR)/sw/od_spike.ld $(DV_DIR)/sw/od_npu.ld
# Spike's memory: the regions of the npu map (DV_REGIONS_npu) at DV_SPIKE_PHYS + address, and
# the boot region of od_spike.ld
DV_SPIKE_MEM := $(shell for r in $(filter-out --region,$(DV_REGIONS_npu)); do \
                  IFS=: read -r n a s <<< "$$r"; \
                  printf '0x%x:0x%x,' $$(( $(DV_SPIKE_PHYS) + a )) $$s; \
                done)$(DV_SPIKE_BOOT)

$(DV_BUILD)/sw/npu-spike/%.lnk.elf: $(DV_DIR)/tests/cases/%.S $(DV_SW_DEPS) $(DV_SPIKE_SRCS)
	@mkdir -p $(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_npu -T$(DV_DIR)/sw/od_spike.ld $(DV_DIR)/sw/crt0.S $< \
	  $(DV_SW_LIB) $(DV_DIR)/sw/od_spike_boot.S -o $@

$(DV_BUILD)/sw/npu-spike/%.lnk.elf: $(DV_BUILD)/gen/npu/%.S $(DV_SW_DEPS) $(DV_SPIKE_SRCS)
	@mkdir -p $(@D)
	$(DV_CC) $(DV_CFLAGS) -DOD_CFG_npu -T$(DV_DIR)/sw/od_spike.ld $(DV_DIR)/sw/crt0.S $< \
	  $(DV_SW_LIB) $(DV_DIR)/sw/od_spike_boot.S -o $@

$(DV_BUILD)/sw/npu-spike/%.lnk.elf: $(DV_DIR)/tests/cases/%.c $(DV_SW_DEPS) $(DV_SPIKE_SRCS)
	@mkdir -p $(@D)
	$(DV_CC) $(DV_CFLAGS) $(DV_CCFLAGS) -DOD_CFG_npu -T$(DV_DIR)/sw/od_spike.ld \
	  $(DV_DIR)/sw/crt0.S $< $(DV_SW_LIB) $(DV_DIR)/sw/od_spike_boot.S -o $@

# The program image (every loaded section but the boot code) must be the design's
$(DV_BUILD)/sw/npu-spike/%.elf: $(DV_BUILD)/sw/npu-spike/%.lnk.elf $(DV_BUILD)/sw/npu/%.elf
	$(DV_OBJCOPY) -O binary -R .spikeboot $< $(@:.elf=.img)
	$(DV_OBJCOPY) -O binary $(DV_BUILD)/sw/npu/$*.elf $(@:.elf=.design.img)
	@cmp -s $(@:.elf=.img) $(@:.elf=.design.img) || \
	  { echo "$@: the program image differs from the design's ($(DV_BUILD)/sw/npu/$*.elf)"; \
	    exit 1; }
	@th=$$($(DV_NM) $< | awk '$$3 == "tohost" { print $$1 }'); \
	test -n "$$th" || { echo "$<: no tohost symbol"; exit 1; }; \
	th=$$(( 0x$$th + $(DV_SPIKE_PHYS) )); \
	$(DV_OBJCOPY) --change-section-lma '*+$(DV_SPIKE_PHYS)' --change-section-lma .spikeboot+0 \
	  --strip-symbol=tohost --add-symbol tohost=$$(printf '0x%x' $$th),global \
	  --add-symbol fromhost=$$(printf '0x%x' $$(( th + 8 ))),global $< $@

# A missing Spike, a failed or timed-out run or an empty log fails; spike_cmp.py checks that
# the run stored the pass to tohost
$(DV_BUILD)/spike/%.spike.log: $(DV_BUILD)/sw/npu-spike/%.elf
	@mkdir -p $(@D)
	@command -v $(DV_SPIKE) >/dev/null || \
	  { echo "dv-spike: no Spike ($(DV_SPIKE)); .ci/run installs it"; exit 1; }
	@timeout 120 $(DV_SPIKE) --isa=rv32imfc -m$(DV_SPIKE_MEM) --pc=$(DV_SPIKE_PC) \
	  --instructions=$(DV_SPIKE_MAX_INSNS) --log-commits --log=$@ $< > $(@:.log=.out) 2>&1 \
	  || { echo "$<: Spike run failed (exit $$?)"; cat $(@:.log=.out); rm -f $@; exit 1; }
	@test -s $@ || { echo "$@: empty Spike log"; rm -f $@; exit 1; }

DV_SPIKE_LOGS := $(foreach t,$(DV_QEMU_TESTS),\
                   $(DV_BUILD)/spike/$(word 2,$(subst :, ,$(t))).spike.log)

dv-spike-ref: $(DV_BUILD)/ref_npu/simv $(DV_SPIKE_LOGS) \
              $(foreach t,$(DV_QEMU_TESTS),$(DV_BUILD)/sw/npu/$(word 2,$(subst :, ,$(t))).args)
	@$(DV_PYTHON) $(DV_DIR)/scripts/spike_suite.py --mode ref --build $(DV_BUILD) \
	  --tests "$(DV_QEMU_TESTS)"

dv-spike: $(DV_BUILD)/ref_npu/simv $(DV_SPIKE_LOGS) \
          $(foreach t,$(DV_QEMU_TESTS),$(DV_BUILD)/run/npu/$(word 1,$(subst :, ,$(t))).result)
	@$(DV_PYTHON) $(DV_DIR)/scripts/spike_suite.py --mode all --build $(DV_BUILD) \
	  --tests "$(DV_QEMU_TESTS)"

# Every program of the suite on the reference model alone (no design needed)
dv-ref-run: $(DV_BUILD)/ref_npu/simv $(DV_BUILD)/ref_sensor/simv $(DV_SW_ALL)
	@$(DV_PYTHON) $(DV_DIR)/scripts/ref_suite.py --build $(DV_BUILD) \
	  --list $(DV_DIR)/tests/tests.list

dv-cov:
	@$(DV_PYTHON) $(DV_DIR)/scripts/cov_report.py $(wildcard $(DV_BUILD)/run/*/*.cov.dat)

# Latency figures of the interrupt tests (the monitor's IRQWORST line of each log); fails when a
# log has none (the test did not get to its end)
dv-irq-latency:
	@logs="$(wildcard $(DV_BUILD)/run/*/irq_*.log)"; test -n "$$logs" || \
	  { echo "dv-irq-latency: no interrupt test logs in $(DV_BUILD)/run"; exit 1; }; \
	fail=0; for f in $$logs; do grep -h '^IRQWORST' $$f || { echo "$$f: no IRQWORST line"; \
	  fail=1; }; done; test $$fail -eq 0

# First-release figures with the trace on (doc/testplan.rst, Instruction trace): the figures of
# loop_fir and ctrl_ipc equal with and without trace, and the trace bytes per instruction
DV_TRACE_PAIRS := loop_fir:trc_loop_fir ctrl_ipc:trc_ctrl_ipc
dv-trace-figures: $(foreach p,$(DV_TRACE_PAIRS),$(foreach t,$(subst :, ,$(p)),\
                    $(DV_BUILD)/run/npu/$(t).result))
	@$(DV_PYTHON) $(DV_DIR)/scripts/trace_figures.py $(DV_BUILD)/run/npu $(DV_TRACE_PAIRS)

dv-clean:
	rm -rf $(DV_BUILD)
