// Recall message issue: round-robin choice, hold checks and line reservation
module rpf_rcl_issue
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // granules waiting for a message
    input  logic       [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_pend,
    input  logic       [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_maybe_dirty,
    input  region_t    [NUM_RECALL-1:0]                          i_region,
    // hold checks
    output logic                                                 o_trk_cam_valid,
    output granule_t                                             o_trk_cam_granule,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that hold a recall message are read.
    input  trk_cam_t                                             i_trk_cam,
    /* verilator lint_on UNUSEDSIGNAL */
    output granule_t                                             o_snp_cam_granule,
    input  logic                                                 i_snp_cam_hit,
    output logic                                                 o_trk_lost_valid,
    output trk_id_t                                              o_trk_lost_entry,
    // recall line
    input  logic                                                 i_lb_alloc_ready,
    output logic                                                 o_lb_alloc,
    // message
    output logic                                                 o_msg_valid,
    input  logic                                                 i_msg_ready,
    output slice_snp_t                                           o_msg,
    // granule committed to a message
    output logic                                                 o_send_valid,
    output rcl_id_t                                              o_send_entry,
    output gidx_t                                                o_send_gidx,
    output granule_t                                             o_send_granule,
    output logic                                                 o_evt_recall,
    // recall timeouts
    input  logic                                                 i_timer_hold
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;

  // PIPELINE REGISTERS
  // S1 asks the tracker about the granule, and S2 asks the snoop engine and decides.
  logic                    s1_valid_r;
  rcl_id_t                 s1_entry_r;
  gidx_t                   s1_gidx_r;
  granule_t                s1_granule_r;
  logic                    s2_valid_r;
  rcl_id_t                 s2_entry_r;
  gidx_t                   s2_gidx_r;
  granule_t                s2_granule_r;
  logic                    s2_rsp_unaccepted_r;
  logic                    s2_upgrade_at_home_r;
  logic                    s2_upgrade_unsent_r;
  trk_id_t                 s2_upgrade_entry_r;
  logic                    advance;

  // CHOICE
  // Entries take turns, and each entry walks its own granules from where it last stopped.
  logic     [E-1:0][G-1:0] candidate;
  logic     [E-1:0]        entry_req;
  logic     [E-1:0]        entry_grant;
  rcl_id_t                 pick_entry;
  logic                    pick_any;
  gidx_t                   next_gidx_r          [E];
  gidx_t    [E-1:0]        walk_gidx;
  gidx_t                   pick_gidx;
  logic                    choose;

  always_comb begin
    candidate = i_pend;
    if (s1_valid_r) begin
      candidate[s1_entry_r][s1_gidx_r] = 1'b0;
    end
    if (s2_valid_r) begin
      candidate[s2_entry_r][s2_gidx_r] = 1'b0;
    end
    for (int unsigned e = 0; e < E; e++) begin
      entry_req[e] = |candidate[e];
    end
  end

  rpf_rr_arb #(
      .N(E)
  ) u_arb_entry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (entry_req),
      .i_advance    (choose),
      .o_grant      (entry_grant),
      .o_grant_idx  (pick_entry),
      .o_grant_valid(pick_any)
  );

  // Every entry finds its next granule before the arbiter's choice is known, so the choice
  // only selects a result and the walk registers load from their own entry.
  for (genvar e = 0; e < E; e++) begin : g_walk
    logic  [G-1:0] upper_vec;
    gidx_t         upper_gidx;
    logic          upper_any;
    gidx_t         lower_gidx;

    assign upper_vec = candidate[e] & ({G{1'b1}} << next_gidx_r[e]);

    rpf_pick_first #(
        .N(G)
    ) u_pick_upper (
        .i_vec  (upper_vec),
        .o_idx  (upper_gidx),
        .o_valid(upper_any)
    );

    rpf_pick_first #(
        .N(G)
    ) u_pick_lower (
        .i_vec  (candidate[e]),
        .o_idx  (lower_gidx),
        /* verilator lint_off PINCONNECTEMPTY */
        // An entry that is chosen has a candidate, so one of the two picks finds it.
        .o_valid()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign walk_gidx[e] = upper_any ? upper_gidx : lower_gidx;
  end

  assign pick_gidx = walk_gidx[pick_entry];
  assign choose = advance && pick_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < E; e++) begin
        next_gidx_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < E; e++) begin
        if (choose && entry_grant[e]) begin
          next_gidx_r[e] <= walk_gidx[e] + 1'b1;
        end
      end
    end
  end

  // S1
  assign o_trk_cam_valid   = s1_valid_r;
  assign o_trk_cam_granule = s1_granule_r;
  assign o_snp_cam_granule = s2_granule_r;

  always_ff @(posedge i_clk) begin
    if (choose) begin
      s1_entry_r <= pick_entry;
      s1_gidx_r <= pick_gidx;
      s1_granule_r <= granule_join(i_region[pick_entry], pick_gidx);
    end
    if (advance) begin
      s2_entry_r <= s1_entry_r;
      s2_gidx_r <= s1_gidx_r;
      s2_granule_r <= s1_granule_r;
      s2_rsp_unaccepted_r <= i_trk_cam.rsp_unaccepted;
      s2_upgrade_at_home_r <= i_trk_cam.upgrade_at_home;
      s2_upgrade_unsent_r <= i_trk_cam.upgrade_unsent;
      s2_upgrade_entry_r <= i_trk_cam.upgrade_entry;
    end
  end

  // S2
  // The tracker's hold conditions cannot newly arise once the recall entry exists, so its answers
  // read a cycle earlier stay good while S2 waits for the message register. A snoop can arise
  // anew in a region under uncorrectable-error recovery, so the snoop engine is asked in the
  // cycle of the commit. A snoop counts from its lookup until its outcome is applied, which also
  // covers the cycles between the slice's answer and the outcome's command to the entry.
  logic       s2_pend;
  logic       s2_hold;
  logic       s2_need_line;
  logic       s2_lost;
  logic       s2_go;
  logic       msg_free;
  logic       commit;
  logic       msg_valid_r;
  slice_snp_t msg_r;
  logic       lost_valid_r;
  trk_id_t    lost_entry_r;

  assign s2_pend = s2_valid_r && i_pend[s2_entry_r][s2_gidx_r];
  assign s2_hold = s2_rsp_unaccepted_r || s2_upgrade_at_home_r || i_snp_cam_hit || i_timer_hold;
  assign s2_need_line = i_maybe_dirty[s2_entry_r][s2_gidx_r];
  assign s2_lost = s2_pend && s2_upgrade_unsent_r;
  assign s2_go = s2_pend && !s2_upgrade_unsent_r && !s2_hold && (!s2_need_line || i_lb_alloc_ready);
  assign msg_free = !msg_valid_r || i_msg_ready;
  assign commit = s2_go && msg_free;
  assign advance = !(s2_go && !msg_free);
  assign o_lb_alloc = commit && s2_need_line;

  always_ff @(posedge i_clk) begin
    if (commit) begin
      msg_r.port <= l2_slice_of_granule(s2_granule_r);
      msg_r.msg.op <= SSNP_RECALL;
      msg_r.msg.id <= msg_id_of_recall(s2_entry_r, s2_gidx_r);
      msg_r.msg.granule <= s2_granule_r;
    end
    if (s2_lost) begin
      lost_entry_r <= s2_upgrade_entry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      msg_valid_r  <= 1'b0;
      lost_valid_r <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid_r <= pick_any;
        s2_valid_r <= s1_valid_r;
      end
      msg_valid_r  <= (msg_valid_r && !i_msg_ready) || commit;
      lost_valid_r <= s2_lost;
    end
  end

  assign o_msg_valid = msg_valid_r;
  assign o_msg = msg_r;
  assign o_trk_lost_valid = lost_valid_r;
  assign o_trk_lost_entry = lost_entry_r;

  assign o_send_valid = commit;
  assign o_send_entry = s2_entry_r;
  assign o_send_gidx = s2_gidx_r;
  assign o_send_granule = s2_granule_r;

  logic evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= 1'b0;
    end else begin
      evt_r <= msg_valid_r && i_msg_ready;
    end
  end

  assign o_evt_recall = evt_r;

  // ASSERTIONS
  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> i_lb_alloc_ready);

  a_stall_only_to_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !advance |-> s2_go && msg_valid_r);

  a_commit_no_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !i_snp_cam_hit);

  // A held granule goes back to the choice and never stalls the messages of other granules.
  a_hold_keeps_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && s2_hold |-> advance);

  a_pipe_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s2_valid_r |-> {s1_entry_r, s1_gidx_r} != {s2_entry_r, s2_gidx_r});

endmodule
