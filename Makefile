include tools/tools.mk
include tools/synth.mk
include dv/coverage.mk

BUILDS := xgpon_w32 xgpon_w64 xgspon_w32 xgspon_w64
OUT := build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
TEST_TIMEOUT ?= 900

RTL_LIST := rtl/hbl_onu_phy.f
MACRO_MODELS := dv/models/fakeregfile_128x64.sv
MACROS := fakeregfile_128x64
TEST_LIST := dv/tests.list
RUN_TEST := bash dv/run_test.sh

MAKEFLAGS += --no-print-directory --output-sync=target --keep-going -j$(JOBS)
export TEST_LIST PYTHON VERILATOR SIM_TAG SIM_RUN TEST_TIMEOUT
export PYTHONDONTWRITEBYTECODE := 1
export HARNESS_ROOT := $(abspath $(OUT)/top)

wrapper = syn/hbl_onu_phy_$(1).sv

# results: every check writes one record, PASS or FAIL, and never stops make

LINT_RESULTS := $(foreach b,$(BUILDS),$(OUT)/lint/verilator.$(b).result $(OUT)/lint/slang.$(b).result)
ELAB_RESULTS := $(foreach b,$(BUILDS),$(OUT)/elab/$(b).result)

# test ids are NAME.RUNNER; ONLY='rs_%' keeps the matching ones
TEST_IDS := $(shell $(RUN_TEST) --ids $(TEST_LIST) $(SIM_TAG))
ifdef ONLY
TEST_IDS := $(filter $(ONLY),$(TEST_IDS))
endif
TEST_RESULTS := $(addprefix $(OUT)/test/,$(addsuffix .result,$(TEST_IDS)))

# each top-level test waits for its harness build, shared with the others
HARNESS_OF := $(shell $(RUN_TEST) --harness $(TEST_LIST) $(SIM_TAG))
harness_id = $(word 1,$(subst :, ,$(1)))
harness_stamp = $(HARNESS_ROOT)/$(word 2,$(subst :, ,$(1))).stamp
$(foreach pair,$(HARNESS_OF),$(if $(filter $(call harness_id,$(pair)),$(TEST_IDS)),\
  $(eval $(OUT)/test/$(call harness_id,$(pair)).result: | $(call harness_stamp,$(pair)))))

# record NAME, COMMAND: the command's output goes to the log beside the record
define record
	@mkdir -p $(@D)
	@if ( $(2) ) > $(basename $@).log 2>&1; then echo "PASS $(1)"; \
	else echo "FAIL $(1) (see $(basename $@).log)"; fi > $@
endef

# summary RESULTS: prints every record and the count; a missing record fails
define summary
	@pass=0; fail=0; \
	for result in $(1); do \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then pass=$$((pass + 1)); cat $$result; \
	  else fail=$$((fail + 1)); cat $$result 2>/dev/null || echo "FAIL $$result (no record)"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

.PHONY: all ci lint test elab mutants versions clean FORCE

all: ci

ci: $(LINT_RESULTS) $(TEST_RESULTS) $(ELAB_RESULTS) $(OUT)/mutants.result
	$(call summary,$^)

lint: $(LINT_RESULTS)
	$(call summary,$^)

test: $(TEST_RESULTS)
	$(call summary,$^)

elab: $(ELAB_RESULTS)
	$(call summary,$^)

# lint: Verilator and slang on each shipped build, warnings included

$(OUT)/lint/verilator.%.result: FORCE
	$(call record,lint verilator $*,$(VERILATOR) --lint-only -Wall --top-module hbl_onu_phy_$* \
	  -F $(RTL_LIST) $(MACRO_MODELS) $(call wrapper,$*))

$(OUT)/lint/slang.%.result: FORCE
	$(call record,lint slang $*,$(SLANG) -Werror --top hbl_onu_phy_$* \
	  -F $(RTL_LIST) $(MACRO_MODELS) $(call wrapper,$*))

# elab: synthesis reads each build with the macro as a black box

$(OUT)/elab/%.result: FORCE
	$(call record,elab $*,$(call elab_cmd,hbl_onu_phy_$*,$(MACRO_MODELS),$(MACROS),\
	  -F $(RTL_LIST) $(call wrapper,$*)))

# test: one record per list entry and runner

$(OUT)/test/%.result: FORCE
	@$(RUN_TEST) $(OUT)/test $*

$(HARNESS_ROOT)/%.stamp: FORCE
	@mkdir -p $(@D)
	@if env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD=$(basename $*) \
	  SIM=$(subst .,,$(suffix $*)) TOP_BUILD_ROOT=$(HARNESS_ROOT) BUILD_JOBS=1 build \
	  > $(HARNESS_ROOT)/$*.log 2>&1; then echo ok; else echo failed; fi > $@

# mutants: each drawn row of the table applied to a copy and run against its test

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ && $$10 == "drawn" { print $$1 }' $(MUTANT_TABLE))
MUTANT_RESULTS := $(addprefix $(OUT)/mutants/,$(addsuffix .result,$(MUTANT_IDS)))

mutants: $(MUTANT_RESULTS)
	@bash dv/mutants/run_mutant.sh --summary $(OUT)/mutants $(MUTANT_IDS)

$(OUT)/mutants.result: $(MUTANT_RESULTS)
	$(call record,mutants,bash dv/mutants/run_mutant.sh --summary $(OUT)/mutants $(MUTANT_IDS))

$(OUT)/mutants/%.result: FORCE
	@bash dv/mutants/run_mutant.sh $* $(OUT)/mutants > /dev/null

versions:
	@for tool in $(VERILATOR) $(SLANG) $(TOOL_VERSIONS); do $$tool --version | head -n 1; done

clean:
	rm -rf $(OUT)

FORCE:
