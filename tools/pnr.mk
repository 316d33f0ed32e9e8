# layout of the whole block, one build at a time, at the ASAP7 WC and BC corners

# needs synth.mk and the includer's build_index and summary

pnr_default_goal := $(.DEFAULT_GOAL)

# the PHY, then the subsystem hbl_onu in the same builds as onu_BUILD
PNR_BUILDS ?= xgpon_w32 xgspon_w32 xgpon_w64 xgspon_w64 \
	onu_xgpon_w32 onu_xgspon_w32 onu_xgpon_w64 onu_xgspon_w64
# OUT comes from the command line here, as the includer sets its default later
PNR_OUT ?= $(abspath $(or $(OUT),build)/pnr)
PNR_CONFIG ?= syn/pnr/config.mk
PNR_FLOW_HOME ?= $(SYNTH_FLOW_HOME)
PNR_EXE ?= $(shell command -v laypnr)
NUM_CORES ?= 2
PNR_EQ_WALL ?= 1800
pnr_top = $(call synth_pick,$(1),$(SYNTH_ONU_TOP),$(SYNTH_TOP))
PNR_CLOCKS := clk_line pclk
pnr_comma := ,
define pnr_newline


endef
pnr_quoted = $(subst $(eval) ,$(pnr_comma) ,$(foreach word,$(1),'$(word)'))

# The reset synchronizers, whose stages are the only registers left without
# recovery and removal checks. Each has PNR_RESET_SYNC_STAGES stages, and
# every one must be found in the routed netlist.
PNR_RESET_SYNCS := u_onu_phy.u_line_reset_sync u_onu_phy.u_clock_stop_sync \
	$(addprefix u_onu_phy.u_regs.u_apb.,u_apb_reset_sync u_line_reset_sync u_cdc_reset_sync)
PNR_ONU_RESET_SYNCS := $(subst u_onu_phy.,u_onu.u_onu_phy.,$(PNR_RESET_SYNCS)) \
	u_onu.u_xgtc.u_line_reset_sync \
	$(addprefix u_onu.u_xgtc.u_regs.u_apb.,u_apb_reset_sync u_line_reset_sync u_cdc_reset_sync)
PNR_RESET_SYNC_STAGES := 2

pnr_results_dir = $(PNR_OUT)/$(1)/flow/results/asap7/$(1)/base
pnr_reports_dir = $(PNR_OUT)/$(1)/flow/reports/asap7/$(1)/base

# synthesis as make synth does it, with the stages that guide eqcheck
pnr_synth_command = $(call synth_command,$(1),$(PNR_OUT)/$(1)/synth,-stages $(PNR_OUT)/$(1)/synth/stages)

pnr_flow_variables = DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) HBL_BUILD=$(1) \
	WORK_HOME=$(PNR_OUT)/$(1)/flow SYNTH_NETLIST_FILES=$(PNR_OUT)/$(1)/synth/synth.v \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES)

# what the report hook reads besides the flow's own variables
pnr_hook_environment = PNR_RESET_SYNCS='$(call synth_pick,$(1),$(PNR_ONU_RESET_SYNCS),$(PNR_RESET_SYNCS))' \
	PNR_RESET_SYNC_STAGES=$(PNR_RESET_SYNC_STAGES)

# the flow up to its final report, whose hook writes the build's figures,
# and the merged GDS
pnr_flow_command = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(call pnr_hook_environment,$(1)) $(MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	$(pnr_flow_variables) POST_FINAL_REPORT_TCL=$(abspath tools/pnr/report.tcl) \
	$(call pnr_results_dir,$(1))/6_final.v $(call pnr_results_dir,$(1))/6_final.gds

# the figures from the routed database where the final report stopped
pnr_route_report_command = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(call pnr_hook_environment,$(1)) $(MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	$(pnr_flow_variables) RUN_SCRIPT=$(abspath tools/pnr/route_report.tcl) \
	RUN_LOG_NAME_STEM=pnr_route_report run

# the reference is the build's RTL with the macro as a library cell, written
# to the build's eq folder or to the folder given as $(2)
pnr_ref_command = gatesyn ref --top $(call pnr_top,$(1)) \
	-GBUILD=$(call build_index,$(patsubst onu_%,%,$(1))) \
	--lib $(lastword $(SYNTH_LIBS)) -o $(or $(2),$(PNR_OUT)/$(1)/eq)/in/ref.v \
	--findings $(or $(2),$(PNR_OUT)/$(1)/eq)/in/ref.found \
	-F $(call synth_pick,$(1),$(SYNTH_ONU_RTL_LIST),$(SYNTH_RTL_LIST)) \
	$(call synth_pick,$(1),$(SYNTH_ONU_WRAPPER),$(SYNTH_WRAPPER))

# mode replace: every power-up of the routed netlist must act as one of the
# RTL, so registers that no reset sets need no assumption. With two clocks the
# glitch guard is off, as the synchronizers cross between them.
define pnr_eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(call pnr_top,$(1))'
verilog_design2_top: '$(call pnr_top,$(1))'
liberty_files: [$(call pnr_quoted,$(SYNTH_LIBS))]
coarse_cells: true
golden_x: free
mode: replace
clock: [$(call pnr_quoted,$(PNR_CLOCKS))]
control_rule: off
hints: ['in/stages']
threads: $(NUM_CORES)
budget_wall_s: $(PNR_EQ_WALL)
report_json: 'report.json'
endef

PNR_RESULTS := $(foreach b,$(PNR_BUILDS),$(PNR_OUT)/$(b).result)

.PHONY: pnr
.NOTPARALLEL: pnr

pnr: $(PNR_RESULTS)
	$(call summary,$^)

# One record a build. Every step runs, and a step that can't run fails the
# build; so do a relaxed clock, a constraint that does not apply, an untimed
# rx_sd, and a register with a set or clear pin that lacks a recovery or
# removal check at either corner, other than the synchronizer stages, whose
# count must be that of PNR_RESET_SYNCS.
$(PNR_OUT)/%.result: FORCE
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/eq/in
	@start=$$(date +%s); failures=; \
	if ! $(call pnr_synth_command,$*) > $(PNR_OUT)/$*/synth.log 2>&1; then failures="$$failures synthesis"; fi; \
	if grep -q 'FLOW-042\|\[SDC-' $(PNR_OUT)/$*/synth.log; then failures="$$failures constraints"; fi; \
	synth_seconds=$$(( $$(date +%s) - start )); \
	if ! $(call pnr_flow_command,$*) > $(PNR_OUT)/$*/flow.log 2>&1; then failures="$$failures flow"; fi; \
	flow_seconds=$$(( $$(date +%s) - start - synth_seconds )); \
	figures=$(call pnr_reports_dir,$*)/pnr_figures.txt; \
	if [ ! -f $$figures ] && [ -f $(call pnr_results_dir,$*)/5_route.odb ]; then \
	  $(call pnr_route_report_command,$*) > $(PNR_OUT)/$*/route_report.log 2>&1; \
	fi; \
	figure() { awk -v name="$$1" '$$1 == name { print $$2 }' $$figures 2>/dev/null; }; \
	corner() { awk -v kind="$$1" -v name="$$2" '$$1 == kind && $$2 == name { print $$3 }' $$figures 2>/dev/null; }; \
	[ "$$(figure unrouted)" = 0 ] || failures="$$failures routing"; \
	[ -s $(call pnr_results_dir,$*)/6_final.gds ] || failures="$$failures gds"; \
	drc=$$(grep -cs 'violation type' $(call pnr_reports_dir,$*)/5_route_drc.rpt); \
	[ "$$drc" = 0 ] || failures="$$failures drc"; \
	for name in WC.max WC.min BC.max BC.min; do \
	  case "$$(corner slack $$name)" in ""|none|-*) failures="$$failures slack:$$name";; esac; \
	  case "$$(corner reset $$name)" in ""|none|-*) failures="$$failures reset:$$name";; esac; \
	done; \
	for name in WC.max BC.max; do \
	  case "$$(corner crossing $$name)" in ""|none|-*) failures="$$failures crossing:$$name";; esac; \
	done; \
	for name in WC.max WC.min BC.max BC.min; do \
	  case "$$(corner rx_sd $$name)" in ""|none|-*) failures="$$failures rx_sd:$$name";; esac; \
	done; \
	resets() { awk -v name="$$1" '$$1 == "reset_registers" { for (i = 3; i < NF; i += 2) if ($$i == name) print $$(i + 1) }' $$figures 2>/dev/null; }; \
	[ "$$(resets untimed)" = 0 ] || failures="$$failures untimed_resets"; \
	stages_expected=$$(( $(words $(call synth_pick,$*,$(PNR_ONU_RESET_SYNCS),$(PNR_RESET_SYNCS))) * $(PNR_RESET_SYNC_STAGES) )); \
	[ "$$(resets synchronizer_stages)" = "$$stages_expected" ] || failures="$$failures reset_synchronizers"; \
	equivalence="not run"; eq_seconds=0; \
	if [ -f $(call pnr_results_dir,$*)/6_final.v ]; then \
	  eq_start=$$(date +%s); \
	  cp $(call pnr_results_dir,$*)/6_final.v $(PNR_OUT)/$*/eq/in/net.v; \
	  cp -r $(PNR_OUT)/$*/synth/stages $(PNR_OUT)/$*/eq/in/stages; \
	  printf '%b\n' "$(subst $(pnr_newline),\n,$(call pnr_eq_job,$*))" > $(PNR_OUT)/$*/eq/job.yaml; \
	  if $(call pnr_ref_command,$*) > $(PNR_OUT)/$*/ref.log 2>&1 \
	     && (cd $(PNR_OUT)/$*/eq && eqcheck --config job.yaml) > $(PNR_OUT)/$*/eq.log 2>&1; then \
	    equivalence=equivalent; \
	  else equivalence="$$(grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' $(PNR_OUT)/$*/eq.log || echo 'no verdict')"; fi; \
	  eq_seconds=$$(( $$(date +%s) - eq_start )); \
	fi; \
	[ "$$equivalence" = equivalent ] || failures="$$failures equivalence"; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ -z "$$failures" ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo "$$verdict pnr $* (see $(PNR_OUT)/$*)"; \
	  grep -m1 '\[ERROR' $(PNR_OUT)/$*/flow.log | sed 's/^/  flow_error /'; \
	  echo "  cells $$(figure cells) registers $$(figure registers) macros $$(figure macros)"; \
	  echo "  area_um2 $$(figure area) core_um2 $$(figure core_area) utilization_pct $$(figure utilization)"; \
	  echo "  nets $$(figure nets) unrouted $$(figure unrouted) drc $${drc:-none}"; \
	  echo "  parasitics $$(figure parasitics)"; \
	  echo "  slack_ps WC_setup $$(corner slack WC.max) WC_hold $$(corner slack WC.min) BC_setup $$(corner slack BC.max) BC_hold $$(corner slack BC.min)"; \
	  echo "  tns_ps WC_setup $$(corner tns WC.max) WC_hold $$(corner tns WC.min) BC_setup $$(corner tns BC.max) BC_hold $$(corner tns BC.min)"; \
	  echo "  reset_ps WC_recovery $$(corner reset WC.max) WC_removal $$(corner reset WC.min) BC_recovery $$(corner reset BC.max) BC_removal $$(corner reset BC.min)"; \
	  echo "  reset_registers $$(figure reset_registers) untimed $$(resets untimed) synchronizer_stages $$(resets synchronizer_stages) expected $$stages_expected"; \
	  echo "  rx_sd_ps WC_setup $$(corner rx_sd WC.max) WC_hold $$(corner rx_sd WC.min) BC_setup $$(corner rx_sd BC.max) BC_hold $$(corner rx_sd BC.min)"; \
	  echo "  crossing_ps WC $$(corner crossing WC.max) BC $$(corner crossing BC.max)"; \
	  echo "  equivalence $$equivalence"; \
	  echo "  seconds $$seconds synthesis $$synth_seconds flow $$flow_seconds equivalence $$eq_seconds"; \
	  for failure in $$failures; do echo "  failure $$failure"; done; \
	  for name in WC_max WC_min BC_max BC_min; do \
	    paths=$(call pnr_reports_dir,$*)/pnr_paths_$$name.txt; \
	    if [ -f $$paths ] && grep -q 'slack (VIOLATED)' $$paths; then \
	      echo "  worst_$$name $$(awk '/^Startpoint/ { start = $$2 } /^Endpoint/ { end = $$2 } \
	        /slack \(VIOLATED\)/ { print start " -> " end " slack " $$1; exit }' $$paths)"; \
	    fi; \
	  done; } > $@

# The same equivalence check on the synthesized netlist, without the layout,
# as $(PNR_EQ_SYNTH_OUT)/BUILD.result. Synthesis runs with the stages, as
# make pnr runs it, into the build's own folder.
PNR_EQ_SYNTH_BUILDS ?= onu_xgpon_w32
PNR_EQ_SYNTH_OUT ?= $(PNR_OUT)/eq_synth
PNR_EQ_SYNTH_RESULTS := $(foreach b,$(PNR_EQ_SYNTH_BUILDS),$(PNR_EQ_SYNTH_OUT)/$(b).result)

.PHONY: pnr-eq-synth
.NOTPARALLEL: pnr-eq-synth

pnr-eq-synth: $(PNR_EQ_SYNTH_RESULTS)
	$(call summary,$^)

$(PNR_EQ_SYNTH_OUT)/%.result: FORCE
	@rm -rf $(PNR_EQ_SYNTH_OUT)/$* && mkdir -p $(PNR_EQ_SYNTH_OUT)/$*/synth $(PNR_EQ_SYNTH_OUT)/$*/eq/in
	@start=$$(date +%s); failures=; equivalence="not run"; eq_seconds=0; \
	if ! $(call synth_command,$*,$(PNR_EQ_SYNTH_OUT)/$*/synth,-stages $(PNR_EQ_SYNTH_OUT)/$*/synth/stages) \
	     > $(PNR_EQ_SYNTH_OUT)/$*/synth.log 2>&1; then failures="$$failures synthesis"; fi; \
	synth_seconds=$$(( $$(date +%s) - start )); \
	if [ -z "$$failures" ]; then \
	  eq_start=$$(date +%s); \
	  cp $(PNR_EQ_SYNTH_OUT)/$*/synth/synth.v $(PNR_EQ_SYNTH_OUT)/$*/eq/in/net.v; \
	  cp -r $(PNR_EQ_SYNTH_OUT)/$*/synth/stages $(PNR_EQ_SYNTH_OUT)/$*/eq/in/stages; \
	  printf '%b\n' "$(subst $(pnr_newline),\n,$(call pnr_eq_job,$*))" > $(PNR_EQ_SYNTH_OUT)/$*/eq/job.yaml; \
	  if $(call pnr_ref_command,$*,$(PNR_EQ_SYNTH_OUT)/$*/eq) > $(PNR_EQ_SYNTH_OUT)/$*/ref.log 2>&1 \
	     && (cd $(PNR_EQ_SYNTH_OUT)/$*/eq && eqcheck --config job.yaml) > $(PNR_EQ_SYNTH_OUT)/$*/eq.log 2>&1; then \
	    equivalence=equivalent; \
	  else equivalence="$$(grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' $(PNR_EQ_SYNTH_OUT)/$*/eq.log || echo 'no verdict')"; fi; \
	  eq_seconds=$$(( $$(date +%s) - eq_start )); \
	fi; \
	[ "$$equivalence" = equivalent ] || failures="$$failures equivalence"; \
	if [ -z "$$failures" ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo "$$verdict pnr-eq-synth $* (see $(PNR_EQ_SYNTH_OUT)/$*)"; \
	  echo "  equivalence $$equivalence"; \
	  echo "  seconds $$(( $$(date +%s) - start )) synthesis $$synth_seconds equivalence $$eq_seconds"; \
	  for failure in $$failures; do echo "  failure $$failure"; done; } > $@

# Each build's netlist in Poppy: from unknown state through reset with the
# kit's cell models and no timing, then one top-level harness test with the
# netlist in place of the RTL top. The routed netlist is taken where it
# exists, else the build is synthesized as make synth does it. The subsystem
# builds take testbenches, a shim and a test of their own, and their harness
# is built with HBL_GATE, which puts the shim in place of hbl_onu. Both
# reset testbenches share the clocks, resets and check of PNR_GATE_CHECK.
PNR_GATE_TB ?= dv/gate/tb_gate_reset.sv
PNR_GATE_CHECK ?= dv/gate/tb_gate_reset_check.sv
PNR_GATE_SHIM ?= dv/gate/hbl_onu_phy_gate.sv
PNR_GATE_TEST ?= irq
PNR_GATE_ARGS ?=
PNR_GATE_ONU_TB ?= dv/gate/tb_onu_gate_reset.sv
PNR_GATE_ONU_SHIM ?= dv/gate/hbl_onu_gate.sv
PNR_GATE_ONU_TEST ?= onu_gate_traffic
PNR_GATE_ONU_ARGS ?= +frames=4
PNR_CELL_MODELS ?= $(wildcard $(PNR_FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(PNR_FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
pnr_routed = $(call pnr_results_dir,$(1))/6_final.v
pnr_netlist = $(if $(wildcard $(call pnr_routed,$(1))),$(call pnr_routed,$(1)),$(abspath $(SYNTH_OUT))/$(1)/synth.v)
pnr_netlist_kind = $(if $(wildcard $(call pnr_routed,$(1))),routed,synthesized)
pnr_gate_tb = $(call synth_pick,$(1),$(PNR_GATE_ONU_TB),$(PNR_GATE_TB))
pnr_gate_test = $(call synth_pick,$(1),$(PNR_GATE_ONU_TEST),$(PNR_GATE_TEST))
pnr_gate_args = $(call synth_pick,$(1),$(PNR_GATE_ONU_ARGS),$(PNR_GATE_ARGS))
pnr_gate_packages = rtl/hbl_pkg.sv $(call synth_pick,$(1),rtl/hbl_xgtc_pkg.sv)
# the PHY's harness takes the packages alone beside the netlist, and the
# subsystem's the whole RTL for the copy that gives the link taps
pnr_gate_sources = $(call synth_pick,$(1),$(shell grep -v '^\s*//' dv/onu/files.f),\
	$(filter %_pkg.sv,$(shell grep -v '^\s*//' dv/top/files.f)) $(MACRO_MODELS))
PNR_GATE_RESULTS := $(foreach b,$(PNR_BUILDS),$(PNR_OUT)/gate/$(b).reset.result $(PNR_OUT)/gate/$(b).test.result)

.PHONY: pnr-gate
.NOTPARALLEL: pnr-gate

pnr-gate: $(PNR_GATE_RESULTS)
	$(call summary,$^)

$(foreach b,$(PNR_BUILDS),$(if $(wildcard $(call pnr_routed,$(b))),,\
  $(eval $(PNR_OUT)/gate/$(b).reset.result $(PNR_OUT)/gate/$(b).test.result: $(SYNTH_OUT)/$(b).result)))

$(PNR_OUT)/gate/%.reset.result: FORCE
	$(call record,pnr-gate reset $* $(call pnr_netlist_kind,$*),poppy sim -nospecify \
	  --top $(basename $(notdir $(call pnr_gate_tb,$*))) \
	  -GBUILD=$(call build_index,$(patsubst onu_%,%,$*)) --seed 1 $(call pnr_gate_packages,$*) \
	  $(addprefix -v ,$(PNR_CELL_MODELS)) $(MACRO_MODELS) $(call pnr_netlist,$*) $(PNR_GATE_CHECK) $(call pnr_gate_tb,$*))

# the harness's own file list, with the cell models, netlist and shim
$(PNR_OUT)/gate/%.test.result: FORCE
	@mkdir -p $(@D)/$*
	@printf '%s\n' $(call pnr_gate_sources,$*) $(PNR_CELL_MODELS) $(call pnr_netlist,$*) \
	  $(call synth_pick,$*,$(PNR_GATE_ONU_SHIM),$(PNR_GATE_SHIM) dv/top/tb_top.sv) > $(@D)/$*/files.f
	$(call record,pnr-gate test $(call pnr_gate_test,$*) $* $(call pnr_netlist_kind,$*),env -u MAKEFLAGS -u MAKELEVEL \
	  $(MAKE) -f dv/top/top.mk BUILD=$* SIM=$(SIM_TAG) TEST=$(call pnr_gate_test,$*) SEED=1 \
	  PLUSARGS='$(call pnr_gate_args,$*)' $(call synth_pick,$*,VERILATOR_EXTRA=-DHBL_GATE) \
	  TOP_FILES=$(@D)/$*/files.f TOP_BUILD_ROOT=$(@D)/$*/top BUILD_JOBS=2 run)

.DEFAULT_GOAL := $(pnr_default_goal)
