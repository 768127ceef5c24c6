TESTS += test-top-codec test-top-models test-top

TOP_BUILD := build/top
TOP_DV := dv/top
TOP_CPP := $(addprefix $(TOP_DV)/,flits.cpp ref.cpp home.cpp slice.cpp bench.cpp tests.cpp tests_ras.cpp tests_review.cpp tests_atomic.cpp tests_fence.cpp tests_fence_snoop.cpp tests_readlife.cpp tests_corner.cpp tests_windows.cpp tests_unexpected.cpp tests_float.cpp tests_hang.cpp main.cpp)
TOP_HDR := $(wildcard $(TOP_DV)/*.h)
TOP_CXXFLAGS := -std=c++17 -O2

# The top is named on the command line while the shared file list lacks it.
TOP_RTL_TOP := $(if $(shell grep -s top/rpf_top.sv rtl/rpf.f),,rtl/top/rpf_top.sv)
TOP_RTL_FILES ?= -F rtl/rpf_sim.f $(TOP_RTL_TOP)

# Until the shared list names every unit, TOP_RTL_ALL=1 builds from every file
# under rtl/, packages first.
ifeq ($(TOP_RTL_ALL),1)
TOP_RTL_PKGS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/common/rpf_secded_pkg.sv \
	$(filter-out rtl/pkg/% rtl/common/rpf_secded_pkg.sv,$(wildcard rtl/*/*_pkg.sv))
TOP_RTL_FILES := $(TOP_RTL_PKGS) $(filter-out %_pkg.sv,$(wildcard rtl/*/*.sv))
endif
TOP_RTL_SOURCES := $(wildcard rtl/*/*.sv) rtl/rpf.f rtl/rpf_sim.f

TOP_SEEDS := 1 2 3
TOP_DIRECTED := \
	snoop_miss snoop_fwd_clean snoop_fwd_clean_unique snoop_fwd_dirty_shared snoop_fwd_dirty_invalid \
	read_flow upgrade_flow writeback_flow clean_evict_flow evict_to_home \
	cleanunique_lost_while_held cleanunique_compfailed cleanunique_race_sweep \
	writeback_snoop_before_check writeback_snoop_before_dbid writeback_snoop_after_dbid evict_then_snoop \
	recall_victim recall_with_traffic retry_storm \
	parity_rxdat_data parity_hdr_rxsnp parity_hdr_rxrsp parity_hdr_rxdat \
	poison_rxdat poison_slice_writeback poison_snoop_answer \
	reset_mid_traffic access_first_cycle apb_registers apb_first_cycle \
	tracker_timeout_shared tracker_timeout_unique tracker_timeout_upgrade snoop_timeout \
	model_cex_1 model_cex_2 model_cex_3 model_cex_4 model_cex_4_during model_cex_5 model_cex_7 model_cex_8 \
	perf_snoop_miss perf_snoop_miss_mixed perf_read_bw \
	ras_tracker_timeout ras_snoop_timeout ras_timeout_disabled ras_scrub_snoop_latency ras_error_priority ras_first_error \
	ue_recovery_target error_log_parity ras_perf_counters ras_ue_upgrade_at_home ras_ue_upgrade_held \
	ras_ue_during_recall ras_reset_mid random_inject ras_error_sources ras_scrub_ce ras_ue_dirty ras_ue_atomic_snoop \
	review_recall_then_upgrade review_saturation review_recall_slots \
	model_cex_6 atomic_near_add atomic_far_mode atomic_ops_exact perf_atomic_rate \
	atomic_ops_edges atomic_port_order atomic_retry_snoop atomic_acquire_snoop atomic_acquire_retry_snoop \
	atomic_upgrade_lost atomic_far_dirty atomic_after_read_unique atomic_line_then_read atomic_line_then_read_unique \
	atomic_read_behind_acquisition \
	fence_release fence_all_streams fence_retry_writes fence_snoop_taken fence_recall_victim fence_queued_write \
	fence_recall_atomic \
	fence_no_writes fence_epoch_window fence_write_counter fence_order fence_later_write fence_reset fence_write_timeout \
	fence_snoop_credits fence_snoop_before_check fence_snoop_near_check \
	model_cex_9 review_held_fill_snoop_timer review_ue_held_fill_snoop review_atomic_result_recall \
	recall_meets_evictions reset_held_state ras_ue_queue_full review_timeout_first_beat \
	ras_recall_timeout ras_repeat_request atomic_far_retry_storm atomic_timeout_far atomic_timeout_acquisition \
	recall_answer_snoop_ue recall_answer_snoop_victim fence_wb_after_claim_dbid recall_timeout_wb_traffic ras_ue_both_tags \
	ras_ue_both_tags_fatal atomic_granule_recall ras_repeat_after_refusal ras_ue_queued_writeback fence_wb_claim_snooped \
	fence_wb_claim_timeout recall_message_then_evict recall_snoop_held_fill_writeback fence_stamp_line_reuse \
	unexpected_snoop_opcode unexpected_pcrd_type unexpected_rxrsp_opcode poison_rxrsp_far_atomic \
	parity_hdr_syndrome unexpected_rxdat_opcode first_error_slice_ports \
	atomic_fadd32_near atomic_fadd64_near atomic_fmin32_near atomic_fmin64_near atomic_fmax32_near atomic_fmax64_near \
	atomic_fadd32_far atomic_fadd64_far atomic_fmin32_far atomic_fmin64_far atomic_fmax32_far atomic_fmax64_far \
	atomic_float_far_shared atomic_float_far_dirty atomic_float_halves atomic_float_add_then_others atomic_float_poison \
	atomic_float_reset atomic_float_retry_snoop atomic_reserved_release \
	perf_atomic_rate_fadd32 perf_atomic_rate_fadd64 perf_atomic_rate_fmin perf_atomic_rate_fmax \
	snoop_victim_recall_upgrade snoop_victim_recall_upgrade_shared snoop_victim_recall_upgrade_retry snoop_retry_storm_recall \
	snoop_dirty_granule_recall writeback_shared_after_snoop ras_counter_clear_after_event slice_dirty_answer_no_line \
	recall_snoop_shared_writeback
TOP_RANDOM := random_basic random_backpressure random_retry random_recall random_reset random_poison \
	fence_random_basic fence_random_retry fence_random_recall fence_random_snoop fence_random_reset \
	atomic_random_cpu atomic_random_retry_snoop random_all random_reset_all
# Tests waiting for a rule that is not built yet (none at present)
TOP_PENDING :=

# Known failures of the design, each matched by the runs it may explain and
# the first error of such a run
TOP_KNOWN := $(TOP_DV)/known_issues.tsv

# Extra plusargs for every run (+assert_after_reset=N holds assertions off
# until N reset edges have passed, for triage only)
TOP_PLUSARGS :=
# Runs on seeds that a seed sweep found failing
TOP_FIXED_SEEDS := atomic_random_cpu:15 fence_random_recall:51 random_all:26 random_all:31 random_all:57 random_all:111 \
	random_all:158 random_reset_all:53 random_reset_all:122 recall_snoop_held_fill_writeback:3
TOP_RUNS := $(foreach test,$(TOP_DIRECTED),$(test):1) \
	$(foreach test,$(TOP_RANDOM),$(foreach seed,$(TOP_SEEDS),$(test):$(seed))) $(TOP_FIXED_SEEDS)

# FLIT LAYOUT
# The harness packs flits itself, so its layout is held against the package.
$(TOP_BUILD)/codec_check: $(TOP_DV)/tb_codec.sv $(TOP_DV)/codec_check.cpp $(TOP_DV)/flits.cpp $(TOP_DV)/flits.h \
		$(TOP_DV)/waivers.vlt rtl/pkg/rpf_pkg.sv
	@mkdir -p $(TOP_BUILD)
	verilator --cc --exe --build -j $(JOBS) -Wall --top-module tb_codec --Mdir $(TOP_BUILD)/codec -o ../codec_check \
		-CFLAGS "$(TOP_CXXFLAGS) -I$(CURDIR)/$(TOP_DV)" \
		$(TOP_DV)/waivers.vlt rtl/pkg/rpf_pkg.sv $(TOP_DV)/tb_codec.sv $(abspath $(TOP_DV)/codec_check.cpp $(TOP_DV)/flits.cpp)

.PHONY: test-top-codec
test-top-codec: $(TOP_BUILD)/codec_check
	$(TOP_BUILD)/codec_check

# SELF-TEST OF THE MODELS
# The behavioural agent has no directory capacity, no registers and no timers,
# and answers TXRSP in order, so the recall, register and timeout tests and the
# mixed snoop-latency figure do not apply to it.
TOP_MODEL_SKIP := recall_victim recall_with_traffic perf_snoop_miss_mixed apb_registers apb_first_cycle evict_to_home \
	tracker_timeout_shared tracker_timeout_unique tracker_timeout_upgrade snoop_timeout perf_atomic_rate error_log_parity ue_recovery_target \
	model_cex_1 model_cex_4 model_cex_4_during model_cex_5 model_cex_6 model_cex_8 \
	ras_tracker_timeout ras_snoop_timeout ras_timeout_disabled ras_scrub_snoop_latency ras_error_priority ras_first_error ras_error_sources ras_perf_counters ras_scrub_ce ras_ue_dirty \
	ras_ue_upgrade_at_home ras_ue_upgrade_held ras_ue_during_recall ras_recall_timeout ras_reset_mid random_inject ras_ue_atomic_snoop \
	fence_recall_victim fence_write_timeout \
	review_recall_then_upgrade review_saturation review_recall_slots \
	review_held_fill_snoop_timer review_ue_held_fill_snoop review_atomic_result_recall review_timeout_first_beat \
	recall_meets_evictions reset_held_state ras_ue_queue_full random_all random_reset_all atomic_timeout_far atomic_timeout_acquisition \
	ras_repeat_request ras_repeat_after_refusal ras_ue_queued_writeback fence_wb_claim_snooped fence_wb_claim_timeout recall_message_then_evict recall_snoop_held_fill_writeback fence_stamp_line_reuse atomic_far_retry_storm \
	recall_answer_snoop_ue recall_answer_snoop_victim fence_wb_after_claim_dbid recall_timeout_wb_traffic ras_ue_both_tags ras_ue_both_tags_fatal \
	unexpected_snoop_opcode unexpected_pcrd_type unexpected_rxrsp_opcode poison_rxrsp_far_atomic \
	parity_hdr_syndrome unexpected_rxdat_opcode first_error_slice_ports \
	snoop_victim_recall_upgrade snoop_victim_recall_upgrade_shared snoop_victim_recall_upgrade_retry snoop_retry_storm_recall \
	snoop_dirty_granule_recall writeback_shared_after_snoop ras_counter_clear_after_event slice_dirty_answer_no_line \
	recall_snoop_shared_writeback
TOP_MODEL_RUNS := $(foreach test,$(filter-out $(TOP_MODEL_SKIP),$(TOP_DIRECTED) $(TOP_RANDOM) $(TOP_PENDING)),$(test):1)
TOP_FAULT_RUNS := 1:snoop_fwd_dirty_shared 2:writeback_snoop_before_dbid 3:model_cex_9 4:cleanunique_lost_while_held \
	6:fence_release 7:snoop_miss \
	6:fence_all_streams 6:fence_retry_writes 6:fence_snoop_taken 6:fence_write_counter 6:fence_reset 6:fence_random_recall \
	8:fence_recall_atomic 9:fence_queued_write 9:fence_random_basic 10:fence_queued_write 11:fence_epoch_window \
	11:fence_random_retry 12:fence_order 12:fence_random_snoop 13:fence_no_writes 14:fence_later_write 11:fence_random_reset \
	5:atomic_far_dirty 15:atomic_retry_snoop 16:atomic_ops_exact 16:atomic_near_add \
	16:atomic_ops_edges 16:atomic_random_cpu 17:atomic_far_dirty 17:atomic_after_read_unique \
	18:atomic_line_then_read 18:atomic_line_then_read_unique 18:atomic_read_behind_acquisition \
	19:atomic_port_order 20:atomic_upgrade_lost 21:atomic_acquire_snoop 21:atomic_acquire_retry_snoop \
	21:atomic_random_retry_snoop 22:perf_atomic_rate 23:fence_snoop_credits \
	23:fence_snoop_before_check 23:fence_snoop_near_check \
	22:perf_atomic_rate_fadd32 22:perf_atomic_rate_fmin 24:atomic_fmin32_near 24:atomic_fmax64_near \
	25:atomic_fadd32_near 25:atomic_fadd64_near 25:atomic_fmin32_near 26:atomic_reserved_release

# One object per harness file, so that make compiles them side by side
TOP_MODEL_OBJS := $(patsubst $(TOP_DV)/%.cpp,$(TOP_BUILD)/models/%.o,$(TOP_CPP) $(TOP_DV)/loop_agent.cpp)

$(TOP_BUILD)/models/%.o: $(TOP_DV)/%.cpp $(TOP_HDR) $(TOP_DV)/test.mk
	@mkdir -p $(@D)
	$(CXX) $(TOP_CXXFLAGS) -Wall -Wextra -I$(TOP_DV) -c -o $@ $<

$(TOP_BUILD)/tb_models: $(TOP_MODEL_OBJS)
	$(CXX) $(TOP_CXXFLAGS) -o $@ $^

.PHONY: test-top-models
test-top-models: $(TOP_BUILD)/tb_models
	@sh $(TOP_DV)/run_suite.sh $(TOP_BUILD)/tb_models $(TOP_BUILD)/logs_models "$(TOP_MODEL_RUNS)"
	@set -e; for run in $(TOP_FAULT_RUNS); do \
		fault=$${run%%:*}; name=$${run#*:}; \
		if $(TOP_BUILD)/tb_models +test=$$name +loop_fault=$$fault >$(TOP_BUILD)/logs_models/fault$$fault.log 2>&1; then \
			echo "FAIL planted fault $$fault not caught by $$name"; exit 1; \
		else echo "PASS planted fault $$fault caught by $$name"; fi; \
	done

# TOP LEVEL
# The Verilated top is an archive of its own, so harness edits relink without
# rebuilding the model. Testbench C++ is compiled apart from it, so -Wall
# applies to the RTL only. Warnings are printed but do not stop the build,
# because the lint target gates them.
TOP_VL_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
TOP_VL_DEFS = -DVM_COVERAGE=$(if $(strip $(COV_VFLAGS)),1,0) -DVM_SC=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -faligned-new
TOP_VL_INC := -isystem $(TOP_VL_ROOT)/include -isystem $(TOP_VL_ROOT)/include/vltstd
TOP_VFLAGS := --cc --build -j $(JOBS) --assert -Wall -Wno-fatal --x-initial unique --x-assign unique

$(TOP_BUILD)/obj/libVrpf_top.a: $(TOP_DV)/waivers.vlt $(TOP_RTL_SOURCES)
	@mkdir -p $(TOP_BUILD)
	verilator $(TOP_VFLAGS) $(COV_VFLAGS) --top-module rpf_top --Mdir $(TOP_BUILD)/obj $(TOP_DV)/waivers.vlt $(TOP_RTL_FILES)

# Only the wrapper reads the model's header, so the other harness files compile while the
# model builds.
TOP_TB_OBJS := $(patsubst $(TOP_DV)/%.cpp,$(TOP_BUILD)/tb/%.o,$(TOP_CPP) $(TOP_DV)/dut_vl.cpp)

$(TOP_BUILD)/tb/dut_vl.o: $(TOP_BUILD)/obj/libVrpf_top.a

$(TOP_BUILD)/tb/%.o: $(TOP_DV)/%.cpp $(TOP_HDR)
	@mkdir -p $(@D)
	$(CXX) $(TOP_CXXFLAGS) -Wall -Wextra -DTB_RTL $(TOP_VL_DEFS) -I$(TOP_DV) -I$(TOP_BUILD)/obj $(TOP_VL_INC) -c -o $@ $<

$(TOP_BUILD)/Vrpf_top: $(TOP_BUILD)/obj/libVrpf_top.a $(TOP_TB_OBJS)
	$(CXX) $(TOP_CXXFLAGS) -o $@ $(TOP_TB_OBJS) $(TOP_BUILD)/obj/libVrpf_top.a $(TOP_BUILD)/obj/libverilated.a -pthread

.PHONY: test-top test-top-pending
test-top: $(TOP_BUILD)/Vrpf_top
	@COVERAGE_PREFIX=$(COV_DATA)/test-top. sh $(TOP_DV)/run_suite.sh $(TOP_BUILD)/Vrpf_top $(TOP_BUILD)/logs "$(TOP_RUNS)" $(TOP_KNOWN) "$(TOP_PLUSARGS)" figures

test-top-pending: $(TOP_BUILD)/Vrpf_top
	@sh $(TOP_DV)/run_suite.sh $(TOP_BUILD)/Vrpf_top $(TOP_BUILD)/logs_pending \
		"$(foreach test,$(TOP_PENDING),$(test):1)" $(TOP_KNOWN) "$(TOP_PLUSARGS)" figures
