# Equivalence of a unit against its own RTL at an earlier commit, for file splits and other
# changes that must keep behaviour: gatesyn writes the reference of the earlier RTL, the current
# RTL is synthesized, and eqcheck proves the netlist equal to that reference.
#   make equiv-rev UNIT=rpf_dir_slice EQUIV_REV=<commit>

EQUIV_DIR = build/equiv/$(UNIT)
EQUIV_WALL ?= 1800
EQUIV_THREADS ?= 2
EQUIV_SYNTH ?= 1
EQUIV_LIBS = $(addprefix in/,$(patsubst %.gz,%,$(notdir $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))))

.PHONY: equiv-rev

# The earlier RTL is read whole, with the macros as cells of their libraries. EQUIV_SYNTH=0 reuses
# the netlist and stages of the last synthesis of the unit with SYNTH_EQUIV=1, which must be of
# the current RTL. eqcheck refuses inputs in its working folder, so they are copied one folder
# below it.
equiv-rev: tools-present
	@test -n "$(UNIT)" || { echo "equiv-rev: name the unit, as in UNIT=rpf_dir_slice"; exit 1; }
	@test -n "$(EQUIV_REV)" || { echo "equiv-rev: name the earlier commit, as in EQUIV_REV=HEAD~1"; exit 1; }
	@command -v eqcheck > /dev/null || { echo "tools: eqcheck is not on PATH"; exit 1; }
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/gold $(EQUIV_DIR)/job/in
	@git archive $(EQUIV_REV) rtl | tar -x -C $(EQUIV_DIR)/gold
	@echo "equiv $(UNIT): reference of the RTL at $(EQUIV_REV)"
	@cd $(EQUIV_DIR)/gold && gatesyn ref --top $(UNIT) $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) \
	  -o ../job/in/ref.v --findings ../ref.findings -F rtl/$(notdir $(RTL_LIST)) \
	  > ../ref.log 2>&1 || { tail -n 20 ../ref.log; echo "equiv-rev: no reference of $(UNIT)"; exit 1; }
	@if [ "$(EQUIV_SYNTH)" != 0 ]; then \
	  echo "equiv $(UNIT): synthesis of the current RTL"; \
	  SYNTH_EQUIV=1 $(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) SYNTH_THREADS=$(EQUIV_THREADS) \
	    > $(EQUIV_DIR)/synth.log 2>&1 || { tail -n 20 $(EQUIV_DIR)/synth.log; exit 1; }; \
	fi
	@test -d $(SYNTH_UNIT_OUT)/stages || { echo "equiv-rev: no synthesis stages in $(SYNTH_UNIT_OUT)"; exit 1; }
	@cp $(SYNTH_UNIT_OUT)/$(UNIT).v $(EQUIV_DIR)/job/in/net.v
	@cp -r $(SYNTH_UNIT_OUT)/stages $(EQUIV_DIR)/job/in/stages
	@for lib in $(filter %.gz,$(SYNTH_CELL_LIBS)); do gunzip -c $$lib > $(EQUIV_DIR)/job/in/$$(basename $$lib .gz); done
	@for lib in $(filter-out %.gz,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)); do cp $$lib $(EQUIV_DIR)/job/in/; done
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(EQUIV_LIBS),'$(lib)')))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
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
