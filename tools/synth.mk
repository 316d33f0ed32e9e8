# synthesis and timing of the full-size builds at the ASAP7 slow corner

# the includer keeps its own default goal
synth_default_goal := $(.DEFAULT_GOAL)

SYNTH_BUILDS ?= xgpon_w32 xgpon_w64 xgspon_w32 xgspon_w64
# the subsystem hbl_onu in the same builds, as onu_BUILD
SYNTH_ONU_BUILDS ?= $(addprefix onu_,$(SYNTH_BUILDS))
# OUT comes from the command line here, as the includer sets its default later
SYNTH_OUT ?= $(or $(OUT),build)/synth
SYNTH_THREADS ?= 2
SYNTH_SDC ?= syn/constraints.sdc syn/synth_resets.sdc
SYNTH_RTL_LIST ?= rtl/hbl_onu_phy.f
SYNTH_FLOW_HOME ?= $(or $(FLOW_HOME),/opt/orfs/flow)

# slow corner, RVT cells, then the macro; the first library sets the units
SYNTH_LIB_DIR := $(SYNTH_FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# endpoints are reported by the unit that holds them
SYNTH_UNITS := \
	aligner:u_onu_phy.u_aligner \
	frame_sync:u_onu_phy.u_frame_sync \
	psbd_decoder:u_onu_phy.u_psbd_decoder \
	descrambler:u_onu_phy.u_descrambler \
	rs_control:u_onu_phy.u_rs_decoder \
	rs_delay_ram:u_onu_phy.u_rs_decoder.u_delay_ram \
	rs_syndrome:u_onu_phy.u_rs_decoder.u_syndrome_keq.u_syndrome \
	rs_keq:u_onu_phy.u_rs_decoder.u_syndrome_keq.u_keq \
	rs_correct:u_onu_phy.u_rs_decoder.u_correct \
	delivery:u_onu_phy.u_ds_delivery \
	stats:u_onu_phy.u_ds_stats \
	grant_sched:u_onu_phy.u_us_grant_sched \
	grant_check:u_onu_phy.u_us_grant_sched.u_check \
	frame_table:u_onu_phy.u_us_grant_sched.u_frame_table \
	responses:u_onu_phy.u_us_grant_sched.u_responses \
	burst_builder:u_onu_phy.u_us_burst_builder \
	payload:u_onu_phy.u_us_burst_builder.u_payload \
	burst_gen:u_onu_phy.u_us_burst_builder.u_gen \
	tx_output:u_onu_phy.u_us_burst_builder.u_output \
	rs_encoder:u_onu_phy.u_us_burst_builder.u_gen.u_encoder \
	tod:u_onu_phy.u_tod \
	regs_apb:u_onu_phy.u_regs.u_apb \
	regs_line:u_onu_phy.u_regs.u_line \
	regs_port:u_onu_phy.u_regs.u_line.u_port \
	regs_irq:u_onu_phy.u_regs.u_line.u_irq \
	regs_profiles:u_onu_phy.u_regs.u_line.u_profiles

# in hbl_onu the PHY sits one level down, beside the framing sublayer
SYNTH_ONU_UNITS := \
	$(subst :u_onu_phy.,:u_onu.u_onu_phy.,$(SYNTH_UNITS)) \
	xgtc_parse:u_onu.u_xgtc.u_ds_parse \
	ploam_rx:u_onu.u_xgtc.u_ploam_rx \
	ploam_rx_low:u_onu.u_xgtc.u_ploam_rx.u_low_units \
	ploam_rx_high:u_onu.u_xgtc.u_ploam_rx.u_high_units \
	xgem_rx:u_onu.u_xgtc.u_xgem_rx \
	xgem_delineate:u_onu.u_xgtc.u_xgem_rx.u_delineate \
	xgem_decrypt:u_onu.u_xgtc.u_xgem_decrypt \
	aes128:u_onu.u_xgtc.u_xgem_decrypt.u_aes \
	xgtc_regs_apb:u_onu.u_xgtc.u_regs.u_apb \
	xgtc_regs_port:u_onu.u_xgtc.u_regs.u_line.u_port \
	xgtc_regs_irq:u_onu.u_xgtc.u_regs.u_line.u_irq \
	xgtc_regs_line:u_onu.u_xgtc.u_regs.u_line \
	xgtc_tables:u_onu.u_xgtc.u_regs.u_line.u_tables \
	xgtc_keys:u_onu.u_xgtc.u_regs.u_line.u_keys \
	xgtc_counters:u_onu.u_xgtc.u_regs.u_line.u_counters \
	bwmap:u_onu.u_xgtc.u_bwmap \
	bwmap_queue:u_onu.u_xgtc.u_bwmap.u_queue \
	bwmap_grant:u_onu.u_xgtc.u_bwmap.u_grant \
	us_framer:u_onu.u_xgtc.u_us_framer \
	xgem_tx:u_onu.u_xgtc.u_us_framer.u_xgem_tx \
	ploam_tx:u_onu.u_xgtc.u_us_framer.u_ploam_tx \
	xgtc_top:u_onu.u_xgtc

# the build wrapper takes the build's index in hbl_pkg::build_cfg(), which
# the includer gives as $(call build_index,BUILD)
SYNTH_WRAPPER ?= syn/hbl_onu_phy_build.sv
SYNTH_TOP ?= hbl_onu_phy_build
SYNTH_ONU_RTL_LIST ?= rtl/hbl_onu.f
SYNTH_ONU_WRAPPER ?= syn/hbl_onu_build.sv
SYNTH_ONU_TOP ?= hbl_onu_build

# a build named onu_BUILD is the subsystem, any other the PHY
synth_pick = $(if $(filter onu_%,$(1)),$(2),$(3))

# $(call synth_command,BUILD[,OUT FOLDER[,MORE OPTIONS]])
synth_command = gatesyn tools/synth.tcl -top $(call synth_pick,$(1),$(SYNTH_ONU_TOP),$(SYNTH_TOP)) \
	-parameter BUILD=$(call build_index,$(patsubst onu_%,%,$(1))) \
	$(addprefix -sdc ,$(SYNTH_SDC)) $(3) \
	-out $(or $(2),$(SYNTH_OUT)/$(1)) -threads $(SYNTH_THREADS) $(addprefix -lib ,$(SYNTH_LIBS)) \
	$(addprefix -dont_use ,$(SYNTH_DONT_USE)) -reset rst_line_n -reset presetn \
	-tie_high TIEHIx1_ASAP7_75t_R H -tie_low TIELOx1_ASAP7_75t_R L \
	$(addprefix -unit ,$(call synth_pick,$(1),$(SYNTH_ONU_UNITS),$(SYNTH_UNITS))) \
	-F $(call synth_pick,$(1),$(SYNTH_ONU_RTL_LIST),$(SYNTH_RTL_LIST)) \
	$(call synth_pick,$(1),$(SYNTH_ONU_WRAPPER),$(SYNTH_WRAPPER))

SYNTH_RESULTS := $(foreach b,$(SYNTH_BUILDS) $(SYNTH_ONU_BUILDS),$(SYNTH_OUT)/$(b).result)

.PHONY: synth
.NOTPARALLEL: synth

synth: $(SYNTH_RESULTS)
	$(call summary,$^)

# one record a build: the verdict, the figures and the worst path of each unit;
# a constraint that does not apply fails the build, since its paths go untimed
$(SYNTH_OUT)/%.result: FORCE
	@mkdir -p $(SYNTH_OUT)/$*
	@rm -f $(SYNTH_OUT)/$*/summary.txt
	@if $(call synth_command,$*) > $(SYNTH_OUT)/$*.log 2>&1; then verdict=PASS; \
	else verdict=FAIL; fi; \
	if grep -q '\[SDC-' $(SYNTH_OUT)/$*.log; then verdict=FAIL; fi; \
	{ echo "$$verdict synth $* (see $(SYNTH_OUT)/$*)"; \
	  grep -h 'FLOW-04[0-2]\|\[SDC-' $(SYNTH_OUT)/$*.log | sed 's/^/  /'; \
	  if [ -f $(SYNTH_OUT)/$*/summary.txt ]; then sed 's/^/  /' $(SYNTH_OUT)/$*/summary.txt; \
	  else tail -n 5 $(SYNTH_OUT)/$*.log | sed 's/^/  /'; fi; } > $@

FORCE:

.DEFAULT_GOAL := $(synth_default_goal)
