TESTS += test-snoop-engine

SNOOP_ENGINE_BUILD := build/snoop_engine
SNOOP_ENGINE_SEEDS := 1 2 3
SNOOP_ENGINE_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/snp/rpf_snp_pkg.sv \
	rtl/snp/rpf_snp_answer.sv \
	rtl/snp/rpf_snp_fence.sv \
	rtl/snp/rpf_snp_send.sv \
	rtl/snp/rpf_snoop_engine.sv \
	dv/snoop_engine/tb_snoop_engine.sv

$(SNOOP_ENGINE_BUILD)/Vtb_snoop_engine: $(SNOOP_ENGINE_SOURCES) dv/snoop_engine/waivers.vlt dv/snoop_engine/test.mk
	verilator --binary -j 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --unroll-count 4 --timing --assert -Wall $(COV_VFLAGS) dv/snoop_engine/waivers.vlt \
		--top-module tb_snoop_engine --Mdir $(SNOOP_ENGINE_BUILD) -o Vtb_snoop_engine \
		$(SNOOP_ENGINE_SOURCES)

.PHONY: test-snoop-engine
test-snoop-engine: $(SNOOP_ENGINE_BUILD)/Vtb_snoop_engine
	@set -e; for seed in $(SNOOP_ENGINE_SEEDS); do \
		$(SNOOP_ENGINE_BUILD)/Vtb_snoop_engine +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$@.$$seed); \
	done
