TESTS += test-line-buffer

# Testbench build only. The shared packages hold parameters for other units,
# and the reference model reads parts of wide structs and keeps its state in
# blocking assignments inside clocked processes.
LINE_BUFFER_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ

LINE_BUFFER_DIR := build/line_buffer
LINE_BUFFER_SEEDS := 1 2 3 4
LINE_BUFFER_SRCS := -F rtl/rpf_sim.f dv/line_buffer/rpf_line_buffer_tb.sv

.PHONY: test-line-buffer
test-line-buffer:
	@mkdir -p $(LINE_BUFFER_DIR)
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) $(LINE_BUFFER_WAIVERS) -O1 -j 0 \
		--x-initial unique --x-assign unique \
		--top-module rpf_line_buffer_tb -Mdir $(LINE_BUFFER_DIR)/obj -o line_buffer_tb \
		$(LINE_BUFFER_SRCS) > $(LINE_BUFFER_DIR)/build.log 2>&1 \
		|| (cat $(LINE_BUFFER_DIR)/build.log; exit 1)
	@for seed in $(LINE_BUFFER_SEEDS); do \
		$(LINE_BUFFER_DIR)/obj/line_buffer_tb +seed=$$seed +verilator+rand+reset+2 \
			+verilator+seed+$$seed $(call cov_file,$@.$$seed) \
			> $(LINE_BUFFER_DIR)/seed$$seed.log 2>&1 \
			|| { tail -30 $(LINE_BUFFER_DIR)/seed$$seed.log; \
			     echo "test-line-buffer: seed $$seed failed"; exit 1; }; \
		grep -E "^(allocations|resets|line buffer test)" $(LINE_BUFFER_DIR)/seed$$seed.log; \
	done
