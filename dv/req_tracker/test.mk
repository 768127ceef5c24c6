TESTS += test-req-tracker

REQ_TRACKER_BUILD := build/req_tracker
REQ_TRACKER_SEEDS := 1 2
REQ_TRACKER_RTL := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/trk/rpf_trk_pkg.sv \
	rtl/trk/rpf_trk_issue.sv \
	rtl/trk/rpf_trk_cam.sv \
	rtl/trk/rpf_trk_admit.sv \
	rtl/trk/rpf_trk_entry.sv \
	rtl/trk/rpf_trk_fence.sv \
	rtl/trk/rpf_trk_rx.sv \
	rtl/trk/rpf_trk_dirop.sv \
	rtl/trk/rpf_trk_txreq.sv \
	rtl/trk/rpf_trk_rsp.sv \
	rtl/trk/rpf_req_tracker.sv
REQ_TRACKER_SOURCES := $(REQ_TRACKER_RTL) dv/req_tracker/tb_req_tracker.sv

$(REQ_TRACKER_BUILD)/Vtb_req_tracker: $(REQ_TRACKER_SOURCES) dv/req_tracker/waivers.vlt dv/req_tracker/test.mk
	verilator --binary -j 0 --timing --assert -Wall $(COV_VFLAGS) --unroll-count 4 dv/req_tracker/waivers.vlt \
		--top-module tb_req_tracker --Mdir $(REQ_TRACKER_BUILD) -o Vtb_req_tracker \
		$(REQ_TRACKER_SOURCES)

# Directed cases of the fence stamps' hand-over, on the stamp module alone
TRK_FENCE_BUILD := build/trk_fence
TRK_FENCE_SOURCES := \
	rtl/pkg/rpf_pkg.sv \
	rtl/pkg/rpf_core_pkg.sv \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/trk/rpf_trk_pkg.sv \
	rtl/trk/rpf_trk_fence.sv \
	dv/req_tracker/tb_trk_fence.sv

$(TRK_FENCE_BUILD)/Vtb_trk_fence: $(TRK_FENCE_SOURCES) dv/req_tracker/waivers.vlt dv/req_tracker/test.mk
	verilator --binary -j 0 --timing --assert -Wall $(COV_VFLAGS) dv/req_tracker/waivers.vlt \
		--top-module tb_trk_fence --Mdir $(TRK_FENCE_BUILD) -o Vtb_trk_fence \
		$(TRK_FENCE_SOURCES)

# The issue choice with a late drop, against the shared round-robin arbiter
TRK_ISSUE_BUILD := build/trk_issue
TRK_ISSUE_SOURCES := \
	rtl/common/rpf_pick_first.sv \
	rtl/common/rpf_rr_arb.sv \
	rtl/trk/rpf_trk_issue.sv \
	dv/req_tracker/tb_trk_issue.sv

$(TRK_ISSUE_BUILD)/Vtb_trk_issue: $(TRK_ISSUE_SOURCES) dv/req_tracker/waivers.vlt dv/req_tracker/test.mk
	verilator --binary -j 0 --timing --assert -Wall $(COV_VFLAGS) dv/req_tracker/waivers.vlt \
		--top-module tb_trk_issue --Mdir $(TRK_ISSUE_BUILD) -o Vtb_trk_issue \
		$(TRK_ISSUE_SOURCES)

.PHONY: test-req-tracker
test-req-tracker: $(REQ_TRACKER_BUILD)/Vtb_req_tracker $(TRK_FENCE_BUILD)/Vtb_trk_fence \
		$(TRK_ISSUE_BUILD)/Vtb_trk_issue
	@set -e; for seed in $(REQ_TRACKER_SEEDS); do \
		$(REQ_TRACKER_BUILD)/Vtb_req_tracker +seed=$$seed $(call cov_file,$@.$$seed); \
	done
	@$(TRK_FENCE_BUILD)/Vtb_trk_fence $(call cov_file,$@.fence)
	@$(TRK_ISSUE_BUILD)/Vtb_trk_issue +seed=1 $(call cov_file,$@.issue)
