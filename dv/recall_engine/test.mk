TESTS += test-recall-engine

RECALL_ENGINE_BUILD := build/recall_engine
RECALL_ENGINE_SEEDS := 1 2 3
RECALL_ENGINE_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/common/rpf_fifo.sv \
	rtl/rcl/rpf_rcl_pkg.sv \
	rtl/rcl/rpf_rcl_lines.sv \
	rtl/rcl/rpf_rcl_issue.sv \
	rtl/rcl/rpf_rcl_slots.sv \
	rtl/rcl/rpf_rcl_cam.sv \
	rtl/rcl/rpf_rcl_timers.sv \
	rtl/rcl/rpf_rcl_commands.sv \
	rtl/rcl/rpf_rcl_entries.sv \
	rtl/rcl/rpf_rcl_outcome.sv \
	rtl/rcl/rpf_rcl_release.sv \
	rtl/rcl/rpf_rcl_errors.sv \
	rtl/rcl/rpf_recall_engine.sv \
	dv/recall_engine/tb_recall_engine.sv

$(RECALL_ENGINE_BUILD)/Vtb_recall_engine: $(RECALL_ENGINE_SOURCES) dv/recall_engine/waivers.vlt dv/recall_engine/test.mk
	verilator --binary -j 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --unroll-count 4 --timing --assert -Wall $(COV_VFLAGS) dv/recall_engine/waivers.vlt \
		--top-module tb_recall_engine --Mdir $(RECALL_ENGINE_BUILD) -o Vtb_recall_engine \
		$(RECALL_ENGINE_SOURCES)

.PHONY: test-recall-engine
test-recall-engine: $(RECALL_ENGINE_BUILD)/Vtb_recall_engine
	@set -e; for seed in $(RECALL_ENGINE_SEEDS); do \
		$(RECALL_ENGINE_BUILD)/Vtb_recall_engine +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$@.$$seed); \
	done
