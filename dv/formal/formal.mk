# proofs of the frame synchronizer, the grant scheduler and the framing
# sublayer, and the same properties in the simulator

SBY ?= sby
FORMAL_OUT := $(OUT)/formal
FORMAL_SYNC_TASKS := w32 w64 single_w32 single_w64 mode_w32
FORMAL_SVA_RUNS := w64:BUILD=3 single_w32:BUILD=2,SINGLE_PSYNC=1
FORMAL_GRANT_TASKS := ring order entry wait time ring_eqd order_eqd entry_eqd wait_eqd time_eqd
# the simulator runs of the grant properties, the second with one delay frame
FORMAL_GRANT_SVA_RUNS := sva: sva_eqd:EQD_FRAMES=1
FORMAL_GRANT_SVA_RESULTS := $(foreach run,$(FORMAL_GRANT_SVA_RUNS),\
  $(FORMAL_OUT)/grant_$(word 1,$(subst :, ,$(run))).result)

# the framing sublayer: XGEM delineation
FORMAL_DELINEATE_TASKS := w32 w64 xgspon_w32 xgpon_w64
FORMAL_DELINEATE_SVA_RUNS := sva_w32:BUILD=4 sva_w64:BUILD=3
FORMAL_DELINEATE_SVA_RESULTS := $(foreach run,$(FORMAL_DELINEATE_SVA_RUNS),\
  $(FORMAL_OUT)/delineate_$(word 1,$(subst :, ,$(run))).result)

# the framing sublayer: XGEM decryption
FORMAL_DECRYPT_TASKS := w32 w64
FORMAL_DECRYPT_SVA_RUNS := sva_w32:BUILD=4 sva_w64:BUILD=3
FORMAL_DECRYPT_SVA_RESULTS := $(foreach run,$(FORMAL_DECRYPT_SVA_RUNS),\
  $(FORMAL_OUT)/decrypt_$(word 1,$(subst :, ,$(run))).result)

# the allocation lists and packet lengths of the upstream framer
FORMAL_PACKET_TASKS := bmc shape port packer build out produced
FORMAL_UPSTREAM_PROOFS := lists $(addprefix packet_,$(FORMAL_PACKET_TASKS))
FORMAL_UPSTREAM_SVA_RUNS := lists_sva_w32:BUILD=4 packet_sva_w32:BUILD=4 packet_sva_w64:BUILD=3
FORMAL_UPSTREAM_SVA_RESULTS := $(foreach run,$(FORMAL_UPSTREAM_SVA_RUNS),\
  $(FORMAL_OUT)/upstream_$(word 1,$(subst :, ,$(run))).result)

# The decryption proofs take longest, each with its base case and induction
# running at once, so they come first and make starts them first.
FORMAL_RESULTS := $(addprefix $(FORMAL_OUT)/decrypt_,$(addsuffix .result,$(FORMAL_DECRYPT_TASKS))) \
	$(addprefix $(FORMAL_OUT)/sync_,$(addsuffix .result,$(FORMAL_SYNC_TASKS))) \
	$(foreach run,$(FORMAL_SVA_RUNS),$(FORMAL_OUT)/sva_$(word 1,$(subst :, ,$(run))).result) \
	$(addprefix $(FORMAL_OUT)/grant_,$(addsuffix .result,$(FORMAL_GRANT_TASKS))) \
	$(FORMAL_GRANT_SVA_RESULTS) \
	$(addprefix $(FORMAL_OUT)/delineate_,$(addsuffix .result,$(FORMAL_DELINEATE_TASKS))) \
	$(FORMAL_DELINEATE_SVA_RESULTS) \
	$(FORMAL_DECRYPT_SVA_RESULTS) \
	$(addprefix $(FORMAL_OUT)/upstream_,$(addsuffix .result,$(FORMAL_UPSTREAM_PROOFS))) \
	$(FORMAL_UPSTREAM_SVA_RESULTS)

formal_comma := ,
sva_parameters = $(addprefix -G,$(subst $(formal_comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_SVA_RUNS)))))
delineate_sva_parameters = $(addprefix -G,$(subst $(formal_comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_DELINEATE_SVA_RUNS)))))
decrypt_sva_parameters = $(addprefix -G,$(subst $(formal_comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_DECRYPT_SVA_RUNS)))))
upstream_sva_parameters = $(addprefix -G,$(subst $(formal_comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_UPSTREAM_SVA_RUNS)))))
grant_sva_parameters = $(addprefix -G,$(subst $(formal_comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(FORMAL_GRANT_SVA_RUNS)))))

.PHONY: formal

formal: $(FORMAL_RESULTS)
	$(call summary,$^)

# sby exits 0 only on a proof, and the status file must say so too, so an
# undecided, unknown or timed-out task fails
$(FORMAL_OUT)/sync_%.result: FORCE
	$(call record,formal sync $*,$(SBY) -f -d $(FORMAL_OUT)/sync_$* dv/formal/sync.sby $* \
	  && grep -q '^PASS' $(FORMAL_OUT)/sync_$*/status)

$(FORMAL_OUT)/sva_%.result: FORCE
	$(call record,formal sva $*,$(SIM_RUN) $(FORMAL_OUT)/sva_$* 1 tb_fv_frame_sync \
	  -f dv/formal/files.f $(call sva_parameters,$*))

$(FORMAL_OUT)/grant_%.result: FORCE
	$(call record,formal grant $*,$(SBY) -f -d $(FORMAL_OUT)/grant_$* dv/formal/grant_sched.sby $* \
	  && grep -q '^PASS' $(FORMAL_OUT)/grant_$*/status)

$(FORMAL_GRANT_SVA_RESULTS): $(FORMAL_OUT)/grant_%.result: FORCE
	$(call record,formal grant $(subst _, ,$*),$(SIM_RUN) $(FORMAL_OUT)/grant_$* 1 \
	  tb_fv_grant_sched -f dv/formal/files_grant_sched.f $(call grant_sva_parameters,$*))

$(FORMAL_OUT)/delineate_%.result: FORCE
	$(call record,formal delineate $*,$(SBY) -f -d $(FORMAL_OUT)/delineate_$* dv/formal/xgtc_delineate.sby $* \
	  && grep -q '^PASS' $(FORMAL_OUT)/delineate_$*/status)

$(FORMAL_DELINEATE_SVA_RESULTS): $(FORMAL_OUT)/delineate_%.result: FORCE
	$(call record,formal delineate $(subst _, ,$*),$(SIM_RUN) $(FORMAL_OUT)/delineate_$* 1 \
	  tb_fv_xgtc_delineate -f dv/formal/files_xgtc_delineate.f $(call delineate_sva_parameters,$*))

$(FORMAL_OUT)/decrypt_%.result: FORCE
	$(call record,formal decrypt $*,$(SBY) -f -d $(FORMAL_OUT)/decrypt_$* dv/formal/xgem_decrypt.sby $* \
	  && grep -q '^PASS' $(FORMAL_OUT)/decrypt_$*/status)

$(FORMAL_DECRYPT_SVA_RESULTS): $(FORMAL_OUT)/decrypt_%.result: FORCE
	$(call record,formal decrypt $(subst _, ,$*),$(SIM_RUN) $(FORMAL_OUT)/decrypt_$* 1 \
	  tb_fv_xgem_decrypt -f dv/formal/files_xgem_decrypt.f $(call decrypt_sva_parameters,$*))

# a packet task is named after the proof, lists has no tasks
$(FORMAL_OUT)/upstream_%.result: FORCE
	$(call record,formal upstream $(subst _, ,$*),$(SBY) -f -d $(FORMAL_OUT)/upstream_$* \
	  dv/formal/xgtc_$(word 1,$(subst _, ,$*)).sby $(word 2,$(subst _, ,$*)) \
	  && grep -q '^PASS' $(FORMAL_OUT)/upstream_$*/status)

# the testbench is named by the first word of the run
$(FORMAL_UPSTREAM_SVA_RESULTS): $(FORMAL_OUT)/upstream_%.result: FORCE
	$(call record,formal upstream $(subst _, ,$*),$(SIM_RUN) $(FORMAL_OUT)/upstream_$* 1 \
	  tb_fv_xgtc_$(word 1,$(subst _, ,$*)) -f dv/formal/files_xgtc_$(word 1,$(subst _, ,$*)).f \
	  $(call upstream_sva_parameters,$*))
