# line and branch coverage of rtl/ over the Verilator runs

COVERAGE ?= 0
COVERAGE_MIN ?= 90
# The counters placed in functions count as side effects where a function is
# called in a case item, which is harmless, so that warning is off. The
# configuration file leaves the packages uninstrumented (its comment says why).
# A harness with coverage is compiled file by file at -O1, because at -O2 the
# counters made single files of the W = 32 build take the compiler minutes
# instead of seconds, and grouped files over 900 s.
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-SIDEEFFECT $(abspath dv/coverage.vlt) \
	--output-groups 0
COVERAGE_CXX_OPT ?= -O1
# An hbl_onu harness instruments the new RTL only (see the configuration
# file). Its builds and tests are told by their names, which start with onu_.
COVERAGE_ONU_FLAGS ?= +define+HBL_COVERAGE_FRAMING_ONLY
VERILATOR_COVERAGE ?= verilator_coverage
# cover-point bins, and which of them the run must hit (ci or full)
COVER_BINS ?= dv/cover_points.list
COVER_SCOPE ?= ci

# The new RTL of hbl_onu, the framing sublayer's files and the top, is
# figured apart and held to the same minimum. Its packages are left out, as
# Verilator writes no point of a package to the data.
rtl_list = $(addprefix rtl/,$(shell sed -e 's,//.*,,' $(1)))
COVERAGE_NEW_RTL := $(filter-out %_pkg.sv,$(filter-out $(call rtl_list,rtl/hbl_onu_phy.f),\
  $(call rtl_list,rtl/hbl_xgtc.f)) rtl/hbl_onu.sv)
coverage_comma := ,
coverage_empty :=
coverage_space := $(coverage_empty) $(coverage_empty)
# files of the set that hold no coverage point at all
COVERAGE_NO_POINTS := rtl/hbl_xgtc.sv rtl/hbl_xgtc_regs.sv
# The decryption files are also held to the minimum one by one, as the
# framing sublayer's figure could hide a stage that its tests barely reach.
COVERAGE_DECRYPT_RTL := rtl/hbl_aes128_sbox.sv rtl/hbl_aes128_key_step.sv rtl/hbl_aes128_round.sv \
  rtl/hbl_aes128.sv rtl/hbl_xgem_decrypt.sv rtl/hbl_xgtc_regs_keys.sv
coverage_files = $(subst $(coverage_space),$(coverage_comma),$(strip $(1)))
COVERAGE_SETS ?= --set new_rtl=$(call coverage_files,$(COVERAGE_NEW_RTL)) \
  --set decryption=$(call coverage_files,$(COVERAGE_DECRYPT_RTL)) --each decryption \
  $(addprefix --no-points ,$(COVERAGE_NO_POINTS))

# OUT comes from the command line here, as the includer sets its default later
COVERAGE_RESULT := $(or $(OUT),build)/coverage.result
COVERAGE_RESULTS := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_RESULT))

coverage_dir = $(abspath $(OUT))/coverage
coverage_ids = $(filter %.verilator,$(TEST_IDS))
coverage_test_results = $(filter %.verilator.result,$(TEST_RESULTS))
coverage_harnesses = $(filter %.verilator.stamp,$(HARNESSES))

# With COVERAGE=1 the Verilator runs and harness builds take the option, and
# the simulator's builds and runs stay as they are. The mark is touched as
# make starts, so data older than it, left by an earlier run, is refused.
dry_run = $(findstring n,$(firstword -$(MAKEFLAGS)))

ifeq ($(COVERAGE),1)
coverage_mark := $(or $(OUT),build)/coverage/start
ifeq ($(dry_run),)
$(shell mkdir -p $(dir $(coverage_mark))data && touch $(coverage_mark))
endif
%.verilator.result: export VERILATOR_EXTRA = $(COVERAGE_FLAGS) $(if $(filter onu_%,$(notdir $@)),$(COVERAGE_ONU_FLAGS))
%.verilator.result: export CXX_OPT = $(COVERAGE_CXX_OPT)
%.verilator.result: export COVERAGE_DIR = $(coverage_dir)/data
%.verilator.stamp: export VERILATOR_EXTRA = $(COVERAGE_FLAGS) $(if $(filter onu_%,$(notdir $@)),$(COVERAGE_ONU_FLAGS))
%.verilator.stamp: export CXX_OPT = $(COVERAGE_CXX_OPT)
endif

# Every top-level Verilator run writes its cover-point record, beside its
# coverage data or else beside its test record. The mark is touched as the
# first make starts, so a record older than it is refused.
plain_mark := $(or $(OUT),build)/test/start
ifeq ($(dry_run)$(MAKELEVEL),0)
$(shell mkdir -p $(dir $(plain_mark)) && touch $(plain_mark))
endif

.PHONY: coverage coverage-runs

# The prerequisites name lists that the includer defines after this file.
.SECONDEXPANSION:

# the runs and harness builds of a coverage record, without the record
coverage-runs: $$(coverage_harnesses) $$(coverage_test_results)

# The record merges the data of the selected Verilator runs that passed.
# A run that did not pass, data missing or left from an earlier run, a tool
# failure or a line of the data not understood fails it, as do figures below
# the minimum.
$(COVERAGE_RESULT): $$(coverage_harnesses) $$(coverage_test_results) FORCE
	@mkdir -p $(@D)
	@if $(PYTHON) dv/coverage_summary.py --min $(COVERAGE_MIN) --tool $(VERILATOR_COVERAGE) \
	  --since $(coverage_dir)/start --results $(abspath $(OUT))/test \
	  --bins $(COVER_BINS) --scope $(COVER_SCOPE) $(COVERAGE_SETS) \
	  $(coverage_dir) $(coverage_dir)/data $(coverage_ids) \
	  > $(basename $@).log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict coverage ($$(tail -n 1 $(basename $@).log), see $(basename $@).log)" > $@

# coverage_run DIR,IDS,SCOPE: a make of its own runs the Verilator tests IDS
# with coverage in the folder DIR, apart from other results, and writes the
# record DIR/coverage.result, which needs a hit on every cover point of SCOPE.
# It shares the caller's job slots. Its harness builds go to DIR-top, as deep
# as the others, because the compiler cache matches paths relative to the
# build folder and then reuses the harness files they share. Under make -n it
# prints the commands of its own make and writes nothing. With the goal
# coverage-runs in place of the record, it makes the runs only.
coverage_make = $(MAKE) $(or $(4),$(1)/coverage.result) OUT=$(1) HARNESS_ROOT=$(abspath $(1))-top \
  COVERAGE=1 COVER_SCOPE=$(3) ONLY='$(2)'
define coverage_run
	+@$(if $(dry_run),$(call coverage_make,$(1),$(2),$(3),$(4)),mkdir -p $(1); \
	$(call coverage_make,$(1),$(2),$(3),$(4)) > $(1).log 2>&1; \
	[ -n "$(4)" ] || [ -f $(1)/coverage.result ] || \
	  echo "FAIL coverage (no record, see $(1).log)" > $(1)/coverage.result)
endef

# make ci measures the unit testbenches and the tests of COVERAGE_LIST, and
# make coverage every Verilator test of the list, in a folder of its own. In
# make ci only the unit testbenches and any test marked "line" in the list
# are built with coverage, and the other tests of the list add the
# cover-point records of their plain runs.
COVERAGE_LIST := dv/tests_coverage.list
COVERAGE_CI_OUT := $(or $(OUT),build)/cov
COVERAGE_CI_RUNS := $(COVERAGE_CI_OUT)/runs.done
COVERAGE_CI_RESULT := $(COVERAGE_CI_OUT)/coverage.result
COVERAGE_ALL_OUT := $(or $(OUT),build)/coverage
COVERAGE_ALL_RESULT := $(COVERAGE_ALL_OUT)/coverage.result
coverage_set_ids = $(patsubst %.coverage,%.verilator,$(filter %.coverage,\
  $(shell $(RUN_TEST) --ids $(TEST_LIST) coverage $(COVERAGE_LIST))))
coverage_plain_names = $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$2 != "line" { print $$1 }' $(COVERAGE_LIST))
coverage_ci_plain_ids = $(filter $(addsuffix .verilator,$(coverage_plain_names)),$(coverage_set_ids))
coverage_ci_ids = $(filter-out $(coverage_ci_plain_ids),$(coverage_set_ids))
coverage_ci_plain_results = $(addprefix $(OUT)/test/,$(addsuffix .result,$(coverage_ci_plain_ids)))
coverage_all_ids = $(filter %.verilator,$(ALL_TEST_IDS))

$(COVERAGE_CI_RUNS): FORCE
	$(call coverage_run,$(COVERAGE_CI_OUT),$(coverage_ci_ids),ci,coverage-runs)
	@$(if $(dry_run),,touch $@)

# the record of make ci, after its runs with coverage and the plain runs
$(COVERAGE_CI_RESULT): $(COVERAGE_CI_RUNS) $$(coverage_ci_plain_results) FORCE
	@if $(PYTHON) dv/coverage_summary.py --min $(COVERAGE_MIN) --tool $(VERILATOR_COVERAGE) \
	  --since $(COVERAGE_CI_OUT)/coverage/start --results $(abspath $(COVERAGE_CI_OUT))/test \
	  --bins $(COVER_BINS) --scope ci $(COVERAGE_SETS) \
	  --plain-dir $(abspath $(OUT))/test --plain '$(coverage_ci_plain_ids)' --plain-since $(plain_mark) \
	  $(abspath $(COVERAGE_CI_OUT))/coverage $(abspath $(COVERAGE_CI_OUT))/coverage/data $(coverage_ci_ids) \
	  > $(basename $@).log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict coverage ($$(tail -n 1 $(basename $@).log), see $(basename $@).log)" > $@

$(COVERAGE_ALL_RESULT): FORCE
	$(call coverage_run,$(COVERAGE_ALL_OUT),$(coverage_all_ids),full)

# the figures come first, then the records of the tests
coverage: $(COVERAGE_ALL_RESULT)
	@cat $(COVERAGE_ALL_OUT)/coverage/summary.txt 2>/dev/null || cat $(COVERAGE_ALL_OUT)/coverage.log
	@echo "annotated sources: $(abspath $(COVERAGE_ALL_OUT))/coverage/annotated"
	$(call summary,$(addprefix $(COVERAGE_ALL_OUT)/test/,$(addsuffix .result,$(coverage_all_ids))) \
	  $(COVERAGE_ALL_RESULT))
