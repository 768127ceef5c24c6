// Synthesis sources in compile order, paths relative to this folder (read with -F)
pkg/rpf_pkg.sv
pkg/rpf_core_pkg.sv
common/rpf_secded_pkg.sv
common/rpf_secded_enc.sv
common/rpf_secded_dec.sv
common/rpf_pick_first.sv
common/rpf_rr_arb.sv
common/rpf_fifo.sv
common/rpf_ram_1r1w.sv
lb/rpf_lb_pkg.sv
lb/rpf_line_buffer.sv
fab/rpf_fab_pkg.sv
fab/rpf_fab_rx_credit.sv
fab/rpf_fab_tx_credit.sv
fab/rpf_retry_bank.sv
fab/rpf_fab_rx.sv
fab/rpf_fab_rxdat.sv
fab/rpf_fab_txreq.sv
fab/rpf_fab_txrsp.sv
fab/rpf_fab_txdat.sv
fab/rpf_fab_err.sv
fab/rpf_fabric_port.sv
dir/rpf_dir_pkg.sv
dir/rpf_plru.sv
dir/rpf_dir_victim.sv
dir/rpf_dir_arb.sv
dir/rpf_dir_way_dec.sv
dir/rpf_dir_way_enc.sv
dir/rpf_dir_decide.sv
dir/rpf_dir_view.sv
dir/rpf_dir_write.sv
dir/rpf_dir_ras.sv
dir/rpf_dir_slice.sv
trk/rpf_trk_pkg.sv
trk/rpf_trk_issue.sv
trk/rpf_trk_cam.sv
trk/rpf_trk_admit.sv
trk/rpf_trk_entry.sv
trk/rpf_trk_fence.sv
trk/rpf_trk_rx.sv
trk/rpf_trk_dirop.sv
trk/rpf_trk_txreq.sv
trk/rpf_trk_rsp.sv
trk/rpf_req_tracker.sv
snp/rpf_snp_pkg.sv
snp/rpf_snp_answer.sv
snp/rpf_snp_fence.sv
snp/rpf_snp_send.sv
snp/rpf_snoop_engine.sv
rcl/rpf_rcl_pkg.sv
rcl/rpf_rcl_lines.sv
rcl/rpf_rcl_issue.sv
rcl/rpf_rcl_slots.sv
rcl/rpf_rcl_cam.sv
rcl/rpf_rcl_timers.sv
rcl/rpf_rcl_commands.sv
rcl/rpf_rcl_entries.sv
rcl/rpf_rcl_outcome.sv
rcl/rpf_rcl_release.sv
rcl/rpf_rcl_errors.sv
rcl/rpf_recall_engine.sv
xbar/rpf_xbar_pkg.sv
xbar/rpf_xbar_stamp.sv
xbar/rpf_xbar_ingress.sv
xbar/rpf_xbar_egress.sv
xbar/rpf_xbar_snp_port.sv
xbar/rpf_xbar_admit.sv
xbar/rpf_xbar_lb.sv
xbar/rpf_xbar_report.sv
xbar/rpf_slice_xbar.sv
atm/rpf_atm_pkg.sv
atm/rpf_atm_alu.sv
atm/rpf_atm_fpadd.sv
atm/rpf_atm_lru.sv
atm/rpf_atm_queue.sv
atm/rpf_atm_pipe.sv
atm/rpf_atm_acq.sv
atm/rpf_atomic_unit.sv
ras/rpf_ras_scrub.sv
ras/rpf_ras_ue_queue.sv
ras/rpf_ras.sv
fence/rpf_fence_engine.sv
regs/rpf_regs_pkg.sv
regs/rpf_regs.sv
top/rpf_top.sv
