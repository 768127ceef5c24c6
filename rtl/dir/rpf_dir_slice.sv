// Directory slice: 128 sets of 8 ways behind a four-stage pipeline, ordering point of its regions
module rpf_dir_slice
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
#(
    parameter int unsigned DSLICE = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Timeouts and the Evict mode belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  inj_t       i_inj,
    output logic       o_init_done,
    // sources
    input  logic       i_snp_lookup_valid,
    output logic       o_snp_lookup_ready,
    input  dir_op_t    i_snp_lookup,
    input  logic       i_snp_update_valid,
    output logic       o_snp_update_ready,
    input  dir_op_t    i_snp_update,
    input  logic       i_trk_update_valid,
    output logic       o_trk_update_ready,
    input  dir_op_t    i_trk_update,
    input  logic       i_rcl_update_valid,
    output logic       o_rcl_update_ready,
    input  dir_op_t    i_rcl_update,
    input  logic       i_trk_check_valid,
    output logic       o_trk_check_ready,
    input  dir_op_t    i_trk_check,
    input  logic       i_rcl_op_valid,
    output logic       o_rcl_op_ready,
    input  dir_op_t    i_rcl_op,
    // results
    output logic       o_snp_res_valid,
    output logic       o_trk_res_valid,
    output logic       o_rcl_res_valid,
    output dir_res_t   o_res,
    // lookups of the other units' tables
    output granule_t   o_trk_cam_granule,
    input  trk_cam_t   i_trk_cam,
    output region_t    o_rcl_cam_region,
    output gidx_t      o_rcl_cam_gidx,
    input  rcl_cam_t   i_rcl_cam,
    output granule_t   o_atm_cam_granule,
    input  atm_cam_t   i_atm_cam,
    input  logic       i_snp_cam_fwd,
    // side effects
    output logic       o_trk_cmd_valid,
    output trk_cmd_t   o_trk_cmd,
    output logic       o_rcl_alloc_valid,
    output rcl_alloc_t o_rcl_alloc,
    input  logic       i_rcl_slot_avail,
    output logic       o_rcl_cmd_valid,
    output rcl_cmd_t   o_rcl_cmd,
    output logic       o_atm_cmd_valid,
    output atm_cmd_t   o_atm_cmd,
    // status and errors
    output logic       o_starve,
    output err_event_t o_err,
    output logic       o_evt_ce,
    output logic       o_evt_ue,
    output err_ext_t   o_err_ext,
    // RAS unit: scrub reads, injection landing, uncorrectable-error queue
    output dir_ras_t   o_ras,
    input  ras_dir_t   i_ras
);

  // HELPERS
  function automatic row_t row_mask_of(way_mask_t ways);
    row_t mask;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      mask[way*WAY_CODE_W+:WAY_CODE_W] = {WAY_CODE_W{ways[way]}};
    end
    return mask;
  endfunction

  // INITIALISATION
  logic init_busy_r;
  logic init_done_r;
  set_t init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (init_busy_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == set_t'(NUM_SETS - 1)) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // P0: ARBITRATION
  stage_t issue;
  logic   scrub_valid;
  logic   scrub_ready;
  set_t   scrub_set;

  assign scrub_valid = i_ras.scrub_valid;
  assign scrub_set   = i_ras.scrub_set;

  rpf_dir_arb u_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (init_done_r),
      .i_starve_limit    (i_cfg.starve_limit),
      .i_snp_lookup_valid(i_snp_lookup_valid),
      .o_snp_lookup_ready(o_snp_lookup_ready),
      .i_snp_lookup      (i_snp_lookup),
      .i_snp_update_valid(i_snp_update_valid),
      .o_snp_update_ready(o_snp_update_ready),
      .i_snp_update      (i_snp_update),
      .i_trk_update_valid(i_trk_update_valid),
      .o_trk_update_ready(o_trk_update_ready),
      .i_trk_update      (i_trk_update),
      .i_rcl_update_valid(i_rcl_update_valid),
      .o_rcl_update_ready(o_rcl_update_ready),
      .i_rcl_update      (i_rcl_update),
      .i_trk_check_valid (i_trk_check_valid),
      .o_trk_check_ready (o_trk_check_ready),
      .i_trk_check       (i_trk_check),
      .i_rcl_op_valid    (i_rcl_op_valid),
      .o_rcl_op_ready    (o_rcl_op_ready),
      .i_rcl_op          (i_rcl_op),
      .i_scrub_valid     (scrub_valid),
      .o_scrub_ready     (scrub_ready),
      .i_scrub_set       (scrub_set),
      .o_issue           (issue),
      .o_starve          (o_starve)
  );

  // DIRECTORY RAM
  row_write_t ram_write;
  row_t       ram_rdata;

  rpf_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write.valid),
      .i_waddr(ram_write.set),
      .i_wdata(ram_write.data),
      .i_wmask(row_mask_of(ram_write.ways)),
      .i_re   (issue.valid),
      .i_raddr(set_of_region(region_of_granule(issue.op.granule))),
      .o_rdata(ram_rdata)
  );

  // PIPELINE REGISTERS
  stage_t           p1_r;
  stage_t           p2_r;
  stage_t           p3_r;
  lookup_t          p3_lookup_r;
  syndrome_t        p3_syndrome_r[NUM_WAYS];
  logic       [1:0] p3_codeword_r[NUM_WAYS];
  way_mask_t        p3_fatal_r;
  set_t             p2_set;
  set_t             p3_set;
  decision_t        decision;
  way_mask_t        target_mask;
  way_mask_t        p3_ways;
  row_write_t       write_r;
  dir_entry_t       write_entry  [NUM_WAYS];
  dir_entry_t       kept_entry   [NUM_WAYS];
  logic             quarantined;
  logic             ue_handoff;
  logic             inj_land;

  assign p2_set = set_of_region(region_of_granule(p2_r.op.granule));
  assign p3_set = set_of_region(region_of_granule(p3_r.op.granule));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r.valid <= 1'b0;
      p2_r.valid <= 1'b0;
      p3_r.valid <= 1'b0;
    end else begin
      p1_r.valid <= issue.valid;
      p2_r.valid <= p1_r.valid;
      p3_r.valid <= p2_r.valid;
    end
  end

  // Datapath registers hold garbage while their stage is empty and need no reset.
  always_ff @(posedge i_clk) begin
    p1_r.src <= issue.src;
    p1_r.op  <= issue.op;
    p2_r.src <= p1_r.src;
    p2_r.op  <= p1_r.op;
    p3_r.src <= p2_r.src;
    p3_r.op  <= p2_r.op;
  end

  // P1 AND P2
  rpf_dir_view u_view (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_p1             (p1_r),
      .i_p2             (p2_r),
      .i_p3             (p3_r),
      .i_ram_rdata      (ram_rdata),
      .i_write_r        (write_r),
      .i_write_data     (ram_write.data),
      .i_p3_ways        (p3_ways),
      .i_target_mask    (target_mask),
      .i_write_entry    (write_entry),
      .i_kept_entry     (kept_entry),
      .i_decision       (decision),
      .i_rcl_alloc_valid(o_rcl_alloc_valid),
      .i_rcl_alloc      (o_rcl_alloc),
      .o_trk_cam_granule(o_trk_cam_granule),
      .i_trk_cam        (i_trk_cam),
      .o_rcl_cam_region (o_rcl_cam_region),
      .o_rcl_cam_gidx   (o_rcl_cam_gidx),
      .i_rcl_cam        (i_rcl_cam),
      .o_atm_cam_granule(o_atm_cam_granule),
      .i_atm_cam        (i_atm_cam),
      .i_snp_cam_fwd    (i_snp_cam_fwd),
      .o_p3_lookup      (p3_lookup_r),
      .o_p3_syndrome    (p3_syndrome_r),
      .o_p3_codeword    (p3_codeword_r),
      .o_p3_fatal       (p3_fatal_r)
  );

  // P3: DECISION
  rpf_dir_decide u_decide (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (p3_r.valid),
      .i_op         (p3_r.op),
      .i_lookup     (p3_lookup_r),
      .i_quarantined(quarantined),
      .i_slot_avail (i_rcl_slot_avail),
      .o_decision   (decision)
  );

  // P3: ERRORS AND RECOVERY
  rpf_dir_ras u_ras (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_p2_set        (p2_set),
      .i_p3            (p3_r),
      .i_p3_set        (p3_set),
      .i_p3_lookup     (p3_lookup_r),
      .i_p3_syndrome   (p3_syndrome_r),
      .i_p3_codeword   (p3_codeword_r),
      .i_p3_fatal      (p3_fatal_r),
      .i_decision      (decision),
      .i_target_mask   (target_mask),
      .i_rcl_slot_avail(i_rcl_slot_avail),
      .o_quarantined   (quarantined),
      .o_ue_handoff    (ue_handoff),
      .o_err           (o_err),
      .o_evt_ce        (o_evt_ce),
      .o_evt_ue        (o_evt_ue),
      .o_err_ext       (o_err_ext),
      .i_scrub_ready   (scrub_ready),
      .i_inj_land      (inj_land),
      .o_ras           (o_ras),
      .i_ras           (i_ras)
  );

  // P3: ROW WRITE
  rpf_dir_write #(
      .DSLICE(DSLICE)
  ) u_write (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_busy  (init_busy_r),
      .i_init_set   (init_set_r),
      .i_inj        (i_inj),
      .i_p3_valid   (p3_r.valid),
      .i_p3_set     (p3_set),
      .i_p3_lookup  (p3_lookup_r),
      .i_p3_fatal   (p3_fatal_r),
      .i_decision   (decision),
      .i_slot_avail (i_rcl_slot_avail),
      .o_target_mask(target_mask),
      .o_p3_ways    (p3_ways),
      .o_write_entry(write_entry),
      .o_kept_entry (kept_entry),
      .o_ram_write  (ram_write),
      .o_write_r    (write_r),
      .o_inj_land   (inj_land)
  );

  // P3: RESULTS AND SIDE EFFECTS
  assign o_snp_res_valid = p3_r.valid && (p3_r.src inside {DSRC_SNP_LOOKUP, DSRC_SNP_UPDATE});
  assign o_trk_res_valid = p3_r.valid && (p3_r.src inside {DSRC_TRK_UPDATE, DSRC_TRK_CHECK});
  assign o_rcl_res_valid = p3_r.valid && (p3_r.src inside {DSRC_RCL_UPDATE, DSRC_RCL_OP});
  assign o_res = decision.res;

  assign o_trk_cmd_valid = decision.trk_cmd_valid;
  assign o_trk_cmd = decision.trk_cmd;
  assign o_rcl_cmd_valid = decision.rcl_cmd_valid;
  assign o_rcl_cmd = decision.rcl_cmd;
  assign o_atm_cmd_valid = decision.atm_cmd_valid;
  assign o_atm_cmd = decision.atm_cmd;

  assign o_rcl_alloc_valid = decision.alloc_valid || ue_handoff;

  // The payload follows the planned allocation, because the valid is low whenever the slot is not.
  always_comb begin
    if (decision.planned_alloc) begin
      o_rcl_alloc = decision.alloc;
    end else begin
      o_rcl_alloc = '{
          region: i_ras.ue_pending_region,
          way: i_ras.ue_pending_way,
          ue: 1'b1,
          single: 1'b0,
          gidx: '0,
          gstates: all_unique()
      };
    end
  end

  // ASSERTIONS
  logic [5:0] readies;

  assign readies = {
    o_snp_lookup_ready,
    o_snp_update_ready,
    o_trk_update_ready,
    o_rcl_update_ready,
    o_trk_check_ready,
    o_rcl_op_ready
  };

  a_snp_lookup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_lookup_valid && !o_snp_lookup_ready |=> i_snp_lookup_valid && $stable(
      i_snp_lookup
  ));

  a_snp_update_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_update_valid && !o_snp_update_ready |=> i_snp_update_valid && $stable(
      i_snp_update
  ));

  a_trk_update_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_update_valid && !o_trk_update_ready |=> i_trk_update_valid && $stable(
      i_trk_update
  ));

  a_rcl_update_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcl_update_valid && !o_rcl_update_ready |=> i_rcl_update_valid && $stable(
      i_rcl_update
  ));

  a_trk_check_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_check_valid && !o_trk_check_ready |=> i_trk_check_valid && $stable(
      i_trk_check
  ));

  a_rcl_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcl_op_valid && !o_rcl_op_ready |=> i_rcl_op_valid && $stable(
      i_rcl_op
  ));

  // A completion sent now would reach the slice ahead of the snoop message, so the slice would
  // answer that snoop without the dirty data the writeback just claimed.
  a_completion_not_under_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid && (p3_r.op.opc == DOP_CHECK) && (p3_r.op.req inside {DREQ_WRITEBACK, DREQ_EVICT})
    && p3_lookup_r.snp_fwd |-> decision.res.res == DRES_WAIT);

  a_ready_after_init :
  assert property (@(posedge i_clk) !init_done_r |-> readies == '0);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(readies));

  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);

  a_no_stall_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_r.valid |=> p2_r.valid);

  a_no_stall_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_r.valid |=> p3_r.valid);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_snp_res_valid, o_trk_res_valid, o_rcl_res_valid}
  ));

  a_result_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid && p3_r.src != DSRC_SCRUB |-> o_snp_res_valid || o_trk_res_valid || o_rcl_res_valid);

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p3_r.valid |-> $onehot0(
      p3_lookup_r.hit
  ));

  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rcl_alloc_valid |-> i_rcl_slot_avail);

  a_alloc_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decision.alloc_valid && ue_handoff));

  a_no_ops_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_busy_r |-> !p3_r.valid && !issue.valid);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_checks
    a_granule_state_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_r.valid |-> p3_lookup_r.gs[way] == gstate_at(
        p3_lookup_r.entries[way].gstates, gidx_of_granule(p3_r.op.granule)
    ) && p3_lookup_r.others[way] == |gstate_set(
        p3_lookup_r.entries[way].gstates, gidx_of_granule(p3_r.op.granule), GS_I
    ));
  end

  // COVER POINTS
  logic snoop_lookup_res;

  assign snoop_lookup_res = o_snp_res_valid && (p3_r.src == DSRC_SNP_LOOKUP);

  c_snoop_answer_dir :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    snoop_lookup_res && (o_res.res == DRES_ANSWER_DIR));

  c_snoop_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    snoop_lookup_res && (o_res.res == DRES_FORWARD) && !o_res.ue);

  c_snoop_forward_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    snoop_lookup_res && (o_res.res == DRES_FORWARD) && o_res.ue);

  c_snoop_waits_for_recall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    snoop_lookup_res && (o_res.res == DRES_WAIT));

  c_snoop_takes_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_cmd_valid && (o_trk_cmd.cmd == TCMD_WB_TAKEN));

  c_snoop_supersedes_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_cmd_valid && (o_trk_cmd.cmd == TCMD_WB_SUPERSEDED));

  c_snoop_takes_recall_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_TAKEN));

  c_snoop_takes_atomic_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_atm_cmd_valid && (o_atm_cmd.cmd == ACMD_SNOOP));

  c_snoop_marks_upgrade_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_cmd_valid && (o_trk_cmd.cmd == TCMD_MARK_LOST));

  c_recall_meets_upgrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_SET_UNIQUE));

  c_snoop_shares_recall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_SET_SHARED));

  c_recall_meets_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_CLAIM_BY_WB));

  c_recall_claims_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_CLAIM));

  c_recall_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rcl_alloc_valid);

  c_request_takes_atomic_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_atm_cmd_valid && (o_atm_cmd.cmd == ACMD_WRITEBACK));

  c_update_replayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_res_valid && (o_res.res == DRES_REPLAY));

endmodule
