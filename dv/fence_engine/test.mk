TESTS += test-fence-engine

FENCE_ENGINE_BUILD := build/fence_engine
FENCE_ENGINE_SEEDS := 1 2 3
FENCE_ENGINE_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/common/rpf_fifo.sv \
	rtl/fence/rpf_fence_engine.sv \
	dv/fence_engine/tb_fence_engine.sv

$(FENCE_ENGINE_BUILD)/Vtb_fence_engine: $(FENCE_ENGINE_SOURCES) dv/fence_engine/waivers.vlt dv/fence_engine/test.mk
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) -j 2 -MAKEFLAGS OPT_FAST=-O0 dv/fence_engine/waivers.vlt \
		--top-module tb_fence_engine --Mdir $(FENCE_ENGINE_BUILD) -o Vtb_fence_engine \
		$(FENCE_ENGINE_SOURCES)

.PHONY: test-fence-engine
test-fence-engine: $(FENCE_ENGINE_BUILD)/Vtb_fence_engine
	@set -e; for seed in $(FENCE_ENGINE_SEEDS); do \
		$(FENCE_ENGINE_BUILD)/Vtb_fence_engine +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$@.$$seed); \
	done
