# dv/dv.mk: top-level verification flow, included by the top Makefile. Everything is built
# into $(DV_BUILD).
#
#   make dv-sw                  build every test program (dv/tests/cases, generated streams)
#                               for both configurations
#   make dv-build CFG=npu|sensor  verilate the test bench with the design
#   make dv-test                run the suite of dv/tests/tests.list in both configurations
#                               (use make -j); prints 'N passed, N failed', fails on any failure
#   make dv-qemu                compare base-ISA programs with QEMU: the design's commit log and
#                               the reference model's
#   make dv-qemu-ref            the same for the reference model alone (no design needed)
#   make dv-ref-run             run every program on the reference model alone
#   make dv-cov                 functional coverage of the last suite run (covergroup bins)
#
# Design files: RTL_FILES (set by the top Makefile) and the file lists DV_RTL_F (rtl/*.f).

DV_DIR       ?= dv
DV_BUILD     ?= build/dv
DV_PYTHON    ?= python3
DV_VERILATOR ?= verilator
DV_QEMU      ?= qemu-riscv32
RV_PREFIX    ?= riscv64-unknown-elf-
DV_MARCH     ?= rv32imc_zicsr_zifencei
DV_MABI      ?= ilp32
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
              -I$(DV_DIR)/sw -L$(DV_DIR)/sw
DV_SW_DEPS := $(DV_DIR)/sw/crt0.S $(DV_DIR)/sw/od_dsp_asm.h $(DV_DIR)/sw/od_test.h \
              $(DV_DIR)/sw/od_pmp_test.h \
              $(DV_DIR)/sw/od_sections.ld $(DV_DIR)/sw/elf2img.py
DV_CASES   := $(patsubst $(DV_DIR)/tests/cases/%.S,%,$(wildcard $(DV_DIR)/tests/cases/*.S))

# Memory regions per configuration (od_pkg::OD_CFG_NPU_CONTROL, OD_CFG_SENSOR_HUB)
DV_REGIONS_npu    := --region itcm:0x0:65536 --region xdtcm:0x20000:65536 \
                     --region ydtcm:0x30000:65536
DV_REGIONS_sensor := --region itcm:0x0:8192 --region xdtcm:0x20000:4096 \
                     --region ydtcm:0x30000:4096

DV_VFLAGS := --binary --timing --assert --coverage-user --x-assign unique --x-initial unique \
             --timescale 1ns/1ps -Wno-fatal --build-jobs $(DV_JOBS) \
             -Irtl/pkg -I$(DV_DIR)/env -I$(DV_DIR)/tests -I$(DV_DIR)/ref \
             -CFLAGS -I$(abspath $(DV_DIR)/ref)
# The model-only bench has no covergroups (and writes no coverage file)
DV_VFLAGS_REF := $(filter-out --coverage-user,$(DV_VFLAGS))
DV_VDEFS_npu    :=
DV_VDEFS_sensor := +define+OD_CFG_SENSOR

.PHONY: dv-sw dv-build dv-test dv-qemu dv-qemu-ref dv-ref-run dv-cov dv-clean dv-force

# ---------------------------------------------------------------------------------------------
# Suite rules generated from the test list
# ---------------------------------------------------------------------------------------------
$(DV_BUILD)/tests.mk: $(DV_DIR)/tests/tests.list $(DV_DIR)/scripts/dv_tests.py
	@mkdir -p $(@D)
	$(DV_PYTHON) $(DV_DIR)/scripts/dv_tests.py mk $< $@

-include $(DV_BUILD)/tests.mk

# ---------------------------------------------------------------------------------------------
# Programs: ELF, per-region images (elf2img.py) and the symbol plusargs (nm)
# ---------------------------------------------------------------------------------------------
define DV_SW_RULES
$(DV_BUILD)/sw/$(1)/%.elf: $(DV_DIR)/tests/cases/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -T$(DV_DIR)/sw/od_$(1).ld $(DV_DIR)/sw/crt0.S $$< -o $$@

$(DV_BUILD)/sw/$(1)/%.elf: $(DV_BUILD)/gen/$(1)/%.S $(DV_SW_DEPS) $(DV_DIR)/sw/od_$(1).ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) -T$(DV_DIR)/sw/od_$(1).ld $(DV_DIR)/sw/crt0.S $$< -o $$@

$(DV_BUILD)/gen/$(1)/%.S: $(DV_DIR)/gen/od_gen.py
	@mkdir -p $$(@D)
	$(DV_PYTHON) $(DV_DIR)/gen/od_gen.py --cfg $(1) --seed-name $$* -o $$@

$(DV_BUILD)/sw/$(1)/%.args: $(DV_BUILD)/sw/$(1)/%.elf
	$(DV_PYTHON) $(DV_DIR)/sw/elf2img.py $$< $$(basename $$@) $(DV_REGIONS_$(1))
	$(DV_NM) $$< | awk '$$$$3 == "tohost" { printf "+tohost=%s ", $$$$1 } \
	  $$$$3 == "result" { printf "+result=%s ", $$$$1 } END { print "" }' > $$@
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
DV_TB_SRCS  := $(DV_TB_FILES) $(wildcard $(DV_DIR)/env/*.svh) $(wildcard $(DV_DIR)/tests/*.svh)
# The design: RTL_FILES when the top Makefile gives them, else the file lists
DV_RTL_ARGS := $(if $(strip $(RTL_FILES)),$(RTL_FILES),$(foreach f,$(DV_RTL_F),-f $(f)))
DV_RTL_SRCS := $(RTL_FILES) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*/*.f)

$(DV_BUILD)/sim_%/simv: $(DV_TB_SRCS) $(DV_REF_DEPS) $(DV_RTL_SRCS) $(DV_RTL_F)
	@test -n "$(strip $(DV_RTL_F) $(RTL_FILES))" || \
	  { echo "dv-build: no design files (rtl/*.f or RTL_FILES)"; exit 1; }
	@mkdir -p $(@D)
	$(DV_VERILATOR) $(DV_VFLAGS) $(DV_VDEFS_$*) --top-module tb_top -Mdir $(@D) -o simv \
	  $(DV_RTL_ARGS) $(DV_REF_FILES) $(DV_TB_FILES) \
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
# QEMU comparison (user-level base-ISA programs of the npu configuration)
# ---------------------------------------------------------------------------------------------
DV_QEMU_CMP := $(DV_PYTHON) $(DV_DIR)/scripts/qemu_cmp.py

$(DV_BUILD)/qemu/%.qemu.log: $(DV_BUILD)/sw/npu/%.elf
	@mkdir -p $(@D)
	@timeout 60 $(DV_QEMU) -B 0x10000000 -one-insn-per-tb -d nochain,cpu -D $@ $< \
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

# Every program of the suite on the reference model alone (no design needed)
dv-ref-run: $(DV_BUILD)/ref_npu/simv $(DV_BUILD)/ref_sensor/simv $(DV_SW_ALL)
	@$(DV_PYTHON) $(DV_DIR)/scripts/ref_suite.py --build $(DV_BUILD) \
	  --list $(DV_DIR)/tests/tests.list

dv-cov:
	@$(DV_PYTHON) $(DV_DIR)/scripts/cov_report.py $(wildcard $(DV_BUILD)/run/*/*.cov.dat)

dv-clean:
	rm -rf $(DV_BUILD)
