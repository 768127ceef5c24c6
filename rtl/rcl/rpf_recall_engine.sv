// Recalls of a region or of one granule: back-invalidation, claims on dirty data and release
module rpf_recall_engine
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the snoop and recall timeout is read.
    input  cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // allocation and commands from P3
    input  logic           [NUM_DIR_SLICES-1:0] i_alloc_valid,
    input  rcl_alloc_t     [NUM_DIR_SLICES-1:0] i_alloc,
    output logic           [NUM_DIR_SLICES-1:0] o_slot_avail,
    input  logic           [NUM_DIR_SLICES-1:0] i_cmd_valid,
    input  rcl_cmd_t       [NUM_DIR_SLICES-1:0] i_cmd,
    // directory ops
    output logic           [NUM_DIR_SLICES-1:0] o_dir_upd_valid,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_upd_ready,
    output dir_op_t        [NUM_DIR_SLICES-1:0] o_dir_upd,
    output logic           [NUM_DIR_SLICES-1:0] o_dir_rel_valid,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_rel_ready,
    output dir_op_t        [NUM_DIR_SLICES-1:0] o_dir_rel,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the op code of a result is needed. Its effects arrive as commands.
    input  dir_res_t       [NUM_DIR_SLICES-1:0] i_dir_res,
    /* verilator lint_on UNUSEDSIGNAL */
    // directory lookups at P2
    input  region_t        [NUM_DIR_SLICES-1:0] i_cam_region,
    input  gidx_t          [NUM_DIR_SLICES-1:0] i_cam_gidx,
    output rcl_cam_t       [NUM_DIR_SLICES-1:0] o_cam,
    // slices through the crossbar
    output logic                                o_msg_valid,
    input  logic                                i_msg_ready,
    output slice_snp_t                          o_msg,
    input  snp_msg_id_t                         i_line_lookup_id,
    output line_id_t                            o_line_lookup_line,
    input  logic                                i_msg_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Poison travels in the line, so the summary bit is not needed.
    input  slice_snp_rsp_t                      i_msg_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // tracker and snoop engine
    output logic                                o_trk_cam_valid,
    output granule_t                            o_trk_cam_granule,
    input  trk_cam_t                            i_trk_cam,
    output logic                                o_trk_lost_valid,
    output trk_id_t                             o_trk_lost_entry,
    output granule_t                            o_snp_cam_granule,
    input  logic                                i_snp_cam_hit,
    // line buffer, recall class
    input  logic                                i_lb_alloc_ready,
    input  line_id_t                            i_lb_alloc_line,
    output logic                                o_lb_alloc,
    output logic                                o_lb_free_valid,
    output line_id_t                            o_lb_free_line,
    // claimed writebacks
    output logic                                o_wb_valid,
    input  logic                                i_wb_ready,
    output rcl_wb_t                             o_wb,
    // errors and events
    output err_event_t                          o_err,
    output logic                                o_evt_recall,
    // recall timeouts: the slice pins, and the poisoned data
    input  logic           [    NUM_SLICES-1:0] i_pin_msg_valid,
    input  ssnp_t          [    NUM_SLICES-1:0] i_pin_msg,
    input  logic           [    NUM_SLICES-1:0] i_pin_rsp_valid,
    input  ssnp_rsp_t      [    NUM_SLICES-1:0] i_pin_rsp,
    output logic                                o_lb_wr_valid,
    input  logic                                i_lb_wr_ready,
    output lb_wr_t                              o_lb_wr
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;

  // ENTRY TABLE
  logic        [E-1:0]        entry_valid;
  logic        [E-1:0]        entry_releasing;
  logic        [E-1:0]        entry_ue;
  logic        [E-1:0]        entry_single;
  gidx_t       [E-1:0]        entry_single_gidx;
  region_t     [E-1:0]        entry_region;
  dslice_id_t  [E-1:0]        entry_dslice;
  gran_state_e [E-1:0][G-1:0] gran_state;
  gstate_e     [E-1:0][G-1:0] gran_held;
  logic        [E-1:0][G-1:0] gran_lined;

  // COMMANDS
  rcl_id_t     [D-1:0]        cmd_entry;
  gidx_t       [D-1:0]        cmd_gidx;
  granule_t    [D-1:0]        cmd_granule;
  logic        [D-1:0]        cmd_ok;
  logic        [D-1:0]        cmd_own;
  logic        [D-1:0]        cmd_kill;
  logic        [D-1:0]        cmd_gone;
  logic        [D-1:0]        claim_valid;
  logic        [D-1:0]        taken_valid;
  logic        [D-1:0]        release_valid;
  logic        [E-1:0][G-1:0] entry_cmd_cells;
  logic        [E-1:0]        entry_kill;
  logic        [E-1:0]        entry_own;
  logic        [E-1:0]        entry_gone;
  logic        [E-1:0]        entry_set;
  logic        [E-1:0]        entry_set_shared;
  logic        [E-1:0]        entry_release;

  rpf_rcl_commands u_commands (
      .i_cmd_valid       (i_cmd_valid),
      .i_cmd             (i_cmd),
      .i_dir_res_valid   (i_dir_res_valid),
      .i_dir_res         (i_dir_res),
      .o_entry           (cmd_entry),
      .o_gidx            (cmd_gidx),
      .o_granule         (cmd_granule),
      .o_ok              (cmd_ok),
      .o_own             (cmd_own),
      .o_kill            (cmd_kill),
      .o_gone            (cmd_gone),
      .o_claim_valid     (claim_valid),
      .o_taken_valid     (taken_valid),
      .o_release_valid   (release_valid),
      .o_entry_cells     (entry_cmd_cells),
      .o_entry_kill      (entry_kill),
      .o_entry_own       (entry_own),
      .o_entry_gone      (entry_gone),
      .o_entry_set       (entry_set),
      .o_entry_set_shared(entry_set_shared),
      .o_entry_release   (entry_release)
  );

  // SLOTS
  logic [D-1:0][E-1:0] alloc_onehot;

  rpf_rcl_slots u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (entry_valid),
      .i_dslice       (entry_dslice),
      .i_alloc_valid  (i_alloc_valid),
      .i_release_valid(release_valid),
      .i_release_entry(cmd_entry),
      .o_alloc_onehot (alloc_onehot),
      .o_slot_avail   (o_slot_avail)
  );

  // MESSAGE ISSUE
  logic     [E-1:0][G-1:0] pend;
  logic     [E-1:0][G-1:0] maybe_dirty;
  logic                    send_valid;
  rcl_id_t                 send_entry;
  gidx_t                   send_gidx;
  granule_t                send_granule;
  logic                    issue_lb_alloc;
  logic                    tmo_hold;
  logic                    tmo_lb_want;
  logic                    tmo_lb_alloc;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        pend[e][g] = entry_valid[e] && (gran_state[e][g] == GR_PEND);
        maybe_dirty[e][g] = entry_ue[e] || (gran_held[e][g] != GS_S);
      end
    end
  end

  rpf_rcl_issue u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pend           (pend),
      .i_maybe_dirty    (maybe_dirty),
      .i_region         (entry_region),
      .o_trk_cam_valid  (o_trk_cam_valid),
      .o_trk_cam_granule(o_trk_cam_granule),
      .i_trk_cam        (i_trk_cam),
      .o_snp_cam_granule(o_snp_cam_granule),
      .i_snp_cam_hit    (i_snp_cam_hit),
      .o_trk_lost_valid (o_trk_lost_valid),
      .o_trk_lost_entry (o_trk_lost_entry),
      .i_lb_alloc_ready (i_lb_alloc_ready && !tmo_lb_want),
      .o_lb_alloc       (issue_lb_alloc),
      .o_msg_valid      (o_msg_valid),
      .i_msg_ready      (i_msg_ready),
      .o_msg            (o_msg),
      .o_send_valid     (send_valid),
      .o_send_entry     (send_entry),
      .o_send_gidx      (send_gidx),
      .o_send_granule   (send_granule),
      .o_evt_recall     (o_evt_recall),
      .i_timer_hold     (tmo_hold)
  );

  assign o_lb_alloc = issue_lb_alloc || tmo_lb_alloc;

  // RECALL TIMEOUTS
  // A timed-out granule counts as answered I, or as dirty once its reserved line holds poisoned
  // data. Its late answer is discarded, and its data goes to the timers' bucket line.
  logic     tmo_discard;
  logic     tmo_lookup_bucket;
  line_id_t tmo_bucket_line;
  line_id_t lines_lookup_line;
  logic     tmo_fire_allowed;
  logic     tmo_fire;
  rcl_id_t  tmo_fire_entry;
  gidx_t    tmo_fire_gidx;
  logic     tmo_fire_lined;
  logic     tmo_poison_done;
  rcl_id_t  tmo_poison_entry;
  gidx_t    tmo_poison_gidx;
  line_id_t tmo_poison_line;
  logic     tmo_poison_keep;

  rpf_rcl_timers u_timers (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_threshold     (i_cfg.snp_timeout),
      .i_send_valid    (send_valid),
      .i_send_entry    (send_entry),
      .i_send_gidx     (send_gidx),
      .i_send_granule  (send_granule),
      .i_send_lined    (issue_lb_alloc),
      .i_send_line     (i_lb_alloc_line),
      .o_send_hold     (tmo_hold),
      .i_pin_msg_valid (i_pin_msg_valid),
      .i_pin_msg       (i_pin_msg),
      .i_pin_rsp_valid (i_pin_rsp_valid),
      .i_pin_rsp       (i_pin_rsp),
      .i_answer_valid  (i_msg_rsp_valid && msg_is_recall(i_msg_rsp.id)),
      .i_answer_id     (i_msg_rsp.id),
      .o_answer_discard(tmo_discard),
      .i_lookup_id     (i_line_lookup_id),
      .o_lookup_bucket (tmo_lookup_bucket),
      .o_bucket_line   (tmo_bucket_line),
      .i_fire_allowed  (tmo_fire_allowed),
      .o_fire_valid    (tmo_fire),
      .o_fire_entry    (tmo_fire_entry),
      .o_fire_gidx     (tmo_fire_gidx),
      .o_fire_lined    (tmo_fire_lined),
      .o_poison_done   (tmo_poison_done),
      .o_poison_entry  (tmo_poison_entry),
      .o_poison_gidx   (tmo_poison_gidx),
      .o_poison_line   (tmo_poison_line),
      .i_lb_alloc_ready(i_lb_alloc_ready),
      .i_lb_alloc_line (i_lb_alloc_line),
      .o_lb_want       (tmo_lb_want),
      .o_lb_alloc      (tmo_lb_alloc),
      .o_lb_wr_valid   (o_lb_wr_valid),
      .i_lb_wr_ready   (i_lb_wr_ready),
      .o_lb_wr         (o_lb_wr)
  );

  // SLICE ANSWERS
  rcl_id_t     ans_entry;
  gidx_t       ans_gidx;
  logic        ans_valid;
  gran_state_e ans_state;
  logic        ans_id_ok;
  logic        ans_ok;

  assign ans_entry = i_msg_rsp.id[GIDX_W+:RCL_ID_W];
  assign ans_gidx = i_msg_rsp.id[GIDX_W-1:0];
  assign ans_valid = i_msg_rsp_valid && msg_is_recall(i_msg_rsp.id) && !tmo_discard;
  assign ans_state = gran_state[ans_entry][ans_gidx];
  assign ans_id_ok = msg_is_recall(
      i_msg_rsp.id
  ) && entry_valid[ans_entry] && ((ans_state == GR_SLICE) || (ans_state == GR_LATE));
  assign ans_ok = i_msg_rsp_valid && ans_id_ok && !tmo_discard;

  // OUTCOME AND RELEASE ISSUE
  logic     [D-1:0] up_load;
  rcl_id_t  [D-1:0] cand_entry;
  gidx_t    [D-1:0] cand_gidx;
  line_id_t [D-1:0] up_line;
  logic     [E-1:0] all_idle;
  logic     [E-1:0] rel_here;

  rpf_rcl_outcome u_outcome (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (entry_valid),
      .i_region       (entry_region),
      .i_dslice       (entry_dslice),
      .i_state        (gran_state),
      .o_load         (up_load),
      .o_cand_entry   (cand_entry),
      .o_cand_gidx    (cand_gidx),
      .i_cand_line    (up_line),
      .o_dir_upd_valid(o_dir_upd_valid),
      .i_dir_upd_ready(i_dir_upd_ready),
      .o_dir_upd      (o_dir_upd)
  );

  rpf_rcl_release u_release (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (entry_valid),
      .i_releasing    (entry_releasing),
      .i_region       (entry_region),
      .i_dslice       (entry_dslice),
      .i_state        (gran_state),
      .o_idle         (all_idle),
      .o_rel_here     (rel_here),
      .o_dir_rel_valid(o_dir_rel_valid),
      .i_dir_rel_ready(i_dir_rel_ready),
      .o_dir_rel      (o_dir_rel)
  );

  // ENTRY TABLE
  rpf_rcl_entries u_entries (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .i_alloc_onehot  (alloc_onehot),
      .i_send_valid    (send_valid),
      .i_send_entry    (send_entry),
      .i_send_gidx     (send_gidx),
      .i_send_lined    (issue_lb_alloc),
      .i_up_load       (up_load),
      .i_up_entry      (cand_entry),
      .i_up_gidx       (cand_gidx),
      .i_cmd_cells     (entry_cmd_cells),
      .i_cmd_kill      (entry_kill),
      .i_cmd_own       (entry_own),
      .i_cmd_gone      (entry_gone),
      .i_cmd_set       (entry_set),
      .i_cmd_set_shared(entry_set_shared),
      .i_cmd_release   (entry_release),
      .i_rel_here      (rel_here),
      .i_fire_valid    (tmo_fire),
      .i_fire_entry    (tmo_fire_entry),
      .i_fire_gidx     (tmo_fire_gidx),
      .i_fire_lined    (tmo_fire_lined),
      .i_poison_valid  (tmo_poison_done),
      .i_poison_entry  (tmo_poison_entry),
      .i_poison_gidx   (tmo_poison_gidx),
      .o_poison_keep   (tmo_poison_keep),
      .i_answer_valid  (ans_valid),
      .i_answer_entry  (ans_entry),
      .i_answer_gidx   (ans_gidx),
      .i_answer_dirty  (i_msg_rsp.dirty),
      .o_valid         (entry_valid),
      .o_releasing     (entry_releasing),
      .o_ue            (entry_ue),
      .o_single        (entry_single),
      .o_single_gidx   (entry_single_gidx),
      .o_region        (entry_region),
      .o_dslice        (entry_dslice),
      .o_state         (gran_state),
      .o_held          (gran_held),
      .o_lined         (gran_lined)
  );

  // LINE DROPS
  // A line whose data is no longer wanted is freed one cycle after the event that decides it.
  // No other event can reach such a line in between, and the lookups never show it.
  logic    [D:0] drop_nxt;
  logic    [D:0] drop_r;
  rcl_id_t [D:0] drop_entry_r;
  gidx_t   [D:0] drop_gidx_r;
  logic          ans_made_late;

  always_comb begin
    ans_made_late = 1'b0;
    for (int unsigned d = 0; d < D; d++) begin
      logic up_same;
      up_same = up_load[d] && (cand_entry[d] == cmd_entry[d]) && (cand_gidx[d] == cmd_gidx[d]);
      drop_nxt[d] = cmd_ok[d] && cmd_kill[d] && (cmd_own[d] ? (i_cmd[d].cmd != RCMD_CLAIM) :
          (cmd_gone[d] && (gran_state[cmd_entry[d]][cmd_gidx[d]] == GR_DIRTY) && !up_same));
      if (cmd_ok[d] && cmd_kill[d] && cmd_gone[d] && (cmd_entry[d] == ans_entry) &&
          (cmd_gidx[d] == ans_gidx)) begin
        ans_made_late = 1'b1;
      end
    end
    drop_nxt[D] = ans_ok && i_msg_rsp.dirty && gran_lined[ans_entry][ans_gidx] &&
        ((ans_state == GR_LATE) || ans_made_late);
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      drop_entry_r[d] <= cmd_entry[d];
      drop_gidx_r[d]  <= cmd_gidx[d];
    end
    drop_entry_r[D] <= ans_entry;
    drop_gidx_r[D]  <= ans_gidx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= drop_nxt;
    end
  end

  // LINES AND CLAIMS
  logic     [D-1:0] cam_claimed;
  logic     [D-1:0] cam_leaving;
  line_id_t [D-1:0] cam_line;
  logic     [D-1:0] cam_orphan;
  granule_t [D-1:0] cam_granule;
  logic     [E-1:0] entry_holds;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      cam_granule[d] = granule_join(i_cam_region[d], i_cam_gidx[d]);
    end
  end

  rpf_rcl_lines u_lines (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reserve_valid   (issue_lb_alloc),
      .i_reserve_line    (i_lb_alloc_line),
      .i_reserve_entry   (send_entry),
      .i_reserve_gidx    (send_gidx),
      .i_reserve_granule (send_granule),
      .i_answer_valid    (ans_valid),
      .i_answer_entry    (ans_entry),
      .i_answer_gidx     (ans_gidx),
      .i_answer_dirty    (i_msg_rsp.dirty),
      .i_outcome_entry   (cand_entry),
      .i_outcome_gidx    (cand_gidx),
      .o_outcome_line    (up_line),
      .i_cmd_entry       (cmd_entry),
      .i_cmd_gidx        (cmd_gidx),
      .i_cmd_granule     (cmd_granule),
      .i_claim_valid     (claim_valid),
      .i_taken_valid     (taken_valid),
      .i_release_valid   (release_valid),
      .i_drop_valid      (drop_r),
      .i_drop_entry      (drop_entry_r),
      .i_drop_gidx       (drop_gidx_r),
      .i_cam_granule     (cam_granule),
      .o_cam_claimed     (cam_claimed),
      .o_cam_leaving     (cam_leaving),
      .o_cam_line        (cam_line),
      .o_cam_orphan      (cam_orphan),
      .i_line_lookup_id  (i_line_lookup_id),
      .o_line_lookup_line(lines_lookup_line),
      .o_wb_valid        (o_wb_valid),
      .i_wb_ready        (i_wb_ready),
      .o_wb              (o_wb),
      .o_lb_free_valid   (o_lb_free_valid),
      .o_lb_free_line    (o_lb_free_line),
      .o_entry_holds     (entry_holds),
      .i_poison_valid    (tmo_poison_done),
      .i_poison_line     (tmo_poison_line),
      .i_poison_keep     (tmo_poison_keep)
  );

  assign o_line_lookup_line = tmo_lookup_bucket ? tmo_bucket_line : lines_lookup_line;

  // DIRECTORY LOOKUPS
  // The message shows as sent from its commit until its outcome is applied at P3. A dirty answer
  // waits in its line until then without showing as claimed, so a snoop or read that found the
  // flag low meanwhile would pass the data.
  logic [E-1:0][G-1:0] sent_cells;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        sent_cells[e][g] = gran_state[e][g] inside {
            GR_SLICE, GR_LATE, GR_CLEAN, GR_DIRTY, GR_UPDATE
        };
      end
    end
  end

  rpf_rcl_cam u_cam (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (entry_valid),
      .i_ue         (entry_ue),
      .i_single     (entry_single),
      .i_single_gidx(entry_single_gidx),
      .i_region     (entry_region),
      .i_held       (gran_held),
      .i_sent       (sent_cells),
      .i_claimed    (cam_claimed),
      .i_leaving    (cam_leaving),
      .i_claim_line (cam_line),
      .i_orphan     (cam_orphan),
      .i_cam_region (i_cam_region),
      .i_cam_gidx   (i_cam_gidx),
      .o_cam        (o_cam)
  );

  // ERRORS
  rpf_rcl_errors u_errors (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_answer_valid  (i_msg_rsp_valid && !tmo_discard),
      .i_answer_id_ok  (ans_id_ok),
      .i_answer_state  (i_msg_rsp.state),
      .i_answer_dirty  (i_msg_rsp.dirty),
      .i_answer_lined  (gran_lined[ans_entry][ans_gidx]),
      .i_answer_awaited(ans_state == GR_SLICE),
      .i_answer_granule(granule_join(entry_region[ans_entry], ans_gidx)),
      .i_fire_valid    (tmo_fire),
      .i_fire_entry    (tmo_fire_entry),
      .i_fire_gidx     (tmo_fire_gidx),
      .i_fire_granule  (granule_join(entry_region[tmo_fire_entry], '0)),
      .o_fire_allowed  (tmo_fire_allowed),
      .o_err           (o_err)
  );

  // ASSERTIONS
  a_discard_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tmo_discard |-> !(ans_valid && entry_valid[ans_entry]));

  for (genvar d = 0; d < D; d++) begin : g_assert
    a_alloc_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[d] |-> dslice_of_region(
        i_alloc[d].region
    ) == DSLICE_W'(d));

    // Every outcome result carries the command that decides it.
    a_outcome_has_command :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_own[d] |-> cmd_ok[d] && (gran_state[cmd_entry[d]][cmd_gidx[d]] == GR_UPDATE));

    // Commands are applied without a check of their own, so the directory must name a live
    // entry of this slice and its region.
    a_command_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] |-> entry_valid[cmd_entry[d]] && (entry_dslice[cmd_entry[d]] == DSLICE_W'(d)) &&
      (entry_region[cmd_entry[d]] == region_of_granule(
        i_cmd[d].granule
    )));

    // An upgrade completes into the recall entry only while its message is held.
    a_set_unique_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] && (i_cmd[d].cmd == RCMD_SET_UNIQUE)
      |-> gran_state[cmd_entry[d]][cmd_gidx[d]] == GR_PEND);

    // A snoop's outcome lowers the granule only while its message is held.
    a_set_shared_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] && (i_cmd[d].cmd == RCMD_SET_SHARED)
      |-> gran_state[cmd_entry[d]][cmd_gidx[d]] == GR_PEND);

    a_release_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid[d] |-> entry_releasing[cmd_entry[d]] && all_idle[cmd_entry[d]] &&
      !entry_holds[cmd_entry[d]]);
  end

endmodule
