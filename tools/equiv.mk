# Equivalence of a unit against its own RTL at an earlier commit, for file splits and other
# changes that must keep behaviour: gatesyn writes the reference of the earlier RTL, the current
# RTL is synthesized, and eqcheck proves the netlist equal to that reference.
#   make equiv-rev UNIT=rpf_dir_slice EQUIV_REV=<commit>

EQUIV_DIR = build/equiv/$(UNIT)
EQUIV_WALL ?= 1800
EQUIV_THREADS ?= 2
EQUIV_BOXES ?=
EQUIV_LIBS = $(addprefix in/,$(patsubst %.gz,%,$(notdir $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))))

.PHONY: equiv-rev

# The earlier RTL is read whole, with the macros as cells of their libraries. Modules named in
# EQUIV_BOXES, which the change must leave alone, are black boxes on both sides. eqcheck refuses
# inputs in its working folder, so they are copied one folder below it. Where the reference's
# findings name an x, the job takes that x as a don't-care, as in pnr-equiv, because no netlist
# agrees with every value of it.
EQUIV_BOX_FLAGS = $(addprefix --blackbox ,$(EQUIV_BOXES)) $(if $(EQUIV_BOXES),--boxes-by-parameters)

equiv-rev: tools-present
	@test -n "$(UNIT)" || { echo "equiv-rev: name the unit, as in UNIT=rpf_dir_slice"; exit 1; }
	@test -n "$(EQUIV_REV)" || { echo "equiv-rev: name the earlier commit, as in EQUIV_REV=HEAD~1"; exit 1; }
	@command -v eqcheck > /dev/null || { echo "tools: eqcheck is not on PATH"; exit 1; }
	@for box in $(EQUIV_BOXES); do \
	  git diff --quiet $(EQUIV_REV) -- $$(grep -l "^module $$box\b" rtl/*/*.sv) \
	    || { echo "equiv-rev: $$box changed since $(EQUIV_REV), so it cannot be a black box"; exit 1; }; \
	done
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/gold $(EQUIV_DIR)/job/in
	@git archive $(EQUIV_REV) rtl | tar -x -C $(EQUIV_DIR)/gold
	@echo "equiv $(UNIT): reference of the RTL at $(EQUIV_REV)"
	@cd $(EQUIV_DIR)/gold && gatesyn ref --top $(UNIT) $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) $(EQUIV_BOX_FLAGS) \
	  -o ../job/in/ref.v --findings ../ref.findings -F rtl/$(notdir $(RTL_LIST)) \
	  > ../ref.log 2>&1 || { tail -n 20 ../ref.log; echo "equiv-rev: no reference of $(UNIT)"; exit 1; }
	@echo "equiv $(UNIT): synthesis of the current RTL"
	@SYNTH_THREADS=$(EQUIV_THREADS) gatesyn tools/equiv.tcl $(UNIT) $(SYNTH_UNIT_SDC) $(EQUIV_DIR)/synth \
	  "$(EQUIV_BOXES)" $(call synth_unit_files,$(UNIT)) > $(EQUIV_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(EQUIV_DIR)/synth.log; echo "equiv-rev: synthesis of $(UNIT) failed"; exit 1; }
	@cp $(EQUIV_DIR)/synth/$(UNIT).v $(EQUIV_DIR)/job/in/net.v
	@cp -r $(EQUIV_DIR)/synth/stages $(EQUIV_DIR)/job/in/stages
	@for lib in $(filter %.gz,$(SYNTH_CELL_LIBS)); do gunzip -c $$lib > $(EQUIV_DIR)/job/in/$$(basename $$lib .gz); done
	@for lib in $(filter-out %.gz,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)); do cp $$lib $(EQUIV_DIR)/job/in/; done
	@test -f $(EQUIV_DIR)/ref.findings || { echo "equiv-rev: no findings of the reference of $(UNIT)"; exit 1; }
	@golden_x=free; grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQUIV_DIR)/ref.findings && golden_x=dont_care; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(EQUIV_LIBS),'$(lib)')))]"; \
	  echo "mode: replace"; \
	  echo "reset: {$(SYNTH_RESET): 0}"; \
	  echo "reset_cycles: 1"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(EQUIV_DIR)/job/job.yaml
	@echo "equiv $(UNIT): netlist of the current RTL against the reference at $(EQUIV_REV)"
	@cd $(EQUIV_DIR)/job && nice eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	  tail -n 3 run.log; \
	  if [ $$status -ne 0 ]; then echo "equiv-rev: $(UNIT) not proved equal to its RTL at $(EQUIV_REV) (exit $$status)"; exit 1; fi
