# simulator
SIM_TAG := poppy
SIM_RUN := bash tools/sim.sh
# the same for a mutant's run, which also tells refused sources from a failed run
MUTANT_SIM_RUN := bash tools/sim_outcome.sh

# harness builds of dv/top/top.mk, by runner
VERILATE_poppy := poppy verilate

# synthesis elaboration check, as
# $(call elab_cmd,TOP,MACRO MODELS,MACROS,SOURCES,NAME=VALUE PARAMETERS)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(2)) $(addprefix --blackbox ,$(3)) $(addprefix -G,$(5)) $(4)

TOOL_VERSIONS := gatesyn laypnr poppy eqcheck
