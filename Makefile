# Omaha-DSP build entry points. Run from the repository root.
#   make lint   Verilator -Wall and slang on both shipped configurations, Verible format check
#   make test   unit testbenches, reference-model tests and the top-level suite (both configs)
#   make elab   Yosys (read_slang) elaboration of both configurations: no latch except the clock
#               gate cell, no combinational loop, no undriven or multiply driven net
#   make ci     lint, test and elab (the command CI runs)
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

.PHONY: all ci lint test elab lint-verilator lint-slang lint-format format unit-test clean

all: ci

ci: lint test elab

# ------------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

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
UNIT_TESTS := $(sort $(wildcard dv/unit/*/run.sh)) dv/ref/test/run.sh

test: unit-test dv-test dv-qemu

unit-test:
	@mkdir -p $(BUILD)/unit
	@pass=0; fail=0; for t in $(UNIT_TESTS); do \
	  name=$$(basename $$(dirname $$t)); \
	  if bash $$t > $(BUILD)/unit/$$name.log 2>&1; then pass=$$((pass+1)); echo "PASS unit $$name"; \
	  else fail=$$((fail+1)); echo "FAIL unit $$name (log: build/unit/$$name.log)"; \
	       tail -20 $(BUILD)/unit/$$name.log; fi; \
	done; echo "unit: $$pass passed, $$fail failed"; test $$fail -eq 0

include dv/dv.mk

clean:
	rm -rf $(BUILD)
