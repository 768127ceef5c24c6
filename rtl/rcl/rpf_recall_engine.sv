// Region recalls: back-invalidation of every present granule, claims on dirty data and release
module rpf_recall_engine
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // No configuration field concerns the recall engine yet.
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
    output logic                                o_evt_recall
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned OP_TAG_W = 8;
  localparam int unsigned COUNT_W = $clog2(E + 1);

  // ENTRIES
  logic [E-1:0] valid_r;
  logic [E-1:0] valid_nxt;
  logic [E-1:0] releasing_r;  // release op issued
  logic [E-1:0] releasing_nxt;
  logic [E-1:0] ue_r;
  region_t region_r[E];
  dslice_id_t dslice_r[E];
  gran_state_e gs_r[E][G];
  gran_state_e gs_nxt[E][G];
  gstate_e gst_r[E][G];  // granule state the entry holds
  gstate_e gst_nxt[E][G];

  // ALLOCATION
  // Each slice that allocates in the cycle takes the next free entry in slice order.
  logic [E-1:0] alloc_mask[D+1];
  rcl_id_t alloc_entry[D];
  logic [D-1:0] alloc_found;

  assign alloc_mask[0] = ~valid_r;

  for (genvar d = 0; d < D; d++) begin : g_alloc
    rpf_pick_first #(
        .N(E)
    ) u_pick_free (
        .i_vec  (alloc_mask[d]),
        .o_idx  (alloc_entry[d]),
        .o_valid(alloc_found[d])
    );

    assign alloc_mask[d+1] = alloc_mask[d] & ~(i_alloc_valid[d] ? (E'(1) << alloc_entry[d]) : '0);
  end

  // SLOT RESERVE
  // A slice with no entry may always take a free one. A slice with entries needs more free
  // entries than the slices without any, and below a margin of one per slice only one such
  // slice may allocate in a cycle, chosen in turn. This keeps one free entry for every empty
  // slice even when several slices allocate together.
  logic       [COUNT_W-1:0] free_count;
  logic       [      D-1:0] empty;
  logic       [        1:0] turn_r;
  logic       [      D-1:0] slot_avail_r;
  logic       [      D-1:0] slot_avail_nxt;
  dslice_id_t               dslice_nxt     [E];

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      dslice_nxt[e] = dslice_r[e];
    end
    for (int unsigned d = 0; d < D; d++) begin
      if (i_alloc_valid[d]) begin
        dslice_nxt[alloc_entry[d]] = DSLICE_W'(d);
      end
    end
  end

  always_comb begin
    logic [COUNT_W-1:0] reserved_others;
    free_count = '0;
    for (int unsigned e = 0; e < E; e++) begin
      free_count = free_count + COUNT_W'(!valid_nxt[e]);
    end
    for (int unsigned d = 0; d < D; d++) begin
      empty[d] = 1'b1;
      for (int unsigned e = 0; e < E; e++) begin
        if (valid_nxt[e] && (dslice_nxt[e] == DSLICE_W'(d))) begin
          empty[d] = 1'b0;
        end
      end
    end
    for (int unsigned d = 0; d < D; d++) begin
      reserved_others = '0;
      for (int unsigned other = 0; other < D; other++) begin
        if (other != d) begin
          reserved_others = reserved_others + COUNT_W'(empty[other]);
        end
      end
      if (empty[d]) begin
        slot_avail_nxt[d] = (free_count != '0);
      end else begin
        slot_avail_nxt[d] = (free_count > reserved_others + COUNT_W'(D - 1)) ||
            ((free_count > reserved_others) && (turn_r + 2'd1 == 2'(d)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
      slot_avail_r <= '1;
    end else begin
      turn_r <= turn_r + 2'd1;
      slot_avail_r <= slot_avail_nxt;
    end
  end

  assign o_slot_avail = slot_avail_r;

  // MESSAGE ISSUE
  logic     [E-1:0][G-1:0] pend;
  logic     [E-1:0][G-1:0] maybe_dirty;
  region_t  [E-1:0]        region_vec;
  logic                    send_valid;
  rcl_id_t                 send_entry;
  gidx_t                   send_gidx;
  granule_t                send_granule;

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
      .o_trk_cam_granule(o_trk_cam_granule),
      .i_trk_cam        (i_trk_cam),
      .o_snp_cam_granule(o_snp_cam_granule),
      .i_snp_cam_hit    (i_snp_cam_hit),
      .o_trk_lost_valid (o_trk_lost_valid),
      .o_trk_lost_entry (o_trk_lost_entry),
      .i_lb_alloc_ready (i_lb_alloc_ready),
      .o_lb_alloc       (o_lb_alloc),
      .o_msg_valid      (o_msg_valid),
      .i_msg_ready      (i_msg_ready),
      .o_msg            (o_msg),
      .o_send_valid     (send_valid),
      .o_send_entry     (send_entry),
      .o_send_gidx      (send_gidx),
      .o_send_granule   (send_granule),
      .o_evt_recall     (o_evt_recall)
  );

  // OUTCOME ISSUE
  logic     [D-1:0] up_valid_r;
  dir_op_t  [D-1:0] up_r;
  logic     [E-1:0] answered_entry[D];
  rcl_id_t          up_entry      [D];
  logic     [D-1:0] up_any;
  logic     [G-1:0] answered_vec  [D];
  gidx_t            up_gidx       [D];
  logic     [D-1:0] up_load;
  rcl_id_t  [D-1:0] up_entry_vec;
  gidx_t    [D-1:0] up_gidx_vec;
  line_id_t [D-1:0] up_line;

  for (genvar d = 0; d < D; d++) begin : g_outcome
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        answered_entry[d][e] = 1'b0;
        for (int unsigned g = 0; g < G; g++) begin
          if ((gs_r[e][g] == GR_CLEAN) || (gs_r[e][g] == GR_DIRTY)) begin
            answered_entry[d][e] = valid_r[e] && (dslice_r[e] == DSLICE_W'(d));
          end
        end
      end
    end

    rpf_rr_arb #(
        .N(E)
    ) u_arb_outcome (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (answered_entry[d]),
        .i_advance    (up_load[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The index is enough.
        .o_grant      (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_grant_idx  (up_entry[d]),
        .o_grant_valid(up_any[d])
    );

    always_comb begin
      for (int unsigned g = 0; g < G; g++) begin
        answered_vec[d][g] = (gs_r[up_entry[d]][g] == GR_CLEAN) ||
            (gs_r[up_entry[d]][g] == GR_DIRTY);
      end
    end

    rpf_pick_first #(
        .N(G)
    ) u_pick_outcome (
        .i_vec  (answered_vec[d]),
        .o_idx  (up_gidx[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The entry was chosen for having an answered granule.
        .o_valid()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign up_load[d] = up_any[d] && (!up_valid_r[d] || i_dir_upd_ready[d]);
    assign up_entry_vec[d] = up_entry[d];
    assign up_gidx_vec[d] = up_gidx[d];

    // The slice keeps nothing after a recall, so the outcome always records I.
    always_ff @(posedge i_clk) begin
      if (up_load[d]) begin
        up_r[d] <= '0;
        up_r[d].opc <= DOP_RCL_OUTCOME;
        up_r[d].granule <= granule_join(region_r[up_entry[d]], up_gidx[d]);
        up_r[d].tag <= OP_TAG_W'(up_entry[d]);
        up_r[d].state <= GS_I;
        up_r[d].dirty <= (gs_r[up_entry[d]][up_gidx[d]] == GR_DIRTY);
        up_r[d].line <= up_line[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_valid_r <= '0;
    end else begin
      up_valid_r <= (up_valid_r & ~i_dir_upd_ready) | up_load;
    end
  end

  assign o_dir_upd_valid = up_valid_r;
  assign o_dir_upd = up_r;

  // RELEASE ISSUE
  logic    [E-1:0] entry_holds;
  logic    [E-1:0] all_idle;
  logic    [D-1:0] rel_valid_r;
  dir_op_t [D-1:0] rel_r;
  logic    [E-1:0] done_entry  [D];
  rcl_id_t         rel_entry   [D];
  logic    [D-1:0] rel_any;
  logic    [D-1:0] rel_load;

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
  // op. Any other one was decided by another op on the granule.
  rcl_id_t          cmd_entry       [D];
  gidx_t            cmd_gidx        [D];
  logic     [D-1:0] cmd_ok;
  logic     [D-1:0] cmd_own;
  logic     [D-1:0] cmd_gone;
  logic     [D-1:0] claim_valid;
  logic     [D-1:0] drop_valid;
  logic     [D-1:0] taken_valid;
  logic     [D-1:0] release_valid;
  rcl_id_t  [D-1:0] cmd_entry_vec;
  gidx_t    [D-1:0] cmd_gidx_vec;
  granule_t [D-1:0] cmd_granule_vec;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      cmd_entry[d] = i_cmd[d].entry;
      cmd_gidx[d] = gidx_of_granule(i_cmd[d].granule);
      cmd_entry_vec[d] = cmd_entry[d];
      cmd_gidx_vec[d] = cmd_gidx[d];
      cmd_granule_vec[d] = i_cmd[d].granule;
      cmd_ok[d] = i_cmd_valid[d] && valid_r[cmd_entry[d]] &&
          (dslice_r[cmd_entry[d]] == DSLICE_W'(d)) &&
          (region_r[cmd_entry[d]] == region_of_granule(i_cmd[d].granule));
      cmd_own[d] = i_dir_res_valid[d] && (i_dir_res[d].opc == DOP_RCL_OUTCOME);
      cmd_gone[d] = !cmd_own[d] &&
          ((i_cmd[d].cmd == RCMD_GONE_CLEAN) || (i_cmd[d].cmd == RCMD_CLAIM_BY_WB));
      taken_valid[d] = i_cmd_valid[d] && (i_cmd[d].cmd == RCMD_TAKEN);
      release_valid[d] = cmd_ok[d] && (i_cmd[d].cmd == RCMD_RELEASE);
    end
  end

  // SLICE ANSWERS
  rcl_id_t ans_entry;
  gidx_t   ans_gidx;
  logic    ans_id_ok;
  logic    ans_ok;
  logic    ans_has_line;
  logic    ans_keep;

  assign ans_entry = i_msg_rsp.id[GIDX_W+:RCL_ID_W];
  assign ans_gidx = i_msg_rsp.id[GIDX_W-1:0];
  assign ans_id_ok = msg_is_recall(
      i_msg_rsp.id
  ) && valid_r[ans_entry] &&
      ((gs_r[ans_entry][ans_gidx] == GR_SLICE) || (gs_r[ans_entry][ans_gidx] == GR_LATE));
  assign ans_ok = i_msg_rsp_valid && ans_id_ok;

  // GRANULE NEXT STATE
  // Loads of this cycle apply first, then commands, then the slice answer.
  always_comb begin
    gs_nxt = gs_r;
    gst_nxt = gst_r;
    claim_valid = '0;
    drop_valid = '0;
    ans_keep = 1'b0;

    if (send_valid) begin
      gs_nxt[send_entry][send_gidx] = GR_SLICE;
    end
    for (int unsigned d = 0; d < D; d++) begin
      if (up_load[d]) begin
        gs_nxt[up_entry[d]][up_gidx[d]] = GR_UPDATE;
      end
    end

    for (int unsigned d = 0; d < D; d++) begin
      if (cmd_ok[d]) begin
        case (i_cmd[d].cmd)
          RCMD_SET_UNIQUE: gst_nxt[cmd_entry[d]][cmd_gidx[d]] = GS_U;
          RCMD_GONE_CLEAN, RCMD_CLAIM_BY_WB, RCMD_CLAIM, RCMD_DISCARD: begin
            gst_nxt[cmd_entry[d]][cmd_gidx[d]] = GS_I;
            if (cmd_own[d]) begin
              gs_nxt[cmd_entry[d]][cmd_gidx[d]] = GR_IDLE;
              claim_valid[d] = (i_cmd[d].cmd == RCMD_CLAIM);
              drop_valid[d] = (i_cmd[d].cmd != RCMD_CLAIM);
            end else if (cmd_gone[d]) begin
              case (gs_nxt[cmd_entry[d]][cmd_gidx[d]])
                GR_PEND, GR_CLEAN: gs_nxt[cmd_entry[d]][cmd_gidx[d]] = GR_IDLE;
                GR_SLICE: gs_nxt[cmd_entry[d]][cmd_gidx[d]] = GR_LATE;
                GR_DIRTY: begin
                  gs_nxt[cmd_entry[d]][cmd_gidx[d]] = GR_IDLE;
                  drop_valid[d] = 1'b1;
                end
                default: ;
              endcase
            end
          end
          default: ;
        endcase
      end
    end

    if (ans_ok) begin
      if (gs_nxt[ans_entry][ans_gidx] == GR_SLICE) begin
        ans_keep = i_msg_rsp.dirty && ans_has_line;
        gs_nxt[ans_entry][ans_gidx] = ans_keep ? GR_DIRTY : GR_CLEAN;
      end else begin
        gs_nxt[ans_entry][ans_gidx] = GR_IDLE;
      end
    end

    for (int unsigned d = 0; d < D; d++) begin
      if (i_alloc_valid[d]) begin
        for (int unsigned g = 0; g < G; g++) begin
          gs_nxt[alloc_entry[d]][g] =
              (i_alloc[d].ue || (i_alloc[d].gstates[2*g+:2] != 2'b00)) ? GR_PEND : GR_IDLE;
          if (i_alloc[d].ue || (i_alloc[d].gstates[2*g+:2] == 2'b11)) begin
            gst_nxt[alloc_entry[d]][g] = GS_U;
          end else begin
            gst_nxt[alloc_entry[d]][g] = gstate_e'(i_alloc[d].gstates[2*g+:2]);
          end
        end
      end
    end
  end

  // ENTRY NEXT STATE
  always_comb begin
    valid_nxt = valid_r;
    releasing_nxt = releasing_r;
    for (int unsigned d = 0; d < D; d++) begin
      if (rel_load[d]) begin
        releasing_nxt[rel_entry[d]] = 1'b1;
      end
      if (release_valid[d]) begin
        valid_nxt[cmd_entry[d]] = 1'b0;
        releasing_nxt[cmd_entry[d]] = 1'b0;
      end
      if (i_alloc_valid[d]) begin
        valid_nxt[alloc_entry[d]] = 1'b1;
        releasing_nxt[alloc_entry[d]] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      if (i_alloc_valid[d]) begin
        region_r[alloc_entry[d]] <= i_alloc[d].region;
        dslice_r[alloc_entry[d]] <= DSLICE_W'(d);
        ue_r[alloc_entry[d]] <= i_alloc[d].ue;
      end
    end
    gst_r <= gst_nxt;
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
  granule_t [D-1:0] cam_granule;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      cam_granule[d] = granule_join(i_cam_region[d], i_cam_gidx[d]);
    end
  end

  rpf_rcl_lines u_lines (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reserve_valid   (o_lb_alloc),
      .i_reserve_line    (i_lb_alloc_line),
      .i_reserve_entry   (send_entry),
      .i_reserve_gidx    (send_gidx),
      .i_reserve_granule (send_granule),
      .i_answer_valid    (ans_ok),
      .i_answer_entry    (ans_entry),
      .i_answer_gidx     (ans_gidx),
      .i_answer_keep     (ans_keep),
      .o_answer_has_line (ans_has_line),
      .i_outcome_entry   (up_entry_vec),
      .i_outcome_gidx    (up_gidx_vec),
      .o_outcome_line    (up_line),
      .i_cmd_entry       (cmd_entry_vec),
      .i_cmd_gidx        (cmd_gidx_vec),
      .i_cmd_granule     (cmd_granule_vec),
      .i_claim_valid     (claim_valid),
      .i_drop_valid      (drop_valid),
      .i_taken_valid     (taken_valid),
      .i_release_valid   (release_valid),
      .i_cam_granule     (cam_granule),
      .o_cam_claimed     (cam_claimed),
      .o_cam_leaving     (cam_leaving),
      .o_cam_line        (cam_line),
      .i_line_lookup_id  (i_line_lookup_id),
      .o_line_lookup_line(o_line_lookup_line),
      .o_wb_valid        (o_wb_valid),
      .i_wb_ready        (i_wb_ready),
      .o_wb              (o_wb),
      .o_lb_free_valid   (o_lb_free_valid),
      .o_lb_free_line    (o_lb_free_line),
      .o_entry_holds     (entry_holds)
  );

  // DIRECTORY LOOKUPS
  // A claim on its way to the tracker shows as a granule still held unanswered, so no op can
  // take it in the cycle it leaves and every op meanwhile waits.
  logic    [E-1:0] hit_vec  [D];
  rcl_id_t         hit_entry[D];
  logic    [D-1:0] hit_any;

  for (genvar d = 0; d < D; d++) begin : g_cam
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        hit_vec[d][e] = valid_r[e] && (region_r[e] == i_cam_region[d]);
      end
    end

    rpf_pick_first #(
        .N(E)
    ) u_pick_hit (
        .i_vec  (hit_vec[d]),
        .o_idx  (hit_entry[d]),
        .o_valid(hit_any[d])
    );

    always_comb begin
      o_cam[d].hit = hit_any[d] || cam_leaving[d];
      o_cam[d].entry = hit_entry[d];
      o_cam[d].gstate = GS_I;
      o_cam[d].msg_sent = 1'b0;
      o_cam[d].ue = hit_any[d] && ue_r[hit_entry[d]];
      o_cam[d].claimed = cam_claimed[d];
      o_cam[d].claim_line = cam_line[d];
      if (cam_leaving[d]) begin
        o_cam[d].gstate = GS_U;
      end else if (hit_any[d]) begin
        o_cam[d].gstate = gst_r[hit_entry[d]][i_cam_gidx[d]];
        o_cam[d].msg_sent = (gs_r[hit_entry[d]][i_cam_gidx[d]] == GR_SLICE) ||
            (gs_r[hit_entry[d]][i_cam_gidx[d]] == GR_LATE);
      end
    end
  end

  // ERRORS
  err_event_t err_r;
  logic       ans_bad_state;
  logic       ans_dirty_no_line;

  assign ans_bad_state = (i_msg_rsp.state != GS_I);
  assign ans_dirty_no_line = i_msg_rsp.dirty && !ans_has_line &&
      (gs_r[ans_entry][ans_gidx] == GR_SLICE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      if (i_msg_rsp_valid && (!ans_id_ok || ans_bad_state || ans_dirty_no_line)) begin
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

  assign o_err = err_r;

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_assert
    a_alloc_avail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid[d] |-> o_slot_avail[d] && alloc_found[d]);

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
      cmd_own[d] |-> i_cmd_valid[d] && cmd_ok[d] &&
      (gs_r[cmd_entry[d]][cmd_gidx[d]] == GR_UPDATE));

    a_command_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid[d] && (i_cmd[d].cmd != RCMD_TAKEN) |-> cmd_ok[d]);

    // An upgrade completes into the recall entry only while its message is held.
    a_set_unique_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_ok[d] && (i_cmd[d].cmd == RCMD_SET_UNIQUE)
      |-> gs_r[cmd_entry[d]][cmd_gidx[d]] == GR_PEND);

    a_release_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid[d] |-> releasing_r[cmd_entry[d]] && all_idle[cmd_entry[d]] &&
      !entry_holds[cmd_entry[d]]);

    a_region_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_vec[d]));
  end

endmodule
