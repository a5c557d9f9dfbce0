# make mutants: the mutant check (doc/verification.rst, Mutants), included by the top Makefile.
# Every row of dv/mutants/mutants.tsv and every baseline (the row's test on the unmutated copy)
# is a target of its own, so make -jN runs them in parallel; the summary reads their verdicts.
# The unmutated copy and its top-level benches are built first: the rows reuse their objects.
MUT_DIR   := dv/mutants
MUT_OUT   := $(BUILD)/mutants
MUT_RUN   := OD_MUTANT_BUILD=$(MUT_OUT) $(MUT_DIR)/run.sh
MUT_ROWS  := $(shell $(MUT_DIR)/run.sh rowdeps 2>/dev/null)
MUT_BASES := $(shell $(MUT_DIR)/run.sh bases 2>/dev/null | tr ' :' '-+')

.PHONY: mutants
mutants: $(MUT_BASES:%=$(MUT_OUT)/base/%.verdict) \
         $(foreach r,$(MUT_ROWS),$(MUT_OUT)/$(word 1,$(subst :, ,$(r))).verdict)
	@$(MUT_RUN) summary

$(MUT_OUT)/base/src.done: FORCE
	@$(MUT_RUN) basebuild src > /dev/null && touch $@

$(MUT_OUT)/base/bench_%.done: $(MUT_OUT)/base/src.done
	@$(MUT_RUN) basebuild $* && touch $@

# mut_base_rule CFG-TEST: a baseline run (a top-level test waits for the bench of its config)
define mut_base_rule
$(MUT_OUT)/base/$(1).verdict: $(if $(findstring -unit+,$(1)),$(MUT_OUT)/base/src.done,\
                              $(MUT_OUT)/base/bench_$(firstword $(subst -, ,$(1))).done) FORCE
	@$(MUT_RUN) base $(firstword $(subst -, ,$(1))) \
	  $(subst +,:,$(patsubst $(firstword $(subst -, ,$(1)))-%,%,$(1))) > /dev/null
endef
$(foreach b,$(MUT_BASES),$(eval $(call mut_base_rule,$(b))))

# mut_row_rule ID CFG KIND: a row (a top-level row waits for the unmutated bench it reuses)
define mut_row_rule
$(MUT_OUT)/$(1).verdict: $(if $(filter top,$(3)),$(MUT_OUT)/base/bench_$(2).done) FORCE
	@$(MUT_RUN) row $(1)
endef
mut_w = $(word $(1),$(subst :, ,$(2)))
mut_row = $(call mut_row_rule,$(call mut_w,1,$(1)),$(call mut_w,2,$(1)),$(call mut_w,3,$(1)))
$(foreach r,$(MUT_ROWS),$(eval $(call mut_row,$(r))))
