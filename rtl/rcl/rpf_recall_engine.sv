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
  localparam int unsigned OP_TAG_W = 8;
  localparam int unsigned UP_DEPTH = 2;

  // ENTRIES
  logic [E-1:0] valid_r;
  logic [E-1:0] valid_nxt;
  logic [E-1:0] releasing_r;  // release op issued
  logic [E-1:0] releasing_nxt;
  logic [E-1:0] ue_r;
  logic [E-1:0] single_r;  // granule entry
  gidx_t single_gidx_r[E];
  region_t region_r[E];
  dslice_id_t dslice_r[E];
  gran_state_e gs_r[E][G];
  gran_state_e gs_nxt[E][G];
  gstate_e gst_r[E][G];  // granule state the entry holds
  gstate_e gst_nxt[E][G];
  logic [G-1:0] lined_r[E];  // a line was reserved with the message
  logic [G-1:0] lined_nxt[E];

  // ALLOCATION AND SLOTS
  logic [D-1:0][E-1:0] alloc_onehot;
  logic [E-1:0] alloc_here;
  logic [E-1:0] alloc_ue;
  logic [2*G-1:0] alloc_gstates[E];
  logic [G-1:0] alloc_covered[E];  // granules that a live granule entry already recalls
  logic [G-1:0] covered[D];
  logic [D-1:0] release_valid;
  dslice_id_t [E-1:0] dslice_vec;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      dslice_vec[e] = dslice_r[e];
    end
  end

  rpf_rcl_slots u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (valid_r),
      .i_dslice       (dslice_vec),
      .i_alloc_valid  (i_alloc_valid),
      .i_release_valid(release_valid),
      .o_alloc_onehot (alloc_onehot),
      .o_slot_avail   (o_slot_avail)
  );

  // A region entry allocated beside granule entries of its region leaves their granules to
  // them. A victim's row already shows them I, but an uncorrectable region counts every granule
  // present, and two messages for one granule must never be out at a slice.
  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      covered[d] = '0;
      for (int unsigned e = 0; e < E; e++) begin
        if (valid_r[e] && single_r[e] && (region_r[e] == i_alloc[d].region)) begin
          covered[d] = covered[d] | (G'(1) << single_gidx_r[e]);
        end
      end
    end
    for (int unsigned e = 0; e < E; e++) begin
      alloc_here[e] = 1'b0;
      alloc_ue[e] = 1'b0;
      alloc_gstates[e] = '0;
      alloc_covered[e] = '0;
      for (int unsigned d = 0; d < D; d++) begin
        if (alloc_onehot[d][e]) begin
          alloc_here[e] = 1'b1;
          alloc_ue[e] = alloc_ue[e] | i_alloc[d].ue;
          alloc_gstates[e] = alloc_gstates[e] | i_alloc[d].gstates;
          alloc_covered[e] = alloc_covered[e] | (i_alloc[d].single ? '0 : covered[d]);
        end
      end
    end
  end

  // MESSAGE ISSUE
  logic     [E-1:0][G-1:0] pend;
  logic     [E-1:0][G-1:0] maybe_dirty;
  region_t  [E-1:0]        region_vec;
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
      region_vec[e] = region_r[e];
      for (int unsigned g = 0; g < G; g++) begin
        pend[e][g] = valid_r[e] && (gs_r[e][g] == GR_PEND);
        maybe_dirty[e][g] = ue_r[e] || (gst_r[e][g] != GS_S);
      end
    end
  end

  rpf_rcl_issue u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pend           (pend),
      .i_maybe_dirty    (maybe_dirty),
      .i_region         (region_vec),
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

  // OUTCOME ISSUE
  // An answered granule is chosen a cycle ahead into a candidate register, from registers
  // alone, and the choice skips the current candidate. The candidate loads into a queue two
  // deep per slice, so loading never waits on the slice's ready.
  logic     [E-1:0][G-1:0] answered;
  logic     [E-1:0][G-1:0] choosable;
  logic     [E-1:0]        answered_entry[D];
  rcl_id_t                 pick_entry    [D];
  logic     [D-1:0]        pick_any;
  logic     [G-1:0]        pick_vec      [D];
  gidx_t                   pick_gidx     [D];
  logic     [D-1:0]        cand_valid_r;
  rcl_id_t  [D-1:0]        cand_entry_r;
  gidx_t    [D-1:0]        cand_gidx_r;
  logic     [D-1:0]        up_room;
  logic     [D-1:0]        up_load;
  line_id_t [D-1:0]        up_line;
  dir_op_t  [D-1:0]        up_op;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        answered[e][g] = (gs_r[e][g] == GR_CLEAN) || (gs_r[e][g] == GR_DIRTY);
      end
    end
    choosable = answered;
    for (int unsigned d = 0; d < D; d++) begin
      if (cand_valid_r[d]) begin
        choosable[cand_entry_r[d]][cand_gidx_r[d]] = 1'b0;
      end
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_outcome
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        answered_entry[d][e] = valid_r[e] && (|choosable[e]) && (dslice_r[e] == DSLICE_W'(d));
      end
    end

    rpf_rr_arb #(
        .N(E)
    ) u_arb_outcome (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (answered_entry[d]),
        .i_advance    (pick_any[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The index is enough.
        .o_grant      (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_grant_idx  (pick_entry[d]),
        .o_grant_valid(pick_any[d])
    );

    assign pick_vec[d] = choosable[pick_entry[d]];

    rpf_pick_first #(
        .N(G)
    ) u_pick_outcome (
        .i_vec  (pick_vec[d]),
        .o_idx  (pick_gidx[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The entry was chosen for having an answered granule.
        .o_valid()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // A candidate that a command ended meanwhile is dropped.
    assign up_load[d] = cand_valid_r[d] && answered[cand_entry_r[d]][cand_gidx_r[d]] && up_room[d];

    // The slice keeps nothing after a recall, so the outcome always records I.
    always_comb begin
      up_op[d] = '0;
      up_op[d].opc = DOP_RCL_OUTCOME;
      up_op[d].granule = granule_join(region_r[cand_entry_r[d]], cand_gidx_r[d]);
      up_op[d].tag = OP_TAG_W'(cand_entry_r[d]);
      up_op[d].state = GS_I;
      up_op[d].dirty = (gs_r[cand_entry_r[d]][cand_gidx_r[d]] == GR_DIRTY);
      up_op[d].line = up_line[d];
    end

    rpf_fifo #(
        .WIDTH($bits(dir_op_t)),
        .DEPTH(UP_DEPTH)
    ) u_up_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(up_load[d]),
        .o_push_ready(up_room[d]),
        .i_push_data (up_op[d]),
        .o_pop_valid (o_dir_upd_valid[d]),
        .i_pop_ready (i_dir_upd_ready[d]),
        .o_pop_data  (o_dir_upd[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Room is all the loader needs.
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      cand_entry_r[d] <= pick_entry[d];
      cand_gidx_r[d]  <= pick_gidx[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= pick_any;
    end
  end

  // RELEASE ISSUE
  logic    [E-1:0] entry_holds;
  logic    [E-1:0] all_idle;
  logic    [D-1:0] rel_valid_r;
  dir_op_t [D-1:0] rel_r;
  logic    [E-1:0] done_entry  [D];
  rcl_id_t         rel_entry   [D];
  logic    [D-1:0] rel_any;
  logic    [D-1:0] rel_load;
  logic    [E-1:0] rel_here;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      all_idle[e] = 1'b1;
      for (int unsigned g = 0; g < G; g++) begin
        if (gs_r[e][g] != GR_IDLE) begin
          all_idle[e] = 1'b0;
        end
      end
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_release
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        done_entry[d][e] = valid_r[e] && !releasing_r[e] && all_idle[e] &&
            (dslice_r[e] == DSLICE_W'(d));
      end
    end

    rpf_pick_first #(
        .N(E)
    ) u_pick_release (
        .i_vec  (done_entry[d]),
        .o_idx  (rel_entry[d]),
        .o_valid(rel_any[d])
    );

    assign rel_load[d] = rel_any[d] && (!rel_valid_r[d] || i_dir_rel_ready[d]);

    always_ff @(posedge i_clk) begin
      if (rel_load[d]) begin
        rel_r[d] <= '0;
        rel_r[d].opc <= DOP_RCL_RELEASE;
        rel_r[d].granule <= granule_join(region_r[rel_entry[d]], '0);
        rel_r[d].tag <= OP_TAG_W'(rel_entry[d]);
      end
    end
  end

  always_comb begin
    rel_here = '0;
    for (int unsigned d = 0; d < D; d++) begin
      if (rel_load[d]) begin
        rel_here = rel_here | (E'(1) << rel_entry[d]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= '0;
    end else begin
      rel_valid_r <= (rel_valid_r & ~i_dir_rel_ready) | rel_load;
    end
  end

  assign o_dir_rel_valid = rel_valid_r;
  assign o_dir_rel = rel_r;

  // COMMANDS
  // A command that comes with the result of our outcome op in the same slice belongs to that
  // op. Any other one was decided by another op on the granule. Only the entry's own slice
  // names an entry, so the slices' decoded commands are merged by OR.
  rcl_id_t          cmd_entry        [D];
  gidx_t            cmd_gidx         [D];
  logic     [D-1:0] cmd_ok;
  logic     [D-1:0] cmd_own;
  logic     [D-1:0] cmd_kill;
  logic     [D-1:0] cmd_gone;
  logic     [D-1:0] cmd_set_unique;
  logic     [D-1:0] claim_valid;
  logic     [D-1:0] taken_valid;
  rcl_id_t  [D-1:0] cmd_entry_vec;
  gidx_t    [D-1:0] cmd_gidx_vec;
  granule_t [D-1:0] cmd_granule_vec;
  logic     [G-1:0] cmd_cells        [E];
  logic     [E-1:0] entry_kill;
  logic     [E-1:0] entry_own;
  logic     [E-1:0] entry_gone;
  logic     [E-1:0] entry_set_unique;
  logic     [E-1:0] entry_release;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      cmd_entry[d] = i_cmd[d].entry;
      cmd_gidx[d] = gidx_of_granule(i_cmd[d].granule);
      cmd_entry_vec[d] = cmd_entry[d];
      cmd_gidx_vec[d] = cmd_gidx[d];
      cmd_granule_vec[d] = i_cmd[d].granule;
      cmd_ok[d] = i_cmd_valid[d] && (i_cmd[d].cmd != RCMD_TAKEN);
      cmd_own[d] = i_dir_res_valid[d] && (i_dir_res[d].opc == DOP_RCL_OUTCOME);
      cmd_kill[d] = (i_cmd[d].cmd == RCMD_GONE_CLEAN) || (i_cmd[d].cmd == RCMD_CLAIM_BY_WB) ||
          (i_cmd[d].cmd == RCMD_CLAIM) || (i_cmd[d].cmd == RCMD_DISCARD);
      cmd_gone[d] = !cmd_own[d] &&
          ((i_cmd[d].cmd == RCMD_GONE_CLEAN) || (i_cmd[d].cmd == RCMD_CLAIM_BY_WB));
      cmd_set_unique[d] = (i_cmd[d].cmd == RCMD_SET_UNIQUE);
      claim_valid[d] = cmd_ok[d] && cmd_own[d] && (i_cmd[d].cmd == RCMD_CLAIM);
      taken_valid[d] = i_cmd_valid[d] && (i_cmd[d].cmd == RCMD_TAKEN);
      release_valid[d] = cmd_ok[d] && (i_cmd[d].cmd == RCMD_RELEASE);
    end
    for (int unsigned e = 0; e < E; e++) begin
      cmd_cells[e] = '0;
      entry_kill[e] = 1'b0;
      entry_own[e] = 1'b0;
      entry_gone[e] = 1'b0;
      entry_set_unique[e] = 1'b0;
      entry_release[e] = 1'b0;
      for (int unsigned d = 0; d < D; d++) begin
        if (cmd_ok[d] && (cmd_entry[d] == RCL_ID_W'(e))) begin
          cmd_cells[e] = cmd_cells[e] | (G'(1) << cmd_gidx[d]);
          entry_kill[e] = entry_kill[e] | cmd_kill[d];
          entry_own[e] = entry_own[e] | cmd_own[d];
          entry_gone[e] = entry_gone[e] | cmd_gone[d];
          entry_set_unique[e] = entry_set_unique[e] | cmd_set_unique[d];
          entry_release[e] = entry_release[e] | release_valid[d];
        end
      end
    end
  end

  // RECALL TIMEOUTS
  // A timed-out granule counts as answered I, or as dirty once its reserved line holds poisoned
  // data. Its late answer is discarded, and its data goes to the timers' bucket line.
  logic              tmo_discard;
  logic              tmo_lookup_bucket;
  line_id_t          tmo_bucket_line;
  line_id_t          lines_lookup_line;
  logic              tmo_fire_allowed;
  logic              tmo_fire;
  rcl_id_t           tmo_fire_entry;
  gidx_t             tmo_fire_gidx;
  logic              tmo_fire_lined;
  logic              tmo_poison_done;
  rcl_id_t           tmo_poison_entry;
  gidx_t             tmo_poison_gidx;
  line_id_t          tmo_poison_line;
  logic              tmo_poison_keep;
  logic              tmo_poison_killed;
  logic    [E-1:0]   fire_here;
  logic    [G-1:0]   fire_cells;
  logic    [E-1:0]   poison_here;
  logic    [G-1:0]   poison_cells;
  err_event_t        tmo_err_r;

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

  assign fire_cells   = G'(1) << tmo_fire_gidx;
  assign poison_cells = G'(1) << tmo_poison_gidx;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      fire_here[e]   = tmo_fire && !tmo_fire_lined && (tmo_fire_entry == RCL_ID_W'(e));
      poison_here[e] = tmo_poison_done && (tmo_poison_entry == RCL_ID_W'(e));
    end
  end

  // The poisoned line is kept as data only if the granule is still waiting for its answer after
  // this cycle's commands, as the granule next state decides.
  assign tmo_poison_killed = cmd_cells[tmo_poison_entry][tmo_poison_gidx] &&
      entry_kill[tmo_poison_entry] && (entry_own[tmo_poison_entry] || entry_gone[tmo_poison_entry]);
  assign tmo_poison_keep = (gs_r[tmo_poison_entry][tmo_poison_gidx] == GR_SLICE) &&
      !tmo_poison_killed;

  // ONE-HOT EVENTS
  // Each event of the cycle is decoded to its entry and then to its granule, so that no
  // granule's next state reads another granule's.
  logic    [E-1:0] send_here;
  logic    [G-1:0] send_cells;
  logic    [G-1:0] up_cells   [E];
  rcl_id_t         ans_entry;
  gidx_t           ans_gidx;
  logic            ans_valid;
  logic    [E-1:0] ans_here;
  logic    [G-1:0] ans_cells;

  assign send_cells = G'(1) << send_gidx;
  assign ans_entry  = i_msg_rsp.id[GIDX_W+:RCL_ID_W];
  assign ans_gidx   = i_msg_rsp.id[GIDX_W-1:0];
  assign ans_valid  = i_msg_rsp_valid && msg_is_recall(i_msg_rsp.id) && !tmo_discard;
  assign ans_cells  = G'(1) << ans_gidx;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      send_here[e] = send_valid && (send_entry == RCL_ID_W'(e));
      up_cells[e]  = '0;
      for (int unsigned d = 0; d < D; d++) begin
        if (up_load[d] && (cand_entry_r[d] == RCL_ID_W'(e))) begin
          up_cells[e] = up_cells[e] | (G'(1) << cand_gidx_r[d]);
        end
      end
      ans_here[e] = ans_valid && valid_r[e] && (ans_entry == RCL_ID_W'(e));
    end
  end

  // GRANULE NEXT STATE
  // Per granule: a send or an outcome load of this cycle, then a command, then a slice answer,
  // then an allocation that replaces the whole entry.
  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        gran_state_e state;
        gstate_e held;
        logic lined;
        state = gs_r[e][g];
        held  = gst_r[e][g];
        lined = lined_r[e][g];

        if (send_here[e] && send_cells[g]) begin
          state = GR_SLICE;
          lined = issue_lb_alloc;
        end
        if (up_cells[e][g]) begin
          state = GR_UPDATE;
        end

        if (cmd_cells[e][g]) begin
          if (entry_set_unique[e]) begin
            held = GS_U;
          end
          if (entry_kill[e]) begin
            held = GS_I;
            if (entry_own[e]) begin
              state = GR_IDLE;
            end else if (entry_gone[e]) begin
              case (state)
                GR_PEND, GR_CLEAN, GR_DIRTY: state = GR_IDLE;
                GR_SLICE: state = GR_LATE;
                default: ;
              endcase
            end
          end
        end

        if (fire_here[e] && fire_cells[g]) begin
          case (state)
            GR_SLICE: state = GR_CLEAN;
            GR_LATE:  state = GR_IDLE;
            default:  ;
          endcase
        end
        if (poison_here[e] && poison_cells[g]) begin
          case (state)
            GR_SLICE: state = GR_DIRTY;
            GR_LATE:  state = GR_IDLE;
            default:  ;
          endcase
          lined = 1'b0;
        end

        if (ans_here[e] && ans_cells[g] &&
            ((gs_r[e][g] == GR_SLICE) || (gs_r[e][g] == GR_LATE))) begin
          if (state == GR_SLICE) begin
            state = (i_msg_rsp.dirty && lined) ? GR_DIRTY : GR_CLEAN;
          end else begin
            state = GR_IDLE;
          end
          lined = 1'b0;
        end

        if (alloc_here[e]) begin
          state = (alloc_ue[e] || (alloc_gstates[e][2*g+:2] != 2'b00)) ? GR_PEND : GR_IDLE;
          if (alloc_ue[e] || (alloc_gstates[e][2*g+:2] == 2'b11)) begin
            held = GS_U;
          end else begin
            held = gstate_e'(alloc_gstates[e][2*g+:2]);
          end
          if (alloc_covered[e][g]) begin
            state = GR_IDLE;
            held  = GS_I;
          end
          lined = 1'b0;
        end

        gs_nxt[e][g] = state;
        gst_nxt[e][g] = held;
        lined_nxt[e][g] = lined;
      end
    end
  end

  // LINE DROPS
  // A line whose data is no longer wanted is freed one cycle after the event that decides it.
  // No other event can reach such a line in between, and the lookups never show it.
  logic        [D:0] drop_nxt;
  logic        [D:0] drop_r;
  rcl_id_t     [D:0] drop_entry_r;
  gidx_t       [D:0] drop_gidx_r;
  gran_state_e       ans_state;
  logic              ans_id_ok;
  logic              ans_ok;
  logic              ans_made_late;

  assign ans_state = gs_r[ans_entry][ans_gidx];
  assign ans_id_ok = msg_is_recall(
      i_msg_rsp.id
  ) && valid_r[ans_entry] && ((ans_state == GR_SLICE) || (ans_state == GR_LATE));
  assign ans_ok = i_msg_rsp_valid && ans_id_ok && !tmo_discard;

  always_comb begin
    ans_made_late = 1'b0;
    for (int unsigned d = 0; d < D; d++) begin
      logic up_same;
      up_same = up_load[d] && (cand_entry_r[d] == cmd_entry[d]) && (cand_gidx_r[d] == cmd_gidx[d]);
      drop_nxt[d] = cmd_ok[d] && cmd_kill[d] && (cmd_own[d] ? (i_cmd[d].cmd != RCMD_CLAIM) :
          (cmd_gone[d] && (gs_r[cmd_entry[d]][cmd_gidx[d]] == GR_DIRTY) && !up_same));
      if (cmd_ok[d] && cmd_kill[d] && cmd_gone[d] && (cmd_entry[d] == ans_entry) &&
          (cmd_gidx[d] == ans_gidx)) begin
        ans_made_late = 1'b1;
      end
    end
    drop_nxt[D] = ans_ok && i_msg_rsp.dirty && lined_r[ans_entry][ans_gidx] &&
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

  // ENTRY NEXT STATE
  always_comb begin
    valid_nxt = valid_r;
    releasing_nxt = releasing_r | rel_here;
    for (int unsigned e = 0; e < E; e++) begin
      if (entry_release[e]) begin
        valid_nxt[e] = 1'b0;
        releasing_nxt[e] = 1'b0;
      end
      if (alloc_here[e]) begin
        valid_nxt[e] = 1'b1;
        releasing_nxt[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned d = 0; d < D; d++) begin
        if (alloc_onehot[d][e]) begin
          region_r[e] <= i_alloc[d].region;
          dslice_r[e] <= DSLICE_W'(d);
          ue_r[e] <= i_alloc[d].ue;
          single_r[e] <= i_alloc[d].single;
          single_gidx_r[e] <= i_alloc[d].gidx;
        end
      end
    end
    gst_r   <= gst_nxt;
    lined_r <= lined_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      releasing_r <= '0;
      for (int unsigned e = 0; e < E; e++) begin
        for (int unsigned g = 0; g < G; g++) begin
          gs_r[e][g] <= GR_IDLE;
        end
      end
    end else begin
      valid_r <= valid_nxt;
      releasing_r <= releasing_nxt;
      gs_r <= gs_nxt;
    end
  end

  // LINES AND CLAIMS
  logic     [D-1:0] cam_claimed;
  logic     [D-1:0] cam_leaving;
  line_id_t [D-1:0] cam_line;
  logic     [D-1:0] cam_orphan;
  granule_t [D-1:0] cam_granule;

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
      .i_outcome_entry   (cand_entry_r),
      .i_outcome_gidx    (cand_gidx_r),
      .o_outcome_line    (up_line),
      .i_cmd_entry       (cmd_entry_vec),
      .i_cmd_gidx        (cmd_gidx_vec),
      .i_cmd_granule     (cmd_granule_vec),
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
  logic    [E-1:0][G-1:0] sent_cells;
  gstate_e [E-1:0][G-1:0] held_cells;
  gidx_t   [E-1:0]        single_gidx_vec;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      single_gidx_vec[e] = single_gidx_r[e];
      for (int unsigned g = 0; g < G; g++) begin
        sent_cells[e][g] = gs_r[e][g] inside {GR_SLICE, GR_LATE, GR_CLEAN, GR_DIRTY, GR_UPDATE};
        held_cells[e][g] = gst_r[e][g];
      end
    end
  end

  rpf_rcl_cam u_cam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (valid_r),
      .i_ue        (ue_r),
      .i_single    (single_r),
      .i_single_gidx(single_gidx_vec),
      .i_region    (region_vec),
      .i_held      (held_cells),
      .i_sent      (sent_cells),
      .i_claimed   (cam_claimed),
      .i_leaving   (cam_leaving),
      .i_claim_line(cam_line),
      .i_orphan    (cam_orphan),
      .i_cam_region(i_cam_region),
      .i_cam_gidx  (i_cam_gidx),
      .o_cam       (o_cam)
  );

  // ERRORS
  err_event_t err_r;
  logic       ans_bad_state;
  logic       ans_dirty_no_line;

  assign ans_bad_state = (i_msg_rsp.state != GS_I);
  assign ans_dirty_no_line = i_msg_rsp.dirty && !lined_r[ans_entry][ans_gidx] &&
      (ans_state == GR_SLICE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      if (i_msg_rsp_valid && !tmo_discard &&
          (!ans_id_ok || ans_bad_state || ans_dirty_no_line)) begin
        err_r.valid <= 1'b1;
        err_r.err   <= ERR_PROTOCOL;
        err_r.unit  <= UNIT_RECALL;
        if (!ans_id_ok) begin
          err_r.syndrome <= PROTO_UNKNOWN_ID;
        end else begin
          err_r.addr <= {granule_join(region_r[ans_entry], ans_gidx), GRANULE_OFFSET'(0)};
          err_r.syndrome <= ans_bad_state ? PROTO_BAD_STATE : PROTO_DIRTY_NO_LINE;
        end
      end
    end
  end

  assign o_err = err_r.valid ? err_r : tmo_err_r;

  // Timeout records wait while an answer's error is reported.
  assign tmo_fire_allowed = !tmo_err_r.valid || !err_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmo_err_r <= '0;
    end else if (tmo_fire) begin
      tmo_err_r.valid <= 1'b1;
      tmo_err_r.err <= ERR_SNP_TIMEOUT;
      tmo_err_r.unit <= UNIT_RECALL;
      tmo_err_r.addr <= {granule_join(region_r[tmo_fire_entry], '0), GRANULE_OFFSET'(0)};
      tmo_err_r.syndrome <= ERR_SYNDROME_W'({tmo_fire_gidx, tmo_fire_entry});
      tmo_err_r.set <= '0;
      tmo_err_r.way <= '0;
    end else if (!err_r.valid) begin
      tmo_err_r <= '0;
    end
  end

  // ASSERTIONS
  a_alloc_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      alloc_here
  ) == $countones(
      i_alloc_valid
  ));

  a_send_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_valid |-> gs_r[send_entry][send_gidx] == GR_PEND);

  a_fire_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tmo_fire |-> valid_r[tmo_fire_entry] && ((gs_r[tmo_fire_entry][tmo_fire_gidx] == GR_SLICE) ||
    (gs_r[tmo_fire_entry][tmo_fire_gidx] == GR_LATE)));

  a_fire_lined_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tmo_fire |-> tmo_fire_lined == lined_r[tmo_fire_entry][tmo_fire_gidx]);

  a_poison_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tmo_poison_done |-> valid_r[tmo_poison_entry] &&
    ((gs_r[tmo_poison_entry][tmo_poison_gidx] == GR_SLICE) ||
    (gs_r[tmo_poison_entry][tmo_poison_gidx] == GR_LATE)));

  a_discard_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tmo_discard |-> !ans_here[ans_entry]);

  a_err_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(tmo_fire && tmo_err_r.valid && err_r.valid));

  // GRANULE ENTRY CHECKS
  logic [E-1:0] single_twin;
  logic [E-1:0] single_beside_busy;
  logic [E-1:0] single_wide;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      single_twin[e] = 1'b0;
      single_beside_busy[e] = 1'b0;
      single_wide[e] = 1'b0;
      for (int unsigned g = 0; g < G; g++) begin
        if ((gs_r[e][g] != GR_IDLE) && (gidx_t'(g) != single_gidx_r[e])) begin
          single_wide[e] = valid_r[e] && single_r[e];
        end
      end
      for (int unsigned other = 0; other < E; other++) begin
        if ((other != e) && valid_r[e] && valid_r[other] && single_r[e]
            && (region_r[other] == region_r[e])) begin
          if (single_r[other] && (single_gidx_r[other] == single_gidx_r[e])) begin
            single_twin[e] = 1'b1;
          end
          if (!single_r[other] && (gs_r[other][single_gidx_r[e]] != GR_IDLE)) begin
            single_beside_busy[e] = 1'b1;
          end
        end
      end
    end
  end

  a_single_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_twin == '0);

  a_single_one_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_wide == '0);

  a_single_region_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_beside_busy == '0);

  a_single_not_ue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & single_r & ue_r) == '0);

  for (genvar d = 0; d < D; d++) begin : g_assert
    a_alloc_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[d] |-> dslice_of_region(
        i_alloc[d].region
    ) == DSLICE_W'(d));

    a_upd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_upd_valid[d] && !i_dir_upd_ready[d] |=> o_dir_upd_valid[d] && $stable(
        o_dir_upd[d]
    ));

    a_rel_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_rel_valid[d] && !i_dir_rel_ready[d] |=> o_dir_rel_valid[d] && $stable(
        o_dir_rel[d]
    ));

    // Every outcome result carries the command that decides it.
    a_outcome_has_command :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_own[d] |-> cmd_ok[d] && (gs_r[cmd_entry[d]][cmd_gidx[d]] == GR_UPDATE));

    // Commands are applied without a check of their own, so the directory must name a live
    // entry of this slice and its region.
    a_command_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] |-> valid_r[cmd_entry[d]] && (dslice_r[cmd_entry[d]] == DSLICE_W'(d)) &&
      (region_r[cmd_entry[d]] == region_of_granule(
        i_cmd[d].granule
    )));

    // An upgrade completes into the recall entry only while its message is held.
    a_set_unique_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] && (i_cmd[d].cmd == RCMD_SET_UNIQUE)
      |-> gs_r[cmd_entry[d]][cmd_gidx[d]] == GR_PEND);

    a_release_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid[d] |-> releasing_r[cmd_entry[d]] && all_idle[cmd_entry[d]] &&
      !entry_holds[cmd_entry[d]]);

    a_outcome_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_load[d] |-> dslice_r[cand_entry_r[d]] == DSLICE_W'(d));
  end

endmodule
