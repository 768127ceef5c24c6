// Stage P3 decision of the directory slice: result, row update and side effects
module rpf_dir_decide
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic      i_clk,  // assertions only
    input  logic      i_rst_n,  // assertions only
    input  logic      i_valid,
    input  dir_op_t   i_op,
    input  lookup_t   i_lookup,
    input  logic      i_quarantined,
    input  logic      i_slot_avail,
    output decision_t o_decision
);

  // OPERATION FIELDS
  /* verilator lint_off UNUSEDSIGNAL */
  // The retry mark of a snoop lookup only ranks it at P0.
  dir_op_t op;
  /* verilator lint_on UNUSEDSIGNAL */
  gidx_t   gidx;
  set_t    set;
  tag_t    tag;

  assign op   = i_op;
  assign gidx = gidx_of_granule(op.granule);
  assign set  = set_of_region(region_of_granule(op.granule));
  assign tag  = tag_of_region(region_of_granule(op.granule));

  // HIT WAY
  way_t  hit_way;
  logic  hit_any;
  tag_t  hit_tag;
  gvec_t hit_gstates;
  logic  hit_ue;

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_hit (
      .i_vec  (i_lookup.hit),
      .o_idx  (hit_way),
      .o_valid(hit_any)
  );

  // The hit vector is one-hot, so the fields of the hit way are gathered without the index.
  count_t hit_count;
  count_t hit_count_up;
  count_t hit_count_down;

  gstate_e hit_gs;
  logic    hit_others;

  always_comb begin
    logic [1:0] gs_bits;
    hit_tag = '0;
    hit_gstates = '0;
    hit_count = '0;
    gs_bits = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      hit_tag |= i_lookup.hit[way] ? i_lookup.entries[way].tag : '0;
      hit_gstates |= i_lookup.hit[way] ? i_lookup.entries[way].gstates : '0;
      hit_count |= i_lookup.hit[way] ? i_lookup.counts[way] : '0;
      gs_bits |= i_lookup.hit[way] ? i_lookup.gs[way] : '0;
    end
    hit_gs = gstate_e'(gs_bits);
  end

  assign hit_others = |(i_lookup.hit & i_lookup.others);

  assign hit_count_up = hit_count + 1'b1;
  assign hit_count_down = hit_count - 1'b1;
  assign hit_ue = |(i_lookup.hit & i_lookup.ue);

  // VIEW OF THE GRANULE
  // An uncorrectable way, and a miss in a quarantined set, count as all granules unique and are
  // never written.
  logic    normal_hit;
  logic    unknown;
  gstate_e dir_gs;
  logic    recall;
  logic    recall_live;
  gstate_e recall_gs;
  logic    upgrade;
  logic    invalidating;
  logic    set_dirty;
  logic    snoop_forward;

  assign normal_hit = hit_any && !hit_ue;
  assign unknown = hit_ue || (i_quarantined && !hit_any);
  assign dir_gs = unknown ? GS_U : (hit_any ? hit_gs : GS_I);
  assign recall = i_lookup.rcl.hit;
  assign recall_live = i_lookup.rcl.live;
  assign recall_gs = i_lookup.rcl.gstate;
  assign upgrade = i_lookup.trk.upgrade_unsent || i_lookup.trk.upgrade_at_home;
  assign invalidating = (op.snp_op == FSNP_UNIQUE) || (op.snp_op == FSNP_CLEAN_INVALID);
  assign set_dirty = (i_lookup.ce != '0) || (i_lookup.ue != '0) || i_lookup.corrected_ahead;

  // A quarantined set forwards every snoop, a hit in a sound way included. A recall entry that
  // still holds the granule forwards too, because a snoop that found its message issued waits
  // above. The recall engine holds the message until the snoop's outcome is applied.
  assign snoop_forward = unknown || i_quarantined || (recall && i_lookup.rcl.ue)
      || (recall && recall_gs != GS_I) || (normal_hit && dir_gs != GS_I);

  // VICTIM
  dir_entry_t victim_entry;

  assign victim_entry = i_lookup.entries[i_lookup.victim];

  // DECISION
  dir_res_e    res;
  ssnp_op_e    fwd_op;
  line_id_t    line;
  write_kind_e write;
  gstate_e     new_gs;
  logic        touch;
  logic        trk_cmd_valid;
  trk_cmd_t    trk_cmd;
  logic        alloc_valid;
  logic        rcl_cmd_valid;
  rcl_cmd_e    rcl_cmd;
  logic        atm_cmd_valid;
  atm_cmd_e    atm_cmd;
  logic        granule_recall;  // an atomic or acquisition recalls its granule alone
  logic        atm_held;
  logic        slice_request;

  assign atm_held = i_lookup.atm.held;
  assign slice_request = op.req inside {DREQ_READ_SHARED, DREQ_READ_UNIQUE, DREQ_CLEAN_UNIQUE,
                                        DREQ_WRITEBACK, DREQ_EVICT};

  always_comb begin
    res = DRES_DONE;
    fwd_op = SSNP_SHARED;
    line = '0;
    write = WR_NONE;
    new_gs = GS_I;
    touch = 1'b0;
    trk_cmd_valid = 1'b0;
    trk_cmd = '{cmd: TCMD_MARK_LOST, entry: i_lookup.trk.upgrade_entry};
    alloc_valid = 1'b0;
    rcl_cmd_valid = 1'b0;
    rcl_cmd = RCMD_GONE_CLEAN;
    atm_cmd_valid = 1'b0;
    atm_cmd = ACMD_SNOOP;
    granule_recall = 1'b0;

    unique case (op.opc)
      DOP_SNP_LOOKUP: begin
        // An atomic line finishes its operation in progress and is copied out before the snoop
        // takes it, so the first lookup waits.
        if (atm_held) begin
          atm_cmd_valid = 1'b1;
          if (i_lookup.atm.surrendered) begin
            res = DRES_TAKE_DATA;
            line = i_lookup.atm.data_line;
            atm_cmd = ACMD_TAKEN;
          end else begin
            res = DRES_WAIT;
          end
        end else if (i_lookup.trk.wb_claimed) begin
          res = DRES_TAKE_DATA;
          line = i_lookup.trk.wb_line;
          trk_cmd_valid = 1'b1;
          trk_cmd = '{cmd: TCMD_WB_TAKEN, entry: i_lookup.trk.wb_entry};
        end else if (recall && i_lookup.rcl.claimed) begin
          res = DRES_TAKE_DATA;
          line = i_lookup.rcl.claim_line;
          rcl_cmd_valid = 1'b1;
          rcl_cmd = RCMD_TAKEN;
        end else if (recall && (i_lookup.rcl.orphan || i_lookup.rcl.msg_sent)) begin
          res = DRES_WAIT;
        end else if (snoop_forward && i_lookup.trk.rsp_unaccepted) begin
          // CompAck leaves at the hand-off of the response, so the home may snoop before the slice
          // has the response. The snoop waits for it, or the slice would answer from stale state.
          res = DRES_HOLD_RSP;
        end else if (snoop_forward) begin
          res = DRES_FORWARD;
          fwd_op = slice_snoop_of(op.snp_op);
          trk_cmd_valid = invalidating && upgrade;
        end else begin
          res = DRES_ANSWER_DIR;
        end
      end

      DOP_SNP_OUTCOME: begin
        // A recall entry holding the granule takes the outcome. After an answer of S the dirty
        // data, if any, has gone to the home, so a writeback checked later must not send it again.
        if (recall_live && !i_lookup.rcl.claimed && (op.state < recall_gs)) begin
          if (i_lookup.rcl_fresh) begin
            res = DRES_REPLAY;
          end else begin
            rcl_cmd_valid = 1'b1;
            rcl_cmd = (op.state == GS_I) ? RCMD_GONE_CLEAN : RCMD_SET_SHARED;
          end
        end
        if (res == DRES_DONE && normal_hit && dir_gs != GS_I) begin
          write  = WR_STATE;
          new_gs = op.state;
        end
        // The upgrade is marked lost on a replay too, because the slice already holds I.
        trk_cmd_valid = (op.state == GS_I) && upgrade;

        // The slice's dirty answer goes to the home, so a writeback that claimed the same data
        // sends it marked invalid. The home holds that writeback back until this snoop is done.
        if (op.dirty && i_lookup.trk.wb_claimed) begin
          trk_cmd_valid = 1'b1;
          trk_cmd = '{cmd: TCMD_WB_SUPERSEDED, entry: i_lookup.trk.wb_entry};
        end
      end

      DOP_CHECK: begin
        unique case (op.req)
          // The granule alone is recalled and the rest of the region stays in service. Any
          // recall or claim on the granule makes the check wait, so a granule entry never meets
          // another entry's message for its granule. The acquisition checks again afterwards.
          DREQ_ATOMIC_ACQ, DREQ_ATOMIC_FAR: begin
            if (recall || unknown) begin
              res = DRES_WAIT;
            end else if (normal_hit && dir_gs != GS_I) begin
              res = DRES_WAIT;
              write = WR_STATE;
              new_gs = GS_I;
              alloc_valid = 1'b1;
              granule_recall = 1'b1;
            end
          end
          DREQ_CLEAN_UNIQUE: begin
            if ((recall && (recall_gs != GS_I || i_lookup.rcl.orphan))
                || !(normal_hit && dir_gs == GS_S)) begin
              res = DRES_CONVERT;
            end
          end
          DREQ_WRITEBACK: begin
            if (i_lookup.snp_fwd) begin
              res = DRES_WAIT;
            end else if (recall_live && recall_gs == GS_U && !i_lookup.rcl.claimed
                && !i_lookup.rcl.orphan) begin
              // Under error recovery U is only assumed, and a snoop may have taken the data
              // before the error. The check waits for the slice's answer to the recall instead.
              if (i_lookup.rcl_fresh || i_lookup.rcl.ue) begin
                res = DRES_WAIT;
              end else begin
                rcl_cmd_valid = 1'b1;
                rcl_cmd = RCMD_CLAIM_BY_WB;
              end
            end else if (normal_hit && dir_gs == GS_U) begin
              write  = WR_STATE;
              new_gs = GS_I;
            end else if (recall_live && recall_gs == GS_S && !i_lookup.rcl.claimed) begin
              // A snoop took the data and left the granule S. The slice holds nothing once the
              // writeback completes, so the recall sends it no message, as for an Evict.
              if (i_lookup.rcl_fresh) begin
                res = DRES_WAIT;
              end else begin
                res = DRES_WB_TAKEN;
                rcl_cmd_valid = 1'b1;
                rcl_cmd = RCMD_GONE_CLEAN;
              end
            end else if (hit_ue && !recall) begin
              res = DRES_WAIT;
            end else if (i_lookup.trk.wb_unacked) begin
              // A claimed writeback past its DBIDResp carries this data to the home. The check
              // waits for its Comp, so the write is not counted as performed before the home has it.
              res = DRES_WAIT;
            end else if (!(i_quarantined && !hit_any)) begin
              res = DRES_WB_TAKEN;
              if (normal_hit && dir_gs == GS_S) begin
                write  = WR_STATE;
                new_gs = GS_I;
              end
              // The recall's claim, held or on its way to the tracker, carries the data on, so
              // the writeback's fence stamp goes with it. A claim that a snoop took at P3 in the
              // cycle before still hits here without its claimed, leaving and orphan flags, and
              // the stamp must not go to its line, because the SnpRespData carries the data.
              if (recall && (i_lookup.rcl.claimed || i_lookup.rcl.leaving || i_lookup.rcl.orphan))
              begin
                trk_cmd_valid = 1'b1;
                trk_cmd = '{cmd: TCMD_WB_INHERITED, entry: op.tag[TRK_ID_W-1:0]};
                line = i_lookup.rcl.claim_line;
              end else if (i_lookup.trk.wb_claimed) begin
                // A claim already handed to the tracker shows in its lookup. The chain holds back
                // every other slice writeback of the granule, so this can only be that claim.
                trk_cmd_valid = 1'b1;
                trk_cmd = '{cmd: TCMD_WB_INHERITED, entry: op.tag[TRK_ID_W-1:0]};
                line = i_lookup.trk.wb_line;
              end
            end
          end
          DREQ_EVICT: begin
            res = DRES_EVICT_DONE;
            if (i_lookup.snp_fwd) begin
              res = DRES_WAIT;
            end else if (normal_hit && dir_gs != GS_I) begin
              write  = WR_STATE;
              new_gs = GS_I;
            end else if (recall_live && recall_gs != GS_I && !i_lookup.rcl.claimed) begin
              if (i_lookup.rcl_fresh) begin
                res = DRES_WAIT;
              end else begin
                rcl_cmd_valid = 1'b1;
                rcl_cmd = RCMD_GONE_CLEAN;
              end
            end else if (hit_ue && !recall) begin
              res = DRES_WAIT;
            end
          end
          default: begin
            if (recall && (i_lookup.rcl.claimed || i_lookup.rcl.orphan || i_lookup.rcl.msg_sent))
            begin
              res = DRES_WAIT;
            end
          end
        endcase
        // A slice request for a granule the atomic unit holds waits behind the unit's writeback.
        if (slice_request && atm_held) begin
          res = DRES_WAIT;
          write = WR_NONE;
          rcl_cmd_valid = 1'b0;
          atm_cmd_valid = 1'b1;
          atm_cmd = ACMD_WRITEBACK;
        end
      end

      DOP_COMPLETE: begin
        if (op.req inside {DREQ_READ_SHARED, DREQ_READ_UNIQUE, DREQ_CLEAN_UNIQUE}) begin
          if (recall) begin
            // A claim without its entry has no entry to complete into, so the update waits
            // until the claim is handed to the tracker.
            if (op.req != DREQ_CLEAN_UNIQUE || i_lookup.rcl_fresh || !recall_live
                || i_lookup.rcl.orphan) begin
              res = DRES_REPLAY;
            end else begin
              rcl_cmd_valid = 1'b1;
              rcl_cmd = RCMD_SET_UNIQUE;
            end
          end else if (hit_ue) begin
            res = DRES_REPLAY;
          end else if (normal_hit) begin
            write  = WR_STATE;
            new_gs = op.state;
            touch  = 1'b1;
          end else if (i_quarantined) begin
            res = DRES_DONE;
          end else if (set_dirty) begin
            // The victim was chosen on raw counts. A row being corrected replays once to choose
            // again on clean data, and a row with an uncorrectable way replays until its release.
            res = DRES_REPLAY;
          end else begin
            write = WR_ALLOC;
            touch = 1'b1;
            alloc_valid = victim_entry.valid;
          end
        end
      end

      DOP_RCL_OUTCOME: begin
        rcl_cmd_valid = 1'b1;
        if (!op.dirty) begin
          rcl_cmd = RCMD_GONE_CLEAN;
        end else if (recall_gs == GS_U && !i_lookup.rcl.claimed && !i_lookup.rcl.orphan
            && !i_lookup.trk.wb_claimed) begin
          rcl_cmd = RCMD_CLAIM;
        end else begin
          rcl_cmd = RCMD_DISCARD;
        end
      end

      DOP_RCL_RELEASE: begin
        rcl_cmd_valid = 1'b1;
        rcl_cmd = RCMD_RELEASE;
        if (hit_ue) begin
          write = WR_CLEAR;
        end
      end

      default: begin
      end
    endcase
  end

  // ROW UPDATE
  gvec_t      updated;
  dir_entry_t target_entry;
  way_t       target;
  count_t     target_count;

  assign updated = gstate_set(hit_gstates, gidx, new_gs);

  always_comb begin
    target = hit_way;
    target_entry = '{valid: 1'b0, tag: hit_tag, gstates: '0};
    target_count = '0;
    unique case (write)
      WR_STATE: begin
        // The way stays valid while any granule is present, the op's or another.
        target_entry = '{valid: (new_gs != GS_I) || hit_others, tag: hit_tag, gstates: updated};
        if (!target_entry.valid) begin
          target_count = '0;
        end else if ((new_gs != GS_I) == (dir_gs != GS_I)) begin
          target_count = hit_count;
        end else begin
          target_count = (new_gs != GS_I) ? hit_count_up : hit_count_down;
        end
      end
      WR_ALLOC: begin
        target = i_lookup.victim;
        target_entry = '{valid: 1'b1, tag: tag, gstates: gstate_set('0, gidx, op.state)};
        target_count = count_t'(op.state != GS_I);
      end
      default: begin
      end
    endcase
  end

  // OUTPUT
  logic    recall_own;
  rcl_id_t recall_entry;
  gstate_e seen_gs;

  assign recall_own = (op.opc == DOP_RCL_OUTCOME) || (op.opc == DOP_RCL_RELEASE);
  assign recall_entry = recall_own ? op.tag[RCL_ID_W-1:0] : i_lookup.rcl.entry;
  // A granule recall leaves the way valid with the granule I and keeps the state in its entry, so
  // the higher of the two states is reported. The encodings rise with the state.
  assign seen_gs = (recall && (recall_gs > dir_gs)) ? recall_gs : dir_gs;

  // A valid victim needs a recall slot. Without one the operation replays and writes nothing. The
  // slot input enters only here, at the end of the decision.
  logic slot_wait;

  assign slot_wait = i_valid && alloc_valid && !i_slot_avail;

  always_comb begin
    o_decision = '0;
    o_decision.res = '{
        opc: op.opc,
        tag: op.tag,
        res: (slot_wait && (op.opc != DOP_CHECK)) ? DRES_REPLAY : res,
        state: seen_gs,
        fwd_op: fwd_op,
        line: (op.opc == DOP_RCL_OUTCOME) ? op.line : line,
        ue: hit_ue || (recall && i_lookup.rcl.ue)
    };
    o_decision.write = (i_valid && !slot_wait) ? write : WR_NONE;
    o_decision.planned_write = i_valid ? write : WR_NONE;
    o_decision.target = target;
    o_decision.target_entry = target_entry;
    o_decision.target_count = target_count;
    o_decision.touch = i_valid && touch && !slot_wait;
    o_decision.planned_touch = i_valid && touch;
    o_decision.trk_cmd_valid = i_valid && trk_cmd_valid;
    o_decision.trk_cmd = trk_cmd;
    o_decision.alloc_valid = i_valid && alloc_valid && i_slot_avail;
    o_decision.planned_alloc = i_valid && alloc_valid;
    o_decision.slot_wait = slot_wait;
    o_decision.alloc = '{
        region: region_join(victim_entry.tag, set),
        way: i_lookup.victim,
        ue: 1'b0,
        single: 1'b0,
        gidx: '0,
        gstates: victim_entry.gstates
    };
    if (granule_recall) begin
      o_decision.alloc = '{
          region: region_of_granule(op.granule),
          way: hit_way,
          ue: 1'b0,
          single: 1'b1,
          gidx: gidx,
          gstates: gstate_set('0, gidx, dir_gs)
      };
    end
    o_decision.atm_cmd_valid = i_valid && atm_cmd_valid;
    o_decision.atm_cmd = '{cmd: atm_cmd, granule: op.granule};
    o_decision.rcl_cmd_valid = i_valid && rcl_cmd_valid;
    o_decision.rcl_cmd = '{cmd: rcl_cmd, entry: recall_entry, granule: op.granule};
  end

  // ASSERTIONS
  // Checked at the clock edge after reset, because the stage's operation fields are not reset.
  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(o_decision.alloc_valid && !i_slot_avail));

  a_alloc_is_way_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(alloc_valid && !granule_recall && (write != WR_ALLOC || i_lookup.ce != '0)));

  a_granule_recall_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(granule_recall && (write != WR_STATE || !normal_hit || recall)));

  a_atm_cmd_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(atm_cmd_valid && (trk_cmd_valid || rcl_cmd_valid)));

  a_alloc_misses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(write == WR_ALLOC && hit_any));

  a_state_write_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(write == WR_STATE && !normal_hit));

  a_clear_hits_ue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(write == WR_CLEAR && !hit_ue));

  a_trk_rcl_cmd_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(trk_cmd_valid && rcl_cmd_valid && op.opc != DOP_SNP_OUTCOME));

endmodule
