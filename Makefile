# Omaha-DSP build entry points. Run from the repository root.
#   make lint   Verilator -Wall and slang on both shipped configurations, Verible format check,
#               Verilator -Wall on the top-level test bench of both configurations (lint-tb)
#   make test   unit testbenches, reference-model tests, the top-level suite (both configs) and
#               its macro-build subset (dv-macro-test)
#   make elab   Yosys (read_slang) elaboration of both configurations: no latch except the clock
#               gate cell, no combinational loop, no undriven or multiply driven net
#   make ci     lint, test, elab, coverage, formal and mutants (the command CI runs)
#   make coverage  line and branch coverage of the RTL and the covergroup bins over the top-level
#               suite of both configurations (runs the suite), limit 90 %
#   make formal the SymbiYosys proofs of dv/formal
#   make mutants  the mutant check: one-line faults of dv/mutants/mutants.tsv, each on a copy of
#               the design against its test (use make -jN; dv/mutants/mutants.mk)
#   make synth  synthesis and slow-corner timing of a configuration (syn/syn.mk, not in CI)
SHELL     := /bin/bash
ROOT      := $(CURDIR)
BUILD     := $(ROOT)/build
CONFIGS   := npu sensor
RTL_F     := rtl/od_dsp.f
RTL_FILES := $(shell sed -n 's/^\(rtl\/[^ ]*\.sv\)$$/\1/p' $(shell sed -n 's/^-f //p' $(RTL_F)))
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS      ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all ci lint test elab lint-verilator lint-slang lint-format lint-tb format unit-test clean \
        coverage formal

all: ci

ci: lint test elab coverage formal mutants

# ------------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format lint-tb

lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))
lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --timing -DSYNTHESIS lint/verilator.vlt -f $(RTL_F) \
	  lint/od_lint_$*.sv --top-module od_lint_$*

lint-slang: $(addprefix lint-slang-,$(CONFIGS))
# slang: its extra warning group, as errors. A unique case with a default item is the house
# style for X-safety of incomplete one-hot decodes, so that one warning is off.
SLANG_FLAGS := --quiet -Wextra -Wno-case-redundant-default -Werror
lint-slang-%:
	$(SLANG) $(SLANG_FLAGS) -DSYNTHESIS -f $(RTL_F) lint/od_lint_$*.sv --top od_lint_$*

# The top-level test bench as dv/dv.mk builds it: the same design, model and bench files, the
# same defines and include paths, assertions and covergroups; the design's waivers
# (lint/verilator.vlt) and the bench's (lint/tb.vlt). The model's C++ sources are not Verilog.
LINT_TB_FLAGS = $(filter-out --binary --x-assign --x-initial unique --build-jobs \
                  $(DV_JOBS) -CFLAGS -I$(abspath $(DV_DIR)/ref),$(DV_VFLAGS))
lint-tb: $(addprefix lint-tb-,$(CONFIGS))
lint-tb-%:
	$(VERILATOR) --lint-only -Wall $(LINT_TB_FLAGS) $(DV_VDEFS_$*) $(DV_VDEFS_IRQ) \
	  lint/verilator.vlt lint/tb.vlt --top-module tb_top $(DV_RTL_ARGS) \
	  $(filter %.sv,$(DV_REF_FILES)) $(DV_TB_FILES)

VERIBLE_FLAGS := --flagfile=lint/verible-format.flags
lint-format:
	@fail=0; for f in $(RTL_FILES) lint/*.sv; do \
	  if ! $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1; then \
	    echo "format: $$f differs from verible-verilog-format output"; fail=1; fi; \
	done; test $$fail -eq 0 && echo "format: $(words $(RTL_FILES)) RTL files clean"

format:
	$(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --inplace $(RTL_FILES) lint/*.sv

# ------------------------------------------------------------------------------------------------
# elab
# ------------------------------------------------------------------------------------------------
elab: $(addprefix elab-,$(CONFIGS))
elab-%:
	@mkdir -p $(BUILD)/elab
	lint/elab.sh $* $(BUILD)/elab

# ------------------------------------------------------------------------------------------------
# test
# ------------------------------------------------------------------------------------------------
# Unit testbenches (dv/unit/<name>/run.sh) and the reference-model tests (dv/ref/test/run.sh),
# run in parallel; each writes build/unit/<name>.log and a verdict file, the summary reads them.
UNIT_NAMES := $(sort $(notdir $(patsubst %/run.sh,%,$(wildcard dv/unit/*/run.sh)))) ref

test: unit-test dv-test dv-qemu dv-spike dv-macro-test

# A bench named in dv/unit/known_failures.list (a new bench that fails on a listed design issue)
# is reported KNOWN and does not fail the target; every other failure does.
UNIT_KNOWN := dv/unit/known_failures.list
unit-test: $(addprefix $(BUILD)/unit/,$(addsuffix .verdict,$(UNIT_NAMES)))
	@pass=0; fail=0; known=0; for n in $(UNIT_NAMES); do \
	  listed=$$(awk -v n=$$n '$$1 == n' $(UNIT_KNOWN)); \
	  if grep -q '^PASS' $(BUILD)/unit/$$n.verdict 2>/dev/null; then pass=$$((pass+1)); \
	    test -z "$$listed" || echo "unit $$n passes but is listed in $(UNIT_KNOWN)"; \
	  elif [ -n "$$listed" ]; then known=$$((known+1)); \
	    echo "KNOWN unit $$n (log: build/unit/$$n.log; known failure: $(UNIT_KNOWN))"; \
	  else fail=$$((fail+1)); echo "FAIL unit $$n (log: build/unit/$$n.log)"; \
	       tail -20 $(BUILD)/unit/$$n.log; fi; \
	done; echo "unit: $$pass passed, $$fail failed, $$known known failures"; test $$fail -eq 0

$(BUILD)/unit/%.verdict: FORCE
	@mkdir -p $(BUILD)/unit
	@script=$$(if [ "$*" = ref ]; then echo dv/ref/test/run.sh; else echo dv/unit/$*/run.sh; fi); \
	if bash $$script > $(BUILD)/unit/$*.log 2>&1; then echo "PASS unit $*" | tee $@; \
	else echo "FAIL unit $*" | tee $@; fi

.PHONY: FORCE
FORCE:

include dv/dv.mk

# ------------------------------------------------------------------------------------------------
# coverage and formal
# ------------------------------------------------------------------------------------------------
# The suite's bench carries the line and branch points (dv/dv.mk, DV_CODE_COV), so the results of
# one suite run serve test and coverage: in one make run (make ci coverage) the suite runs once.
# Coverage of the passing tests of both configurations, merged with verilator_coverage, after the
# exclusions of dv/coverage/exclusions.tsv; fails below 90 % of lines or branches and on any
# covergroup bin never hit or test-plan cover point sampled by no covergroup.
COV_MIN ?= 90
coverage: $(DV_RESULTS_npu) $(DV_RESULTS_sensor)
	$(DV_PYTHON) dv/scripts/cov_code.py --run $(DV_BUILD)/run/npu $(DV_BUILD)/run/sensor \
	  --merged $(DV_BUILD)/coverage.dat --exclusions dv/coverage/exclusions.tsv \
	  --testplan doc/testplan.rst --min $(COV_MIN)

# Every proof of dv/formal (SymbiYosys); fails on any FAIL, ERROR, UNKNOWN, time-out or missing tool
formal:
	OD_FORMAL_BUILD=$(BUILD)/formal bash dv/formal/run.sh
# Mutant check (make mutants): dv/mutants/mutants.mk, doc/verification.rst (Mutants)
include dv/mutants/mutants.mk

# Synthesis and layout (make synth, make synth-unit, make pnr): not part of CI; doc/timing.rst
include syn/syn.mk

clean:
	rm -rf $(BUILD)
