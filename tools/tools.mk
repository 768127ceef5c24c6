# Recipes that name the team's synthesis and simulation tools

ELAB_TOPS ?= $(LINT_TOPS)
ELAB_DIR := build/elab
CLEAN_DIRS += $(ELAB_DIR)

# The register file macro stays a black box. Its simulation model only declares the pins.
MACRO_MODELS := rtl/sim/fakeregfile_128x64.sv
MACROS := fakeregfile_128x64
GATESYN_LINT := gatesyn lint --rules chip --no-latches --portable \
  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACROS))

.PHONY: elab test-poppy tool-versions tools-present

# TOOLS ON PATH
tools-present:
	@for tool in gatesyn poppy; do \
	  command -v $$tool > /dev/null || { echo "tools: $$tool is not on PATH"; exit 1; }; \
	done

# ELABORATION CHECK
elab: $(addprefix elab-,$(ELAB_TOPS))
	@test -n "$(strip $(ELAB_TOPS))" || { echo "elab: no top module found"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net in $(ELAB_TOPS)"

elab-%: FORCE
	@mkdir -p $(ELAB_DIR)
	@echo "elab $*"
	@$(GATESYN_LINT) --top $* -F $(RTL_LIST) > $(ELAB_DIR)/$*.log 2>&1 || { cat $(ELAB_DIR)/$*.log; exit 1; }

# UNIT TESTBENCHES IN POPPY
# The same testbenches and seeds as the Verilator runs. Poppy draws its own random numbers.
POPPY_GROUPS := secded ram fifo arb

TESTS += test-poppy

test-poppy: $(addprefix poppy-,$(POPPY_GROUPS))

poppy-%: FORCE
	poppy sim $(COMMON_$(shell echo $* | tr a-z A-Z)_SRCS) --top tb_common_$* --seed 1

# TOP-LEVEL TESTS IN POPPY
# poppy verilate takes the Verilator options of test-top and links the same C++
# harness, so a top-level test runs unchanged in either simulator.
TOP_POPPY_DIR := build/top/poppy
TOP_POPPY_TESTS := snoop_miss read_flow

TESTS += test-top-poppy

$(TOP_POPPY_DIR)/Vrpf_top: $(TOP_DV)/waivers.vlt $(TOP_RTL_SOURCES) $(TOP_CPP) $(TOP_DV)/dut_vl.cpp $(TOP_HDR)
	@mkdir -p $(TOP_POPPY_DIR)
	poppy verilate $(TOP_VFLAGS) --exe --top-module rpf_top --Mdir $(TOP_POPPY_DIR)/obj -o ../Vrpf_top \
	  -CFLAGS "$(TOP_CXXFLAGS) -DTB_RTL -I$(CURDIR)/$(TOP_DV)" $(TOP_DV)/waivers.vlt $(TOP_RTL_FILES) \
	  $(abspath $(TOP_CPP) $(TOP_DV)/dut_vl.cpp) > $(TOP_POPPY_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TOP_POPPY_DIR)/build.log; exit 1; }

.PHONY: test-top-poppy
test-top-poppy: $(TOP_POPPY_DIR)/Vrpf_top
	@sh $(TOP_DV)/run_suite.sh $(TOP_POPPY_DIR)/Vrpf_top $(TOP_POPPY_DIR)/logs "$(foreach test,$(TOP_POPPY_TESTS),$(test):1)"

# FORMAL TWINS IN POPPY
# The concurrent twins of the proof properties under a random driver per set, seed 1. The run
# counts only when the driver reaches its closing PASS line.
FORMAL_SIM_DIR := build/formal/sim

formal-sim-%: FORCE
	@mkdir -p $(FORMAL_SIM_DIR)
	@echo "formal-sim $*"
	@poppy sim $(FORMAL_SIM_$*_SRCS) --top tb_formal_$* --seed 1 > $(FORMAL_SIM_DIR)/$*.log 2>&1 \
	  && grep -q '^PASS tb_formal_$*' $(FORMAL_SIM_DIR)/$*.log \
	  || { tail -n 20 $(FORMAL_SIM_DIR)/$*.log; echo "formal-sim $*: failed"; exit 1; }

# VERSIONS
tool-versions:
	@gatesyn --version
	@laypnr -version
	@poppy --version
	@eqcheck --version
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
