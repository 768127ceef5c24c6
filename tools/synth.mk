# Synthesis with gatesyn at the slow corner of ASAP7, outside CI

SYNTH_DIR := build/synth
CLEAN_DIRS += $(SYNTH_DIR)

# LIBRARIES
# Slow corner (SS, 0.63 V, 100 C) of the RVT cells, as the flow's WC corner, and the macros last.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)
SYNTH_RESET := i_rst_n

SYNTH_TOP := rpf_top
SYNTH_TOP_SDC := syn/rpf_top.sdc
SYNTH_UNIT_SDC := syn/rpf_unit.sdc
SYNTH_UNITS ?= rpf_fabric_port rpf_line_buffer rpf_dir_slice rpf_req_tracker rpf_snoop_engine \
  rpf_recall_engine rpf_slice_xbar rpf_regs rpf_ras rpf_fence_engine rpf_atomic_unit

# A run with a raised memory limit is exploration and keeps its own folder.
SYNTH_MEMORY_MAX_BITS ?=
SYNTH_UNIT_OUT = $(SYNTH_DIR)/units/$(UNIT)$(if $(SYNTH_MEMORY_MAX_BITS),-mem$(SYNTH_MEMORY_MAX_BITS))
SYNTH_TOP_OUT = $(SYNTH_DIR)/$(SYNTH_TOP)$(if $(SYNTH_MEMORY_MAX_BITS),-mem$(SYNTH_MEMORY_MAX_BITS))

export SYNTH_CELL_LIBS SYNTH_MACRO_LIBS SYNTH_DONT_USE SYNTH_THREADS SYNTH_RESET SYNTH_MEMORY_MAX_BITS

# UNIT SOURCES
# The shared packages and pieces of the synthesis list, then the unit's own folder: its file list
# where it has one, else its packages ahead of its modules. The top folder reads every unit.
SYNTH_SHARED := $(filter rtl/pkg/% rtl/common/%,$(RTL_FILES))
synth_list = $(addprefix $(dir $(1)),$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(1)))
synth_folder = $(if $(wildcard $(1)/*.f),$(foreach list,$(wildcard $(1)/*.f),$(call synth_list,$(list))), \
  $(filter %_pkg.sv,$(wildcard $(1)/*.sv)) $(filter-out %_pkg.sv,$(wildcard $(1)/*.sv)))
SYNTH_UNIT_FOLDERS := $(filter-out rtl/pkg rtl/common rtl/sim rtl/top,$(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.sv)))))
synth_unit_folder = $(patsubst %/,%,$(dir $(firstword $(wildcard rtl/*/$(1).sv))))
synth_unit_files = $(SYNTH_SHARED) $(if $(filter rtl/top,$(call synth_unit_folder,$(1))), \
  $(foreach folder,$(SYNTH_UNIT_FOLDERS),$(call synth_folder,$(folder)))) \
  $(call synth_folder,$(call synth_unit_folder,$(1)))

# RUN AND SUMMARY
# One run: top, SDC, output folder, sources. The summary fails on a missing report or figure.
define synth_run
	@rm -rf $(3) && mkdir -p $(3)
	@echo "synth $(1) with $(2) into $(3)"
	@gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) > $(3)/synth.log 2>&1 \
	  || { tail -n 30 $(3)/synth.log; echo "synth: synthesis of $(1) failed, log in $(3)/synth.log"; exit 1; }
	@python3 tools/synth_summary.py $(1) $(3) | tee $(3)/summary.txt; exit $${PIPESTATUS[0]}
endef

.PHONY: synth synth-unit synth-units

synth: tools-present
	$(call synth_run,$(SYNTH_TOP),$(SYNTH_TOP_SDC),$(SYNTH_TOP_OUT),$(RTL_FILES))

synth-unit: tools-present
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit, as in UNIT=rpf_dir_slice"; exit 1; }
	@test -n "$(call synth_unit_folder,$(UNIT))" || { echo "synth-unit: no rtl/*/$(UNIT).sv"; exit 1; }
	$(call synth_run,$(UNIT),$(SYNTH_UNIT_SDC),$(SYNTH_UNIT_OUT),$(call synth_unit_files,$(UNIT)))

# Every unit in its own make, so one failure does not hide the others
synth-units:
	@failed=""; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed"; exit 1; fi

# GATE LEVEL
# The netlist of the last top run from X through reset, with the same models and bench as the
# reset step of the layout runs.
SYNTH_GATES = $(SYNTH_TOP_OUT)/gates
SYNTH_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v

.PHONY: synth-gates

synth-gates:
	@test -f $(SYNTH_TOP_OUT)/$(SYNTH_TOP).v || { echo "synth-gates: no netlist in $(SYNTH_TOP_OUT), run make synth first"; exit 1; }
	@rm -rf $(SYNTH_GATES) && mkdir -p $(SYNTH_GATES)
	@slang -q $(RTL_FILES) $(MACRO_MODELS) --top $(SYNTH_TOP) --ast-json $(SYNTH_GATES)/ast.json \
	  --ast-json-detailed-types > $(SYNTH_GATES)/slang.log 2>&1 || { cat $(SYNTH_GATES)/slang.log; exit 1; }
	@python3 dv/gates/reset_bench.py $(SYNTH_TOP_OUT)/$(SYNTH_TOP).v $(SYNTH_GATES)/ast.json $(SYNTH_TOP) \
	  $(SYNTH_GATES)/tb_reset.sv
	@nice poppy sim -nospecify $(SYNTH_CELL_MODELS) $(MACRO_MODELS) $(SYNTH_TOP_OUT)/$(SYNTH_TOP).v \
	  $(SYNTH_GATES)/tb_reset.sv --top tb_reset_$(SYNTH_TOP) --seed 1 > $(SYNTH_GATES)/reset.log 2>&1 \
	  || { tail -n 30 $(SYNTH_GATES)/reset.log; echo "synth-gates: $(SYNTH_TOP) netlist does not leave reset with known outputs"; exit 1; }
	@grep -q "^every control output of $(SYNTH_TOP) known" $(SYNTH_GATES)/reset.log \
	  || { tail -n 30 $(SYNTH_GATES)/reset.log; echo "synth-gates: reset run ended without its verdict"; exit 1; }
	@tail -n 1 $(SYNTH_GATES)/reset.log

# TOP-LEVEL TESTS ON THE SYNTHESIZED NETLIST
# The netlist of the last make synth, with the kit's cell models and the register file's model,
# under the same C++ harness as test-top. The netlist carries none of the design's assertions, so
# only the harness checks. Outside CI.
TOP_GATES_DIR := build/top/gates
TOP_GATES_NETLIST = $(SYNTH_TOP_OUT)/$(SYNTH_TOP).v
TOP_GATES_TESTS ?= read_flow snoop_miss writeback_flow atomic_near_add atomic_fadd64_near atomic_float_halves fence_release
TOP_GATES_SEEDS ?= 1

$(TOP_GATES_DIR)/Vrpf_top: $(TOP_GATES_NETLIST) $(TOP_CPP) $(TOP_DV)/dut_vl.cpp $(TOP_HDR)
	@mkdir -p $(TOP_GATES_DIR)
	nice poppy verilate --cc --exe --build -j $(JOBS) --x-initial unique --x-assign unique \
	  --top-module rpf_top --Mdir $(TOP_GATES_DIR)/obj -o ../Vrpf_top \
	  -CFLAGS "$(TOP_CXXFLAGS) -DTB_RTL -I$(CURDIR)/$(TOP_DV)" $(SYNTH_CELL_MODELS) $(MACRO_MODELS) \
	  $(TOP_GATES_NETLIST) $(abspath $(TOP_CPP) $(TOP_DV)/dut_vl.cpp) > $(TOP_GATES_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(TOP_GATES_DIR)/build.log; exit 1; }

.PHONY: test-top-gates
test-top-gates: $(TOP_GATES_DIR)/Vrpf_top
	@sh $(TOP_DV)/run_suite.sh $(TOP_GATES_DIR)/Vrpf_top $(TOP_GATES_DIR)/logs \
	  "$(foreach test,$(TOP_GATES_TESTS),$(foreach seed,$(TOP_GATES_SEEDS),$(test):$(seed)))"
