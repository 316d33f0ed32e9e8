include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include dv/coverage.mk

# shipped builds, then the parameter-range builds that are only linted and
# elaborated; the index is the one of hbl_pkg::build_cfg()
BUILDS := xgpon_w32 xgpon_w64 xgspon_w32 xgspon_w64
CHECK_BUILDS := $(BUILDS) range_min range_max
BUILD_INDEX := xgpon_w32:0 xgpon_w64:1 xgspon_w32:2 xgspon_w64:3 range_min:4 range_max:5
build_index = $(patsubst $(1):%,%,$(filter $(1):%,$(BUILD_INDEX)))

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
SIM_LIST := dv/tests_sim.list
RUN_TEST := bash dv/run_test.sh
HARNESS_JOBS ?= 2
WRAPPER := syn/hbl_onu_phy_build.sv
WRAPPER_TOP := hbl_onu_phy_build

# a make called from a recipe of this one shares its job slots
ifeq ($(MAKELEVEL),0)
MAKEFLAGS += --no-print-directory --output-sync=target --keep-going -j$(JOBS)
endif
export TEST_LIST PYTHON VERILATOR SIM_TAG SIM_RUN TEST_TIMEOUT
export PYTHONDONTWRITEBYTECODE := 1
export HARNESS_ROOT := $(abspath $(OUT)/top)

# Generated test inputs are kept for the runs of one goal (see dv/run_test.sh)
# and removed as the first make starts, so none is taken from an earlier goal.
# A make called from a recipe, such as the coverage run's, shares them.
ifeq ($(MAKELEVEL),0)
VECTOR_CACHE := $(abspath $(OUT))/vectors
ifeq ($(dry_run),)
$(shell rm -rf $(VECTOR_CACHE))
endif
endif
export VECTOR_CACHE

# results: every check writes one record, PASS or FAIL, and never stops make

# the subsystem top with the framing sublayer, at the same configurations,
# checked as onu_BUILD beside the PHY
ONU_RTL_LIST := rtl/hbl_onu.f
ONU_WRAPPER := syn/hbl_onu_build.sv
ONU_WRAPPER_TOP := hbl_onu_build
CHECKS := $(CHECK_BUILDS) $(addprefix onu_,$(CHECK_BUILDS))
check_top = $(call synth_pick,$(1),$(ONU_WRAPPER_TOP),$(WRAPPER_TOP))
check_sources = -F $(call synth_pick,$(1),$(ONU_RTL_LIST),$(RTL_LIST)) $(call synth_pick,$(1),$(ONU_WRAPPER),$(WRAPPER))
check_build = $(call build_index,$(patsubst onu_%,%,$(1)))
check_name = $(subst onu_,onu ,$(1))

LINT_RESULTS := $(foreach b,$(CHECKS),$(OUT)/lint/verilator.$(b).result $(OUT)/lint/slang.$(b).result)
ELAB_RESULTS := $(foreach b,$(CHECKS),$(OUT)/elab/$(b).result)

# test ids are NAME.RUNNER, longest first; ONLY='rs_%' keeps the matching ones.
# Verilator runs the whole list, the simulator every unit testbench and the
# top-level tests named in SIM_LIST, and test-all runs the whole list in both.
TEST_IDS := $(shell $(RUN_TEST) --ids $(TEST_LIST) $(SIM_TAG) $(SIM_LIST))
ALL_TEST_IDS := $(shell $(RUN_TEST) --ids $(TEST_LIST) $(SIM_TAG))
ifdef ONLY
TEST_IDS := $(filter $(ONLY),$(TEST_IDS))
ALL_TEST_IDS := $(filter $(ONLY),$(ALL_TEST_IDS))
endif
TEST_RESULTS := $(addprefix $(OUT)/test/,$(addsuffix .result,$(TEST_IDS)))
ALL_TEST_RESULTS := $(addprefix $(OUT)/test/,$(addsuffix .result,$(ALL_TEST_IDS)))

# Each top-level test waits for its own harness build only. The builds come
# first in every goal, so make starts them all before the tests, and the unit
# testbenches fill the other slots meanwhile.
HARNESS_OF := $(shell $(RUN_TEST) --harness $(TEST_LIST) $(SIM_TAG))
# the model checks that run harness tests of their own wait for those builds
HARNESS_OF += delivered_reedsolo.script:xgspon_w64.verilator us_reedsolo.script:xgspon_w64.verilator \
	us_reedsolo.script:xgpon_w32.verilator decrypted_cryptography.script:onu_xgspon_w64.verilator \
	decrypted_cryptography.script:onu_xgpon_w32.verilator
harness_id = $(word 1,$(subst :, ,$(1)))
harness_stamp = $(HARNESS_ROOT)/$(word 2,$(subst :, ,$(1))).stamp
# The builds whose tests take longest come first, so that make starts them
# first. Builds not named here follow in name order. The other build of each
# width starts after the simulator's, so that the first build of that width
# has usually finished and the compiler cache gives the files they share.
HARNESS_ORDER := xgspon_w64.verilator xgpon_w32.verilator onu_xgspon_w64.verilator onu_xgpon_w32.verilator \
	xgspon_w64.$(SIM_TAG) xgpon_w32.$(SIM_TAG) xgpon_w64.verilator xgspon_w32.verilator \
	onu_xgspon_w64.$(SIM_TAG) onu_xgpon_w32.$(SIM_TAG) xgpon_w64.$(SIM_TAG) xgspon_w32.$(SIM_TAG) \
	range_max.verilator range_min.verilator onu_xgpon_w64.verilator onu_xgspon_w32.verilator \
	range_max.$(SIM_TAG) range_min.$(SIM_TAG) onu_range_max.verilator onu_range_min.verilator
order_harnesses = $(foreach build,$(HARNESS_ORDER),$(filter $(HARNESS_ROOT)/$(build).stamp,$(1))) \
  $(filter-out $(foreach build,$(HARNESS_ORDER),$(HARNESS_ROOT)/$(build).stamp),$(1))
harnesses_of = $(call order_harnesses,$(sort $(foreach pair,$(HARNESS_OF),\
  $(if $(filter $(call harness_id,$(pair)),$(1)),$(call harness_stamp,$(pair))))))
$(foreach pair,$(HARNESS_OF),$(if $(filter $(call harness_id,$(pair)),$(ALL_TEST_IDS) $(TEST_IDS)),\
  $(eval $(OUT)/test/$(call harness_id,$(pair)).result: | $(call harness_stamp,$(pair)))))
# delivered_reedsolo reads the codeword dump of the ds_uncorrectable run in
# the same goal, so it waits for that run instead of making its own
ifneq ($(filter ds_uncorrectable.verilator,$(TEST_IDS) $(ALL_TEST_IDS)),)
$(OUT)/test/delivered_reedsolo.script.result: | $(OUT)/test/ds_uncorrectable.verilator.result
endif
ifneq ($(filter onu_decrypt_random_xgspon_w64.verilator,$(TEST_IDS) $(ALL_TEST_IDS)),)
$(OUT)/test/decrypted_cryptography.script.result: | $(OUT)/test/onu_decrypt_random_xgspon_w64.verilator.result
endif
ifneq ($(filter onu_decrypt_long_xgspon_w64.verilator,$(TEST_IDS) $(ALL_TEST_IDS)),)
$(OUT)/test/decrypted_cryptography.script.result: | $(OUT)/test/onu_decrypt_long_xgspon_w64.verilator.result
endif
ifneq ($(filter onu_decrypt_line_rate_xgpon_w32.verilator,$(TEST_IDS) $(ALL_TEST_IDS)),)
$(OUT)/test/decrypted_cryptography.script.result: | $(OUT)/test/onu_decrypt_line_rate_xgpon_w32.verilator.result
endif
HARNESSES := $(call harnesses_of,$(TEST_IDS))
ALL_HARNESSES := $(call harnesses_of,$(ALL_TEST_IDS))

# record NAME, COMMAND: the command's output goes to the log beside the
# record, which ends with the processor times of the command, as the test
# logs do
define record
	@mkdir -p $(@D)
	@if ( $(2) ) > $(basename $@).log 2>&1; then echo "PASS $(1)"; \
	else echo "FAIL $(1) (see $(basename $@).log)"; fi > $@; \
	times >> $(basename $@).log
endef

# summary RESULTS: prints every record and the count; a missing record fails,
# and a KNOWN record (a failure listed in dv/tests_known.list) is counted apart
define summary
	@pass=0; fail=0; known=0; \
	for result in $(1); do \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then pass=$$((pass + 1)); cat $$result; \
	  elif [ -f $$result ] && grep -q '^KNOWN' $$result; then known=$$((known + 1)); cat $$result; \
	  else fail=$$((fail + 1)); cat $$result 2>/dev/null || echo "FAIL $$result (no record)"; fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures, listed in dv/tests_known.list and the README"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

.PHONY: all ci lint test test-all elab mutants versions clean FORCE

.DEFAULT_GOAL := all
all: ci

include dv/formal/formal.mk

# In make ci the Verilator runs of the coverage set are made once, with the
# coverage option, by the coverage run, and their records are counted from
# its folder. The other tests run as in make test.
CI_COVERED_IDS := $(filter $(coverage_ci_ids),$(TEST_IDS))
CI_COVERED_RESULTS := $(addprefix $(COVERAGE_CI_OUT)/test/,$(addsuffix .result,$(CI_COVERED_IDS)))
CI_TEST_IDS := $(filter-out $(CI_COVERED_IDS),$(TEST_IDS))
CI_TEST_RESULTS := $(addprefix $(OUT)/test/,$(addsuffix .result,$(CI_TEST_IDS)))
$(CI_COVERED_RESULTS): $(COVERAGE_CI_RUNS) ;

# The summary counts results only; a failed harness build fails its tests.
# make starts the goals in this order, so the long ones go first: the harness
# builds that most tests wait for, the coverage runs with their own harness
# builds, and the proofs, which run on one core each. The coverage record
# waits for the plain runs of the coverage set as well.
ci: $(call harnesses_of,$(CI_TEST_IDS)) $(COVERAGE_CI_RUNS) $(FORMAL_RESULTS) $(CI_COVERED_RESULTS) \
	$(CI_TEST_RESULTS) $(COVERAGE_CI_RESULT) $(OUT)/mutants.result $(LINT_RESULTS) $(ELAB_RESULTS)
	$(call summary,$(filter %.result,$^))

lint: $(LINT_RESULTS)
	$(call summary,$^)

test: $(HARNESSES) $(TEST_RESULTS) $(COVERAGE_RESULTS)
	$(call summary,$(filter %.result,$^))

test-all: $(ALL_HARNESSES) $(ALL_TEST_RESULTS)
	$(call summary,$(filter %.result,$^))

elab: $(ELAB_RESULTS)
	$(call summary,$^)

# lint: Verilator and slang on each build, warnings included

$(OUT)/lint/verilator.%.result: FORCE
	$(call record,lint verilator $(call check_name,$*),$(VERILATOR) --lint-only -Wall \
	  --top-module $(call check_top,$*) -GBUILD=$(call check_build,$*) $(MACRO_MODELS) $(call check_sources,$*))

$(OUT)/lint/slang.%.result: FORCE
	$(call record,lint slang $(call check_name,$*),$(SLANG) -Werror \
	  --top $(call check_top,$*) -G BUILD=$(call check_build,$*) $(MACRO_MODELS) $(call check_sources,$*))

# elab: synthesis reads each build with the macro as a black box

$(OUT)/elab/%.result: FORCE
	$(call record,elab $(call check_name,$*),$(call elab_cmd,$(call check_top,$*),$(MACRO_MODELS),$(MACROS),\
	  $(call check_sources,$*),BUILD=$(call check_build,$*)))

# test: one record per list entry and runner

$(OUT)/test/%.result: FORCE
	@$(RUN_TEST) $(OUT)/test $*

$(HARNESS_ROOT)/%.stamp: FORCE
	@mkdir -p $(@D)
	@if env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD=$(basename $*) \
	  SIM=$(subst .,,$(suffix $*)) TOP_BUILD_ROOT=$(HARNESS_ROOT) BUILD_JOBS=$(HARNESS_JOBS) build \
	  > $(HARNESS_ROOT)/$*.log 2>&1; then echo ok; else echo failed; fi > $@; \
	  times >> $(HARNESS_ROOT)/$*.log

# mutants: each drawn row of the table applied to a copy and run against its test

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ && $$10 == "drawn" { print $$1 }' $(MUTANT_TABLE))
MUTANT_RESULTS := $(addprefix $(OUT)/mutants/,$(addsuffix .result,$(MUTANT_IDS)))

# A mutant runs in the simulator, or in Verilator where the runner keeps it
# there, and in make ci it waits for the run of its test on the design in the
# same runner, whose passing record then serves as the mutant's baseline, so
# that run is not made a second time in a copy.
export MUTANT_SIM_RUN
ifneq ($(filter ci all,$(or $(MAKECMDGOALS),all)),)
MUTANT_TESTS := $(shell SIM_TAG=$(SIM_TAG) bash dv/mutants/run_mutant.sh --tests $(MUTANT_IDS))
ci_record = $(if $(filter $(1),$(CI_COVERED_IDS)),$(COVERAGE_CI_OUT)/test/$(1).result,\
  $(if $(filter $(1),$(CI_TEST_IDS)),$(OUT)/test/$(1).result))
$(foreach pair,$(MUTANT_TESTS),$(eval $(OUT)/mutants/$(word 1,$(subst :, ,$(pair))).result: \
  | $(call ci_record,$(word 2,$(subst :, ,$(pair))))))
$(MUTANT_RESULTS): export MUTANT_BASELINE_FROM = $(OUT)/test $(COVERAGE_CI_OUT)/test
endif

mutants: $(MUTANT_RESULTS)
	@bash dv/mutants/run_mutant.sh --summary $(OUT)/mutants $(MUTANT_IDS)

$(OUT)/mutants.result: $(MUTANT_RESULTS)
	$(call record,mutants,bash dv/mutants/run_mutant.sh --summary $(OUT)/mutants $(MUTANT_IDS))

$(OUT)/mutants/%.result: FORCE
	@mkdir -p $(@D)
	@bash dv/mutants/run_mutant.sh $* $(OUT)/mutants > $(basename $@).log 2>&1; times >> $(basename $@).log

versions:
	@for tool in $(VERILATOR) $(SLANG) $(TOOL_VERSIONS); do $$tool --version | head -n 1; done

clean:
	rm -rf $(OUT)

FORCE:
