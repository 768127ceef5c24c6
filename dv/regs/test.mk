TESTS += test-regs

REGS_BUILD := build/regs
REGS_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/regs/rpf_regs_pkg.sv \
	rtl/regs/rpf_regs.sv \
	dv/regs/tb_regs.sv

$(REGS_BUILD)/Vtb_regs: $(REGS_SOURCES) dv/regs/waivers.vlt dv/regs/test.mk
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) -j 0 -MAKEFLAGS OPT_FAST=-O0 dv/regs/waivers.vlt \
		--top-module tb_regs --Mdir $(REGS_BUILD) -o Vtb_regs $(REGS_SOURCES)

.PHONY: test-regs
test-regs: $(REGS_BUILD)/Vtb_regs
	$(REGS_BUILD)/Vtb_regs +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$@.1)
