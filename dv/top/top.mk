# make -f dv/top/top.mk BUILD=xgspon_w64 TEST=regs_random SEED=1 SIM=verilator
# PLUSARGS goes to the test, TRACE=1 adds FST tracing (+trace=FILE).
# VERILATOR_EXTRA adds build options and COVERAGE_FILE names the coverage data
# of the run. Both are empty for normal runs.

TOP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO := $(abspath $(TOP_DIR)/../..)

-include $(REPO)/tools/tools.mk

BUILD ?= xgspon_w64
TEST ?= regs_random
SEED ?= 1
SIM ?= verilator
PLUSARGS ?=
TRACE ?= 0
BUILD_JOBS ?= 2
TOP_BUILD_ROOT ?= $(abspath $(REPO)/../build/top)
# a build named onu_BUILD wraps the subsystem top hbl_onu instead of the PHY
ONU_TB := $(filter onu_%,$(BUILD))
CFG_BUILD := $(patsubst onu_%,%,$(BUILD))
TB_MODULE := $(if $(ONU_TB),tb_onu,tb_top)
TB_DIR := $(if $(ONU_TB),$(REPO)/dv/onu,$(TOP_DIR))
TOP_FILES ?= $(TB_DIR)/files.f

# shipped builds and the parameter-range configurations, with their index in
# hbl_pkg::build_cfg() and the fields of their configuration struct: mode
# (1 for XGS-PON), width, grants, delay frames, profiles, PSync distance
BUILD_INDEX := xgpon_w32:0 xgpon_w64:1 xgspon_w32:2 xgspon_w64:3 range_min:4 range_max:5
BUILD_CFG_xgpon_w32 := 0 32 32 4 4 4
BUILD_CFG_xgpon_w64 := 0 64 32 4 4 4
BUILD_CFG_xgspon_w32 := 1 32 32 4 4 4
BUILD_CFG_xgspon_w64 := 1 64 32 4 4 4
BUILD_CFG_range_min := 0 32 4 0 2 0
BUILD_CFG_range_max := 1 64 64 4 8 4
BUILDS := $(foreach pair,$(BUILD_INDEX),$(word 1,$(subst :, ,$(pair))))
ifeq ($(filter $(CFG_BUILD),$(BUILDS)),)
$(error BUILD must be one of: $(BUILDS), or one of them after onu_)
endif
BUILD_NUMBER := $(patsubst $(CFG_BUILD):%,%,$(filter $(CFG_BUILD):%,$(BUILD_INDEX)))

HBL_XGS := $(word 1,$(BUILD_CFG_$(CFG_BUILD)))
HBL_W := $(word 2,$(BUILD_CFG_$(CFG_BUILD)))
HBL_CFG_DEFINES := -DHBL_MAX_GRANTS=$(word 3,$(BUILD_CFG_$(CFG_BUILD))) \
	-DHBL_MAX_EQD_FRAMES=$(word 4,$(BUILD_CFG_$(CFG_BUILD))) -DHBL_PROFILES=$(word 5,$(BUILD_CFG_$(CFG_BUILD))) \
	-DHBL_MAX_PSYNC_DIST=$(word 6,$(BUILD_CFG_$(CFG_BUILD)))

# the command that verilates and builds a C++ harness, per simulator; others
# come from the tool include
VERILATE_verilator ?= verilator
VERILATE := $(VERILATE_$(SIM))

OBJ_DIR := $(TOP_BUILD_ROOT)/$(BUILD)_$(SIM)
BIN := $(OBJ_DIR)/Vtb_top
FILE_LIST := $(OBJ_DIR)/files.f
LOG_TAG := $(shell printf '%s' '$(strip $(PLUSARGS))' | tr -c 'A-Za-z0-9' '_')
LOG := $(OBJ_DIR)/$(TEST)_$(SEED)$(if $(LOG_TAG),_$(LOG_TAG)).log

SV_SRCS := $(shell grep -v '^\s*//' $(TOP_FILES) | grep -v '$(TB_MODULE)[_.]') $(TB_DIR:$(REPO)/%=%)/$(TB_MODULE).sv
SV_PATHS := $(foreach f,$(SV_SRCS),$(if $(filter /%,$(f)),$(f),$(REPO)/$(f)))

# model sources that carry no main() of their own
MODEL_SRCS := $(shell grep -L 'int main' $(wildcard $(REPO)/dv/model/*.cpp) /dev/null 2>/dev/null | grep -v '^/dev/null')
# the subsystem harness also runs the PHY's time-of-day tests, which need no
# port of the PHY that hbl_onu hides, and its lock tests, which check what
# they can through the registers there
CPP_SRCS := $(if $(ONU_TB),$(wildcard $(TB_DIR)/*.cpp) $(addprefix $(TOP_DIR)/,harness.cpp cover_points.cpp test_tod.cpp test_ds_lock.cpp),\
  $(wildcard $(TOP_DIR)/*.cpp)) $(MODEL_SRCS)
CPP_HDRS := $(wildcard $(TB_DIR)/*.h $(TOP_DIR)/*.h $(REPO)/dv/model/*.h $(REPO)/sw/*.h)

# The parameter-range builds run a few short tests each, so they are compiled
# at -O1, which saves more compile time than their runs lose.
CXX_OPT_range_min := -O1
CXX_OPT_range_max := -O1
CXX_OPT ?= $(or $(CXX_OPT_$(CFG_BUILD)),-O2)

# The harness's own sources (tests, environments, cover points) are compiled
# at HARNESS_OPT, and the generated model at CXX_OPT. The own sources took
# under 5 % of the runs profiled but nearly half of a build. At -O1 the runs
# took as long as at -O2, and at -O0 up to 45 % longer.
HARNESS_OPT ?= -O1
MODEL_OPT ?= -O2

# The Verilator runtime is compiled at RUNTIME_OPT. Every assertion asks it
# for its control state twice a cycle, and at -O3 a PHY run took 4.5 % less
# time than at -O2. Its flags are the same in every build, so the compiler
# cache builds it once.
RUNTIME_OPT ?= -O3

# Only harness.cpp names the simulator, so the other sources are compiled
# here, once for both runners: the model sources once for every build, at
# MODEL_OPT, and the harness's own sources once per build. The commands name
# the sources relative to the repository, so that the compiler cache matches
# them in the copies of the mutant runs and in the coverage builds.
SHARED_SRCS := $(patsubst $(REPO)/%,%,$(filter-out %/harness.cpp,$(CPP_SRCS)))
MODEL_OBJ_DIR := $(TOP_BUILD_ROOT)/model_cxx
OWN_OBJ_DIR := $(TOP_BUILD_ROOT)/$(BUILD)_cxx
MODEL_OBJS := $(addprefix $(MODEL_OBJ_DIR)/,$(addsuffix .o,$(basename $(notdir $(MODEL_SRCS)))))
OWN_OBJS := $(addprefix $(OWN_OBJ_DIR)/,$(addsuffix .o,$(basename $(notdir $(filter-out dv/model/%,$(SHARED_SRCS))))))
SHARED_OBJS := $(MODEL_OBJS) $(OWN_OBJS)

CXX_FLAGS := -std=c++17 -DHBL_W=$(HBL_W) -DHBL_XGS=$(HBL_XGS) -I$(TOP_DIR) -I$(REPO)/dv/model -I$(REPO)/sw
CXX_FLAGS += $(HBL_CFG_DEFINES)
CXX_FLAGS += $(if $(ONU_TB),-DHBL_ONU -I$(TB_DIR))
ifeq ($(TRACE),1)
CXX_FLAGS += -DHBL_TRACE
endif
MODEL_CXX_FLAGS := $(MODEL_OPT) -std=c++17 -Idv/model
OWN_CXX_FLAGS := $(HARNESS_OPT) $(subst $(REPO)/,,$(CXX_FLAGS))

VERILATE_FLAGS := --cc --exe --build --assert --x-initial unique --x-assign unique \
	--top-module $(TB_MODULE) -GBUILD=$(BUILD_NUMBER) -Wno-fatal -Mdir $(OBJ_DIR) -o Vtb_top
# the harness drives either top through the same class
VERILATE_FLAGS += $(if $(ONU_TB),--prefix Vtb_top)

# Verilator's default statement limit leaves the loops of the RS decoder
# rolled, with a computed index into wide vectors on every step, so the limits
# are raised. The code that runs once (constructors, initial blocks) is built
# unoptimized to shorten the build.
ifeq ($(SIM),verilator)
VERILATE_FLAGS += --unroll-count 256 --unroll-stmts 1000000 \
	-MAKEFLAGS OPT_FAST=$(CXX_OPT) -MAKEFLAGS OPT_GLOBAL=$(RUNTIME_OPT) -MAKEFLAGS OPT_SLOW=-O0
endif
ifeq ($(TRACE),1)
VERILATE_FLAGS += --trace-fst
endif
ifneq ($(VERILATOR_EXTRA),)
VERILATE_FLAGS += $(VERILATOR_EXTRA)
endif

RUN_ARGS := +test=$(TEST) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(PLUSARGS)
ifneq ($(COVERAGE_FILE),)
RUN_ARGS += +verilator+coverage+file+$(COVERAGE_FILE)
endif

.PHONY: run build shared-objects clean

run: $(BIN)
	@cd $(OBJ_DIR) && ./Vtb_top $(RUN_ARGS) > $(LOG) 2>&1; status=$$?; \
	  grep -m 5 -E 'Assertion failed|^error' $(LOG); \
	  grep -E '^(PASS|FAIL) ' $(LOG); echo "log: $(LOG)"; \
	  grep -q '^PASS $(TEST)\b' $(LOG) && [ $$status -eq 0 ]

build: $(BIN)

$(FILE_LIST): $(TOP_FILES) $(TOP_DIR)/top.mk
	@mkdir -p $(OBJ_DIR)
	@printf '%s\n' $(SV_SRCS) > $@

# a change of the build options, such as coverage, rebuilds the harness too,
# and the number of build jobs, which changes no output, is left out
FLAGS_FILE := $(OBJ_DIR)/build_flags
TOOL_CXX_FLAGS := $(if $(filter verilator,$(SIM)),,$(HARNESS_OPT)) $(CXX_FLAGS)
FLAGS_TEXT := $(VERILATE) $(VERILATE_FLAGS) $(TOOL_CXX_FLAGS) $(SHARED_OBJS)
record_flags = $(shell mkdir -p $(dir $(1)); [ "$$(cat $(1) 2>/dev/null)" = '$(2)' ] || echo '$(2)' > $(1))
$(call record_flags,$(FLAGS_FILE),$(FLAGS_TEXT))
$(call record_flags,$(MODEL_OBJ_DIR)/cxx_flags,$(CXX) $(MODEL_CXX_FLAGS))
$(call record_flags,$(OWN_OBJ_DIR)/cxx_flags,$(CXX) $(OWN_CXX_FLAGS))

# The link takes the shared objects as libraries, which the generated
# makefile does not check, so the program is removed to have it linked again.
$(BIN): $(FILE_LIST) $(FLAGS_FILE) $(SV_PATHS) $(CPP_SRCS) $(CPP_HDRS)
	@if [ -z "$(VERILATE)" ]; then echo "no harness build command for SIM=$(SIM)"; exit 1; fi
	@$(MAKE) --no-print-directory -f $(TOP_DIR)/top.mk -j$(BUILD_JOBS) shared-objects
	# parallel runs of one build share its folder, so builds take turns
	cd $(REPO) && flock $(OBJ_DIR)/.build.lock sh -c 'rm -f $(BIN) && \
	  $(VERILATE) $(VERILATE_FLAGS) --build-jobs $(BUILD_JOBS) -CFLAGS "$(TOOL_CXX_FLAGS)" \
	  -f $(FILE_LIST) $(filter %/harness.cpp,$(CPP_SRCS)) $(SHARED_OBJS)' \
	  > $(OBJ_DIR)/build.log 2>&1 || { tail -n 40 $(OBJ_DIR)/build.log; exit 1; }

# Builds that run at the same time may compile the same object, so each is
# written under a name of its own and then renamed.
shared-objects: $(SHARED_OBJS)

$(MODEL_OBJS): $(MODEL_OBJ_DIR)/%.o: $(REPO)/dv/model/%.cpp $(MODEL_OBJ_DIR)/cxx_flags $(CPP_HDRS)
	cd $(REPO) && $(OBJCACHE) $(CXX) $(MODEL_CXX_FLAGS) -c dv/model/$*.cpp -o $@.$$$$ && mv -f $@.$$$$ $@

define own_object
$(OWN_OBJ_DIR)/$(basename $(notdir $(1))).o: $(REPO)/$(1) $(OWN_OBJ_DIR)/cxx_flags $(CPP_HDRS)
	cd $(REPO) && $(OBJCACHE) $(CXX) $(OWN_CXX_FLAGS) -c $(1) -o $$@.$$$$$$$$ && mv -f $$@.$$$$$$$$ $$@
endef
$(foreach source,$(filter-out dv/model/%,$(SHARED_SRCS)),$(eval $(call own_object,$(source))))

clean:
	rm -rf $(OBJ_DIR) $(OWN_OBJ_DIR)
