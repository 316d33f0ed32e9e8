# layout of single units at the ASAP7 slow and fast corners

# needs the libraries of synth.mk and the includer's build_index

pnr_default_goal := $(.DEFAULT_GOAL)

PNR_UNITS ?= hbl_tod hbl_us_grant_sched hbl_us_burst_builder hbl_frame_sync \
	hbl_aligner hbl_psbd_decoder hbl_regs hbl_rs_decoder
PNR_BUILD ?= xgpon_w32
# OUT comes from the command line here, as the includer sets its default later
PNR_OUT ?= $(abspath $(or $(OUT),build)/pnr)
PNR_CONFIG ?= syn/pnr/config.mk
PNR_SDC ?= syn/pnr/unit.sdc
PNR_RTL_LIST ?= rtl/hbl_onu_phy.f
PNR_FLOW_HOME ?= $(SYNTH_FLOW_HOME)
PNR_EXE ?= $(shell command -v laypnr)
NUM_CORES ?= 2
PNR_EQ_WALL ?= 1800

# units whose clock or reset ports are not clk and rst_n
PNR_CLOCKS := hbl_regs:pclk,clk_line
PNR_RESETS := hbl_regs:presetn,rst_line_n
pnr_comma := ,
define pnr_newline


endef
pnr_ports = $(subst $(pnr_comma), ,$(or $(patsubst $(1):%,%,$(filter $(1):%,$(2))),$(3)))
pnr_clocks = $(call pnr_ports,$(1),$(PNR_CLOCKS),clk)
pnr_resets = $(call pnr_ports,$(1),$(PNR_RESETS),rst_n)
pnr_quoted = $(subst $(eval) ,$(pnr_comma) ,$(foreach word,$(1),'$(word)'))

pnr_results_dir = $(PNR_OUT)/$(1)/flow/results/asap7/$(1)/base
pnr_reports_dir = $(PNR_OUT)/$(1)/flow/reports/asap7/$(1)/base

# the unit's own module with the build's configuration, and the stages that
# guide eqcheck
pnr_synth_command = gatesyn --top $(1) -GCfg='hbl_pkg::build_cfg($(call build_index,$(PNR_BUILD)))' \
	$(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	--same-polarity $(addprefix --reset ,$(call pnr_resets,$(1))) \
	--tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
	--sdc $(PNR_SDC) --threads $(SYNTH_THREADS) \
	--stages $(PNR_OUT)/$(1)/synth/stages --stat $(PNR_OUT)/$(1)/synth/stat.txt \
	-o $(PNR_OUT)/$(1)/synth/synth.v -F $(PNR_RTL_LIST)

# the flow up to its final report, whose hook writes the unit's figures
pnr_flow_command = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) \
	WORK_HOME=$(PNR_OUT)/$(1)/flow SYNTH_NETLIST_FILES=$(PNR_OUT)/$(1)/synth/synth.v \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
	POST_FINAL_REPORT_TCL=$(abspath tools/pnr/unit_report.tcl) \
	$(call pnr_results_dir,$(1))/6_final.v

# the figures from the routed database where the final report stopped
pnr_route_report_command = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) \
	WORK_HOME=$(PNR_OUT)/$(1)/flow SYNTH_NETLIST_FILES=$(PNR_OUT)/$(1)/synth/synth.v \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
	RUN_SCRIPT=$(abspath tools/pnr/route_report.tcl) RUN_LOG_NAME_STEM=unit_route_report run

# the reference is the unit's RTL with the macro as a library cell
pnr_ref_command = gatesyn ref --top $(1) -GCfg='hbl_pkg::build_cfg($(call build_index,$(PNR_BUILD)))' \
	--lib $(lastword $(SYNTH_LIBS)) -o $(PNR_OUT)/$(1)/eq/in/ref.v \
	--findings $(PNR_OUT)/$(1)/eq/in/ref.found -F $(PNR_RTL_LIST)

# mode replace: every power-up of the routed netlist must act as one of the
# RTL, so registers that no reset sets need no assumption. With two clocks the
# glitch guard is off, as the synchronizers cross between them.
define pnr_eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(call pnr_quoted,$(SYNTH_LIBS))]
coarse_cells: true
golden_x: free
mode: replace
clock: [$(call pnr_quoted,$(call pnr_clocks,$(1)))]
$(if $(word 2,$(call pnr_clocks,$(1))),control_rule: off)
hints: ['in/stages']
threads: $(NUM_CORES)
budget_wall_s: $(PNR_EQ_WALL)
report_json: 'report.json'
endef

PNR_RESULTS := $(foreach u,$(PNR_UNITS),$(PNR_OUT)/$(u).result)

.PHONY: pnr
.NOTPARALLEL: pnr

pnr: $(PNR_RESULTS)
	$(call summary,$^)

# one record a unit. Every step runs, and a step that can't run fails the unit.
$(PNR_OUT)/%.result: FORCE
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/eq/in
	@start=$$(date +%s); failures=; \
	if ! $(call pnr_synth_command,$*) > $(PNR_OUT)/$*/synth.log 2>&1; then failures="$$failures synthesis"; fi; \
	if grep -q 'FLOW-042\|\[SDC-' $(PNR_OUT)/$*/synth.log; then failures="$$failures constraints"; fi; \
	if ! $(call pnr_flow_command,$*) > $(PNR_OUT)/$*/flow.log 2>&1; then failures="$$failures flow"; fi; \
	figures=$(call pnr_reports_dir,$*)/unit_figures.txt; \
	if [ ! -f $$figures ] && [ -f $(call pnr_results_dir,$*)/5_route.odb ]; then \
	  $(call pnr_route_report_command,$*) > $(PNR_OUT)/$*/route_report.log 2>&1; \
	fi; \
	figure() { awk -v name="$$1" '$$1 == name { print $$2 }' $$figures 2>/dev/null; }; \
	slack() { awk -v name="$$1" '$$1 == "slack" && $$2 == name { print $$3 }' $$figures 2>/dev/null; }; \
	[ "$$(figure unrouted)" = 0 ] || failures="$$failures routing"; \
	drc=$$(grep -cs 'violation type' $(call pnr_reports_dir,$*)/5_route_drc.rpt); \
	[ "$$drc" = 0 ] || failures="$$failures drc"; \
	for corner in WC.max WC.min BC.max BC.min; do \
	  case "$$(slack $$corner)" in ""|none|-*) failures="$$failures slack:$$corner";; esac; \
	done; \
	equivalence="not run"; \
	if [ -f $(call pnr_results_dir,$*)/6_final.v ]; then \
	  cp $(call pnr_results_dir,$*)/6_final.v $(PNR_OUT)/$*/eq/in/net.v; \
	  cp -r $(PNR_OUT)/$*/synth/stages $(PNR_OUT)/$*/eq/in/stages; \
	  printf '%b\n' "$(subst $(pnr_newline),\n,$(call pnr_eq_job,$*))" > $(PNR_OUT)/$*/eq/job.yaml; \
	  if $(call pnr_ref_command,$*) > $(PNR_OUT)/$*/ref.log 2>&1 \
	     && (cd $(PNR_OUT)/$*/eq && eqcheck --config job.yaml) > $(PNR_OUT)/$*/eq.log 2>&1; then \
	    equivalence=equivalent; \
	  else equivalence="$$(grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' $(PNR_OUT)/$*/eq.log || echo 'no verdict')"; fi; \
	fi; \
	[ "$$equivalence" = equivalent ] || failures="$$failures equivalence"; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ -z "$$failures" ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo "$$verdict pnr $* (see $(PNR_OUT)/$*)"; \
	  grep -m1 '\[ERROR' $(PNR_OUT)/$*/flow.log | sed 's/^/  flow_error /'; \
	  echo "  cells $$(figure cells) macros $$(figure macros) area $$(figure area) um2"; \
	  echo "  nets $$(figure nets) unrouted $$(figure unrouted) drc $${drc:-none}"; \
	  echo "  parasitics $$(figure parasitics)"; \
	  echo "  slack_ps WC_setup $$(slack WC.max) WC_hold $$(slack WC.min) BC_setup $$(slack BC.max) BC_hold $$(slack BC.min)"; \
	  echo "  equivalence $$equivalence"; \
	  echo "  seconds $$seconds"; \
	  for failure in $$failures; do echo "  failure $$failure"; done; \
	  for corner in WC_max WC_min BC_max BC_min; do \
	    paths=$(call pnr_reports_dir,$*)/unit_paths_$$corner.txt; \
	    if [ -f $$paths ] && grep -q 'slack (VIOLATED)' $$paths; then \
	      echo "  worst_$$corner $$(grep -m1 '^Startpoint' $$paths | cut -d' ' -f2) -> $$(grep -m1 '^Endpoint' $$paths | cut -d' ' -f2)"; \
	    fi; \
	  done; } > $@

# the whole build's synthesized netlist in Poppy: from unknown state through
# reset with the kit's cell models and no timing, then one top-level harness
# test with the netlist in place of the RTL top
PNR_GATE_TB ?= dv/gate/tb_gate_reset.sv
PNR_GATE_SHIM ?= dv/gate/hbl_onu_phy_gate.sv
PNR_GATE_TEST ?= irq
PNR_CELL_MODELS ?= $(wildcard $(PNR_FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(PNR_FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_NETLIST = $(abspath $(SYNTH_OUT))/$(PNR_BUILD)/synth.v
PNR_GATE_RESULTS := $(PNR_OUT)/gate/reset.result $(PNR_OUT)/gate/test.result

.PHONY: pnr-gate
.NOTPARALLEL: pnr-gate

pnr-gate: $(PNR_GATE_RESULTS)
	$(call summary,$^)

$(PNR_GATE_RESULTS): $(SYNTH_OUT)/$(PNR_BUILD).result

$(PNR_OUT)/gate/reset.result: FORCE
	$(call record,pnr-gate reset $(PNR_BUILD),poppy sim -nospecify --top tb_gate_reset \
	  -GBUILD=$(call build_index,$(PNR_BUILD)) --seed 1 rtl/hbl_pkg.sv $(addprefix -v ,$(PNR_CELL_MODELS)) \
	  $(MACRO_MODELS) $(PNR_NETLIST) $(PNR_GATE_TB))

# the harness's own file list, with the packages, cell models, macro model,
# netlist and shim in place of the RTL
$(PNR_OUT)/gate/test.result: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(filter %_pkg.sv,$(shell grep -v '^\s*//' dv/top/files.f)) $(PNR_CELL_MODELS) \
	  $(MACRO_MODELS) $(PNR_NETLIST) $(PNR_GATE_SHIM) dv/top/tb_top.sv > $(@D)/files.f
	$(call record,pnr-gate test $(PNR_GATE_TEST) $(PNR_BUILD),env -u MAKEFLAGS -u MAKELEVEL \
	  $(MAKE) -f dv/top/top.mk BUILD=$(PNR_BUILD) SIM=$(SIM_TAG) TEST=$(PNR_GATE_TEST) SEED=1 \
	  TOP_FILES=$(@D)/files.f TOP_BUILD_ROOT=$(@D)/top BUILD_JOBS=2 run)

.DEFAULT_GOAL := $(pnr_default_goal)
