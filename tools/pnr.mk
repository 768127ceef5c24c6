# Layout unit by unit: gatesyn, laypnr under OpenROAD-flow-scripts, eqcheck and a Poppy run of
# the netlist, outside CI

PNR_DIR := build/pnr
CLEAN_DIRS += $(PNR_DIR)
PNR_UNITS ?= rpf_regs rpf_ras rpf_fence_engine rpf_line_buffer rpf_fabric_port rpf_snoop_engine rpf_dir_slice \
  rpf_req_tracker rpf_recall_engine rpf_slice_xbar rpf_atomic_unit
PNR_CONFIG := syn/layout.mk
PNR_SDC := syn/layout.sdc
PNR_REPORT := syn/layout_report.tcl
PNR_THREADS ?= 3
PNR_OUT = $(PNR_DIR)/$(UNIT)
PNR_FLOW = $(abspath $(PNR_OUT)/flow)
comma := ,
space := $(subst ,, )

# One flow call. The stock flow's own synthesis is skipped by handing it the netlist. The flow's
# make must not inherit -j or -k from make pnr, because its stages are not safe to run in parallel.
pnr_flow = MAKEFLAGS= nice make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(PNR_FLOW) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) \
  PNR_UNIT=$(UNIT) PNR_NETLIST=$(abspath $(PNR_OUT)/synth/$(UNIT).v) PNR_SDC=$(abspath $(PNR_SDC))

PNR_JOBS ?= 2
PNR_REUSE ?= 1
PNR_MIN_FREE_GB ?= 8

.PHONY: pnr pnr-unit pnr-tools pnr-synth pnr-layout pnr-report pnr-equiv pnr-gates pnr-gates-test

# Every unit in its own make target, so one failure does not hide the others
pnr: pnr-tools
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) --output-sync=line $(addprefix pnr-unit-,$(PNR_UNITS)); units=$$?; \
	python3 tools/pnr_summary.py $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/summary.txt; \
	summary=$${PIPESTATUS[0]}; \
	[ $$units -eq 0 ] && [ $$summary -eq 0 ]

pnr-unit-%: FORCE
	@$(MAKE) --no-print-directory pnr-unit UNIT=$*

# STAMP
# Everything a unit's steps are built from, besides the recipes of this file. A unit whose stamp
# matches and whose steps all passed is not laid out again.
PNR_STAMP_FILES = $(call synth_unit_files,$(UNIT)) $(MACRO_MODELS) tools/synth.tcl $(SYNTH_UNIT_SDC) $(PNR_SDC) \
  $(PNR_REPORT) $(dir $(PNR_CONFIG))macro_place.tcl tools/pnr_check.py $(wildcard dv/gates/*.py) \
  $(PNR_TEST_$(UNIT)) $(if $(PNR_TEST_$(UNIT)),$(PNR_TEST_PACKAGES)) $(PNR_TEST_PACKAGES_$(UNIT)) \
  $(PNR_TEST_SOURCES_$(UNIT))

# Synthesis and layout come first. The checks of a finished layout all run, whatever each finds.
# A step that can take several GB waits until the machine has PNR_MIN_FREE_GB available.
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: name the unit, as in UNIT=rpf_regs"; exit 1; }
	@stamp=$$(python3 tools/pnr_stamp.py $(UNIT) $(PNR_CONFIG) $(FLOW_HOME)/Makefile $(PNR_STAMP_FILES)) \
	  || { echo "pnr $(UNIT): no stamp"; exit 1; }; \
	if [ "$(PNR_REUSE)" = 1 ] && [ -f $(PNR_OUT)/stamp.txt ] && [ "$$(cut -d' ' -f1 $(PNR_OUT)/stamp.txt)" = "$${stamp%% *}" ] \
	  && python3 tools/pnr_summary.py --passed $(PNR_DIR) $(UNIT) > /dev/null; then \
	  echo "pnr $(UNIT): reused, stamp of $$(cut -d' ' -f2 $(PNR_OUT)/stamp.txt)"; touch $(PNR_OUT)/reused; exit 0; \
	fi; \
	rm -rf $(PNR_OUT) && mkdir -p $(PNR_OUT) && echo "$$stamp" > $(PNR_OUT)/stamp.txt; \
	start=$$(date +%s); \
	record() { echo "$$1 $$2" >> $(PNR_OUT)/steps.txt; echo "$$(( $$(date +%s) - start ))" > $(PNR_OUT)/wall.txt; }; \
	memory() { until [ $$(awk '/^MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo) -ge $(PNR_MIN_FREE_GB) ]; do \
	  [ -n "$$waited" ] || echo "pnr $(UNIT): waiting for $(PNR_MIN_FREE_GB) GB of free memory"; waited=1; sleep 30; done; }; \
	step() { case $$1 in synth|layout|equiv) memory;; esac; \
	  if $(MAKE) --no-print-directory pnr-$$1 UNIT=$(UNIT); then record $$1 pass; else record $$1 fail; return 1; fi; }; \
	if step synth && step layout; then \
	  failed=0; for check in report equiv gates; do step $$check || failed=1; done; exit $$failed; \
	else \
	  for later in layout report equiv gates; do grep -q "^$$later " $(PNR_OUT)/steps.txt || record $$later not-run; done; \
	  exit 1; \
	fi

pnr-tools:
	@for tool in gatesyn laypnr eqcheck poppy slang; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is not on PATH"; exit 1; }; \
	done
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no OpenROAD-flow-scripts at FLOW_HOME ($(FLOW_HOME))"; exit 1; }

# SYNTHESIS
# The same script and libraries as make synth, with the inner stages and the reference kept.
pnr-synth:
	@echo "pnr $(UNIT): synthesis"
	@mkdir -p $(PNR_OUT)/synth
	@SYNTH_EQUIV=1 SYNTH_THREADS=$(PNR_THREADS) nice gatesyn tools/synth.tcl $(UNIT) $(SYNTH_UNIT_SDC) $(PNR_OUT)/synth \
	  $(call synth_unit_files,$(UNIT)) > $(PNR_OUT)/synth/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_OUT)/synth/synth.log; echo "pnr: synthesis of $(UNIT) failed"; exit 1; }
	@python3 tools/synth_summary.py $(UNIT) $(PNR_OUT)/synth > $(PNR_OUT)/synth/summary.txt \
	  || { cat $(PNR_OUT)/synth/summary.txt; exit 1; }

# LAYOUT
# Floorplan to the final netlist in one call. A stage that fails stops the flow with its log.
pnr-layout:
	@echo "pnr $(UNIT): layout"
	@$(pnr_flow) finish > $(PNR_OUT)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_OUT)/flow.log; echo "pnr: layout of $(UNIT) failed, log in $(PNR_OUT)/flow.log"; exit 1; }

# ROUTED TIMING, WIRING AND DRC
pnr-report:
	@echo "pnr $(UNIT): routed checks"
	@$(pnr_flow) run RUN_SCRIPT=$(abspath $(PNR_REPORT)) RUN_LOG_NAME_STEM=7_report > $(PNR_OUT)/report.log 2>&1 \
	  || { tail -n 30 $(PNR_OUT)/report.log; echo "pnr: routed checks of $(UNIT) could not run"; exit 1; }
	@python3 tools/pnr_check.py $(UNIT) $(PNR_OUT) | tee $(PNR_OUT)/check.txt; exit $${PIPESTATUS[0]}

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so the reference, the
# routed netlist and the synthesis stages are copied one folder below it. Where the reference's
# findings name an x, the job takes that x as a don't-care, as gatesyn ref asks, because no
# netlist can agree with every value of it.
PNR_EQUIV = $(PNR_OUT)/equiv
PNR_FINAL = $(PNR_FLOW)/results/asap7/$(UNIT)/base/6_final.v
PNR_EQUIV_LIBS = $(addprefix in/,$(patsubst %.gz,%,$(notdir $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))))
PNR_EQUIV_WALL ?= $(or $(PNR_EQUIV_WALL_$(UNIT)),1800)

pnr-equiv:
	@echo "pnr $(UNIT): equivalence of the routed netlist"
	@rm -rf $(PNR_EQUIV) && mkdir -p $(PNR_EQUIV)/in
	@cp $(PNR_OUT)/synth/ref.v $(PNR_OUT)/synth/ref.v.boxes $(PNR_FINAL) $(PNR_EQUIV)/in/
	@cp -r $(PNR_OUT)/synth/stages $(PNR_EQUIV)/in/stages
	@for lib in $(filter %.gz,$(SYNTH_CELL_LIBS)); do gunzip -c $$lib > $(PNR_EQUIV)/in/$$(basename $$lib .gz); done
	@for lib in $(filter-out %.gz,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)); do cp $$lib $(PNR_EQUIV)/in/; done
	@test -f $(PNR_OUT)/synth/ref.findings || { echo "pnr: no findings of the reference of $(UNIT)"; exit 1; }
	@golden_x=free; grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_OUT)/synth/ref.findings && golden_x=dont_care; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/6_final.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(PNR_EQUIV_LIBS),'$(lib)')))]"; \
	  echo "mode: replace"; \
	  echo "reset: {$(SYNTH_RESET): 0}"; \
	  echo "reset_cycles: 1"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(PNR_EQUIV)/job.yaml
	@cd $(PNR_EQUIV) && nice eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	  tail -n 5 run.log; \
	  if [ $$status -ne 0 ]; then echo "pnr: $(UNIT) routed netlist not proved equal to its RTL (exit $$status)"; exit 1; fi

# GATE-LEVEL SIMULATION
# The routed netlist with the kit's cell models, timing paths off, from X through reset. Units
# whose testbench runs on the netlist run one seed of it as well.
PNR_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
PNR_MACRO_MODELS = $(MACRO_MODELS)
PNR_GATES = $(PNR_OUT)/gates

pnr-gates:
	@echo "pnr $(UNIT): routed netlist from X through reset"
	@rm -rf $(PNR_GATES) && mkdir -p $(PNR_GATES)
	@slang -q $(call synth_unit_files,$(UNIT)) $(MACRO_MODELS) --top $(UNIT) --ast-json $(PNR_GATES)/ast.json \
	  --ast-json-detailed-types > $(PNR_GATES)/slang.log 2>&1 || { cat $(PNR_GATES)/slang.log; exit 1; }
	@python3 dv/gates/reset_bench.py $(PNR_FINAL) $(PNR_GATES)/ast.json $(UNIT) $(PNR_GATES)/tb_reset.sv
	@nice poppy sim -nospecify $(PNR_CELL_MODELS) $(PNR_MACRO_MODELS) $(PNR_FINAL) $(PNR_GATES)/tb_reset.sv \
	  --top tb_reset_$(UNIT) --seed 1 > $(PNR_GATES)/reset.log 2>&1 \
	  || { tail -n 30 $(PNR_GATES)/reset.log; echo "pnr: $(UNIT) netlist does not leave reset with known outputs"; exit 1; }
	@grep -q "^every control output of $(UNIT) known" $(PNR_GATES)/reset.log \
	  || { tail -n 30 $(PNR_GATES)/reset.log; echo "pnr: $(UNIT) reset run ended without its verdict"; exit 1; }
	@tail -n 1 $(PNR_GATES)/reset.log
	@$(if $(PNR_TEST_$(UNIT)),$(MAKE) --no-print-directory pnr-gates-test UNIT=$(UNIT),echo "pnr $(UNIT): no testbench")

# One seed of the unit's own testbench on the routed netlist. The copy drops parameter overrides
# that equal the defaults, and fails on any other. A bench parameter named in PNR_TEST_SHIPPED is
# set to the unit's default first, so the netlist is tested at the size that is shipped.
# PNR_TEST_SOURCES names RTL that the bench itself instantiates beside the unit, and the C++ models
# that it imports.
PNR_TEST_PACKAGES := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv
PNR_TEST_rpf_line_buffer := dv/line_buffer/rpf_line_buffer_tb.sv
PNR_TEST_PACKAGES_rpf_line_buffer := rtl/lb/rpf_lb_pkg.sv
PNR_TEST_TOP_rpf_line_buffer := rpf_line_buffer_tb
PNR_TEST_ARGS_rpf_line_buffer := +seed=1 +cycles=4000
PNR_TEST_rpf_ras := dv/ras/tb_ras.sv
PNR_TEST_TOP_rpf_ras := tb_ras
PNR_TEST_rpf_fence_engine := dv/fence_engine/tb_fence_engine.sv
PNR_TEST_TOP_rpf_fence_engine := tb_fence_engine
PNR_TEST_ARGS_rpf_fence_engine := +seed=1
PNR_TEST_SHIPPED_rpf_fence_engine := COUNT_W
PNR_TEST_rpf_fabric_port := dv/fabric_port/rpf_fabric_port_tb.sv
PNR_TEST_TOP_rpf_fabric_port := rpf_fabric_port_tb
PNR_TEST_ARGS_rpf_fabric_port := +seed=1
PNR_TEST_rpf_snoop_engine := dv/snoop_engine/tb_snoop_engine.sv
PNR_TEST_TOP_rpf_snoop_engine := tb_snoop_engine
PNR_TEST_ARGS_rpf_snoop_engine := +seed=1
PNR_TEST_rpf_regs := dv/regs/tb_regs.sv
PNR_TEST_PACKAGES_rpf_regs := rtl/regs/rpf_regs_pkg.sv
PNR_TEST_TOP_rpf_regs := tb_regs
PNR_TEST_rpf_dir_slice := dv/dir_slice/tb_dir_slice.sv
PNR_TEST_SOURCES_rpf_dir_slice := rtl/common/rpf_pick_first.sv rtl/ras/rpf_ras_scrub.sv rtl/ras/rpf_ras_ue_queue.sv
PNR_TEST_TOP_rpf_dir_slice := tb_dir_slice
PNR_TEST_ARGS_rpf_dir_slice := +first=1 +seeds=6
PNR_TEST_SHIPPED_rpf_dir_slice := DSLICE
PNR_TEST_rpf_req_tracker := dv/req_tracker/tb_req_tracker.sv
PNR_TEST_PACKAGES_rpf_req_tracker := rtl/trk/rpf_trk_pkg.sv
PNR_TEST_TOP_rpf_req_tracker := tb_req_tracker
PNR_TEST_ARGS_rpf_req_tracker := +seed=1
PNR_TEST_rpf_recall_engine := dv/recall_engine/tb_recall_engine.sv
PNR_TEST_PACKAGES_rpf_recall_engine := rtl/rcl/rpf_rcl_pkg.sv
PNR_TEST_TOP_rpf_recall_engine := tb_recall_engine
PNR_TEST_ARGS_rpf_recall_engine := +seed=1
PNR_TEST_rpf_slice_xbar := dv/slice_xbar/tb_slice_xbar.sv
PNR_TEST_PACKAGES_rpf_slice_xbar := rtl/xbar/rpf_xbar_pkg.sv
PNR_TEST_TOP_rpf_slice_xbar := tb_slice_xbar
PNR_TEST_ARGS_rpf_slice_xbar := +seed=1
PNR_TEST_rpf_atomic_unit := dv/atomic_unit/tb_atomic_unit.sv
PNR_TEST_PACKAGES_rpf_atomic_unit := rtl/xbar/rpf_xbar_pkg.sv
PNR_TEST_TOP_rpf_atomic_unit := tb_atomic_unit
PNR_TEST_ARGS_rpf_atomic_unit := +seed=1
PNR_TEST_SOURCES_rpf_atomic_unit := dv/atm_fpu/atm_fpu_model.cpp

pnr-gates-test:
	@echo "pnr $(UNIT): $(PNR_TEST_TOP_$(UNIT)) on the routed netlist"
	@python3 dv/gates/netlist_bench.py $(PNR_TEST_$(UNIT)) $(wildcard rtl/*/$(UNIT).sv) $(UNIT) $(PNR_GATES)/bench.sv \
	  $(PNR_TEST_SHIPPED_$(UNIT))
	@nice poppy sim -nospecify -D RPF_NETLIST $(PNR_CELL_MODELS) $(PNR_MACRO_MODELS) $(PNR_FINAL) $(PNR_TEST_PACKAGES) \
	  $(PNR_TEST_PACKAGES_$(UNIT)) $(PNR_TEST_SOURCES_$(UNIT)) $(PNR_GATES)/bench.sv --top $(PNR_TEST_TOP_$(UNIT)) --seed 1 $(PNR_TEST_ARGS_$(UNIT)) \
	  > $(PNR_GATES)/test.log 2>&1 \
	  || { tail -n 30 $(PNR_GATES)/test.log; echo "pnr: $(PNR_TEST_TOP_$(UNIT)) failed on the $(UNIT) netlist"; exit 1; }
	@tail -n 3 $(PNR_GATES)/test.log
