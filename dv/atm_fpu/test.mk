TESTS += test-atm-fpu

# ATM_FPU_DIR is the build folder and ATM_FPU_RTL the folder holding the rtl/ tree under test.
ATM_FPU_DIR ?= build/atm_fpu
ATM_FPU_RTL ?= .
ATM_FPU_SEEDS := 1
# Random operand pairs per format and seed
ATM_FPU_PAIRS := 1000000
ATM_FPU_SRCS = $(ATM_FPU_RTL)/rtl/pkg/rpf_pkg.sv $(ATM_FPU_RTL)/rtl/atm/rpf_atm_fpadd.sv \
	$(ATM_FPU_RTL)/rtl/atm/rpf_atm_alu.sv dv/atm_fpu/tb_atm_fpu.sv $(abspath dv/atm_fpu/atm_fpu_model.cpp)
# Testbench build only. The shared package holds parameters for other units.
ATM_FPU_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

.PHONY: test-atm-fpu
test-atm-fpu:
	@mkdir -p $(ATM_FPU_DIR)
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) $(ATM_FPU_WAIVERS) -O1 -j 2 \
		--x-initial unique --x-assign unique \
		--top-module tb_atm_fpu -Mdir $(ATM_FPU_DIR)/obj -o atm_fpu_tb \
		$(ATM_FPU_SRCS) > $(ATM_FPU_DIR)/build.log 2>&1 \
		|| (cat $(ATM_FPU_DIR)/build.log; exit 1)
	@for seed in $(ATM_FPU_SEEDS); do \
		$(ATM_FPU_DIR)/obj/atm_fpu_tb +seed=$$seed +pairs=$(ATM_FPU_PAIRS) +verilator+rand+reset+2 \
			+verilator+seed+$$seed $(call cov_file,$@.$$seed) \
			> $(ATM_FPU_DIR)/seed$$seed.log 2>&1 \
			|| { grep -E "^FAIL|^failures|%Error|%Fatal" $(ATM_FPU_DIR)/seed$$seed.log | head -30; \
			     echo "test-atm-fpu: seed $$seed failed"; exit 1; }; \
		grep -E "^(adds checked|minimum and maximum|integer and float|float unit test)" \
			$(ATM_FPU_DIR)/seed$$seed.log; \
	done
