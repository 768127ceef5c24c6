# Unit tests of the shared pieces in rtl/common

COMMON_BUILD := build/common
CLEAN_DIRS += $(COMMON_BUILD)
COMMON_VFLAGS := --binary --assert --timing -Wall
COMMON_SECDED_SRCS := $(addprefix rtl/common/,rpf_secded_pkg.sv rpf_secded_enc.sv rpf_secded_dec.sv) \
  dv/common/tb_secded.sv dv/common/tb_common_secded.sv
COMMON_RAM_SRCS := rtl/common/rpf_ram_1r1w.sv rtl/sim/fakeregfile_128x64.sv \
  dv/common/tb_ram.sv dv/common/tb_common_ram.sv
COMMON_FIFO_SRCS := rtl/common/rpf_fifo.sv dv/common/tb_fifo.sv dv/common/tb_common_fifo.sv
COMMON_ARB_SRCS := rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv \
  dv/common/tb_arb.sv dv/common/tb_pick_first.sv dv/common/tb_common_arb.sv

# One build per group: name, sources
define common_group
$(COMMON_BUILD)/$(1)/tb: $(2) dv/common/test.mk
	@mkdir -p $$(@D)
	@verilator $(COMMON_VFLAGS) $$(COV_VFLAGS) -Mdir $$(@D) $(2) --top-module tb_common_$(1) -o tb \
	  > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }

.PHONY: test-common-$(1)
test-common-$(1): $(COMMON_BUILD)/$(1)/tb
	$(COMMON_BUILD)/$(1)/tb +verilator+seed+1 $$(call cov_file,test-common-$(1))

TESTS += test-common-$(1)
endef

$(eval $(call common_group,secded,$(COMMON_SECDED_SRCS)))
$(eval $(call common_group,ram,$(COMMON_RAM_SRCS)))
$(eval $(call common_group,fifo,$(COMMON_FIFO_SRCS)))
$(eval $(call common_group,arb,$(COMMON_ARB_SRCS)))
