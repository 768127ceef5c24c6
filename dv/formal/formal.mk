# Formal proofs: one SymbiYosys task per property set and size, then a summary

FORMAL_DIR := build/formal
CLEAN_DIRS += $(FORMAL_DIR)

# Tasks as set-task, where dv/formal/<set>.sby holds the task
FORMAL_TASKS := \
  fifo-depth3 fifo-depth4 \
  rr_arb-n3 rr_arb-n4 rr_arb-n5 \
  secded-data64 secded-data31 \
  rcl_slots-full \
  dir_arb-all \
  dir_decide-all \
  fence-small \
  trk_chains-n4 trk_chains-cover \
  trk_issue-n4 trk_issue-n5 trk_issue-n8

# Simulation of the concurrent twins: one random driver per set, run by the recipe in tools/
FORMAL_SIM_SETS := fifo rr_arb secded rcl_slots dir_arb dir_decide fence trk_chains trk_issue
FORMAL_SIM_fifo_SRCS := rtl/common/rpf_fifo.sv dv/formal/fifo_formal.sv dv/formal/tb_formal_fifo.sv
FORMAL_SIM_rr_arb_SRCS := rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv \
  dv/formal/rr_arb_formal.sv dv/formal/tb_formal_rr_arb.sv
FORMAL_SIM_secded_SRCS := $(addprefix rtl/common/,rpf_secded_pkg.sv rpf_secded_enc.sv rpf_secded_dec.sv) \
  dv/formal/secded_formal.sv dv/formal/tb_formal_secded.sv
FORMAL_SIM_rcl_slots_SRCS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv \
  rtl/rcl/rpf_rcl_slots.sv dv/formal/rcl_slots_formal.sv dv/formal/tb_formal_rcl_slots.sv

# Known failures, outside make formal: none at present.
FORMAL_KNOWN_SIM_SETS :=
FORMAL_SIM_dir_arb_SRCS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/dir/rpf_dir_pkg.sv \
  rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv rtl/dir/rpf_dir_arb.sv \
  dv/formal/dir_arb_formal.sv dv/formal/tb_formal_dir_arb.sv
FORMAL_SIM_dir_decide_SRCS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/dir/rpf_dir_pkg.sv \
  rtl/common/rpf_pick_first.sv rtl/dir/rpf_dir_decide.sv \
  dv/formal/dir_decide_formal.sv dv/formal/tb_formal_dir_decide.sv
FORMAL_SIM_fence_SRCS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/common/rpf_pick_first.sv \
  rtl/common/rpf_rr_arb.sv rtl/common/rpf_fifo.sv rtl/fence/rpf_fence_engine.sv \
  dv/formal/fence_formal.sv dv/formal/tb_formal_fence.sv
FORMAL_SIM_trk_chains_SRCS := rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/trk/rpf_trk_pkg.sv \
  rtl/common/rpf_pick_first.sv rtl/trk/rpf_trk_admit.sv rtl/trk/rpf_trk_entry.sv \
  dv/formal/trk_chains_formal.sv dv/formal/tb_formal_trk_chains.sv
FORMAL_SIM_trk_issue_SRCS := rtl/trk/rpf_trk_issue.sv dv/formal/trk_issue_formal.sv \
  dv/formal/tb_formal_trk_issue.sv

.PHONY: formal formal-proofs formal-known

formal-known: $(addprefix formal-sim-,$(FORMAL_KNOWN_SIM_SETS))

formal: formal-proofs $(addprefix formal-sim-,$(FORMAL_SIM_SETS))

formal-proofs: $(addprefix formal-task-,$(FORMAL_TASKS))
	@python3 dv/formal/summary.py --work $(FORMAL_DIR) $(subst -,:,$(FORMAL_TASKS)) | tee $(FORMAL_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}

# RTL COPIES
# The proofs read copies without the concurrent assertions that the front end refuses.
FORMAL_RTL := $(wildcard rtl/*/*.sv)

$(FORMAL_DIR)/rtl.stamp: $(FORMAL_RTL) dv/formal/strip_sva.py
	@mkdir -p $(@D)
	@python3 dv/formal/strip_sva.py $(FORMAL_DIR) $(FORMAL_RTL) > $(FORMAL_DIR)/strip.log
	@touch $@

# PROOF TASKS
# The verdict is read from the work folder by the summary, so a failing task does not stop make.
formal-task-%: $(FORMAL_DIR)/rtl.stamp FORCE
	@echo "formal $*"
	@rm -rf $(FORMAL_DIR)/$(subst -,_,$*)
	@cd dv/formal && sby -f -d ../../$(FORMAL_DIR)/$(subst -,_,$*) $(firstword $(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) > /dev/null 2>&1 || true
