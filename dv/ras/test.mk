TESTS += test-ras

RAS_BUILD := build/ras
RAS_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/ras/rpf_ras_scrub.sv \
	rtl/ras/rpf_ras_ue_queue.sv \
	rtl/ras/rpf_ras.sv \
	dv/ras/tb_ras.sv

$(RAS_BUILD)/Vtb_ras: $(RAS_SOURCES) dv/ras/waivers.vlt dv/ras/test.mk
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) -j 2 -MAKEFLAGS OPT_FAST=-O0 dv/ras/waivers.vlt \
		--top-module tb_ras --Mdir $(RAS_BUILD) -o Vtb_ras $(RAS_SOURCES)

.PHONY: test-ras
test-ras: $(RAS_BUILD)/Vtb_ras
	$(RAS_BUILD)/Vtb_ras +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$@.1)
