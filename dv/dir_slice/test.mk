TESTS += test-dir-slice

DIR_SLICE_BUILD := build/dir_slice
DIR_SLICE_FLAGS := --binary --timing --assert -Wall --x-initial unique --x-assign unique \
	--top-module tb_dir_slice
# The harness compiles much faster at -O0 than it runs slower there.
DIR_SLICE_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
DIR_SLICE_SOURCES := dv/dir_slice/tb_dir_slice.vlt rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_secded_pkg.sv rtl/common/rpf_secded_enc.sv rtl/common/rpf_secded_dec.sv \
	rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv rtl/common/rpf_ram_1r1w.sv \
	rtl/sim/fakeregfile_128x64.sv -F rtl/dir/rpf_dir.f rtl/ras/rpf_ras_scrub.sv rtl/ras/rpf_ras_ue_queue.sv \
	dv/dir_slice/tb_dir_slice.sv

.PHONY: test-dir-slice
test-dir-slice:
	@mkdir -p $(DIR_SLICE_BUILD)/obj
	verilator $(DIR_SLICE_FLAGS) $(COV_VFLAGS) -j 0 -Mdir $(DIR_SLICE_BUILD)/obj -o tb_dir_slice \
		-MAKEFLAGS "$(DIR_SLICE_CFLAGS)" $(DIR_SLICE_SOURCES)
	$(DIR_SLICE_BUILD)/obj/tb_dir_slice +verilator+rand+reset+2 +verilator+seed+1 +first=1 +seeds=6 $(call cov_file,$@.1)
	$(DIR_SLICE_BUILD)/obj/tb_dir_slice +verilator+rand+reset+2 +verilator+seed+2 +first=7 +seeds=6 $(call cov_file,$@.2)
