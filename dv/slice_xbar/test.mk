TESTS += test-slice-xbar

SLICE_XBAR_BUILD := build/slice_xbar
SLICE_XBAR_SEEDS := 1 2 3
SLICE_XBAR_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/xbar/rpf_xbar_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/common/rpf_fifo.sv \
	rtl/xbar/rpf_xbar_stamp.sv \
	rtl/xbar/rpf_xbar_ingress.sv \
	rtl/xbar/rpf_xbar_egress.sv \
	rtl/xbar/rpf_xbar_snp_port.sv \
	rtl/xbar/rpf_xbar_admit.sv \
	rtl/xbar/rpf_xbar_lb.sv \
	rtl/xbar/rpf_xbar_report.sv \
	rtl/xbar/rpf_slice_xbar.sv \
	dv/slice_xbar/tb_slice_xbar.sv

$(SLICE_XBAR_BUILD)/Vtb_slice_xbar: $(SLICE_XBAR_SOURCES) dv/slice_xbar/waivers.vlt dv/slice_xbar/test.mk
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) -j 2 -MAKEFLAGS OPT_FAST=-O0 dv/slice_xbar/waivers.vlt \
		--top-module tb_slice_xbar --Mdir $(SLICE_XBAR_BUILD) -o Vtb_slice_xbar \
		$(SLICE_XBAR_SOURCES)

.PHONY: test-slice-xbar
test-slice-xbar: $(SLICE_XBAR_BUILD)/Vtb_slice_xbar
	@set -e; for seed in $(SLICE_XBAR_SEEDS); do \
		$(SLICE_XBAR_BUILD)/Vtb_slice_xbar +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(call cov_file,$@.$$seed); \
	done
