// Directory decision: snoop answers, snoop outcomes and every drop of a granule's state
module rpf_dir_decide_formal
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
(
    input logic    i_clk,
    input logic    i_valid,
    input dir_op_t i_op,
    input lookup_t i_lookup,
    input logic    i_quarantined,
    input logic    i_slot_avail
);

  decision_t decision;

  rpf_dir_decide u_decide (
      .i_clk        (i_clk),
      .i_rst_n      (1'b1),
      .i_valid      (i_valid),
      .i_op         (i_op),
      .i_lookup     (i_lookup),
      .i_quarantined(i_quarantined),
      .i_slot_avail (i_slot_avail),
      .o_decision   (decision)
  );

  function automatic logic [1:0] rank(gstate_e state);
    return (state == GS_I) ? 2'd0 : ((state == GS_S) ? 2'd1 : 2'd2);
  endfunction

  // LOOKUP AS THE VIEW BUILDS IT
  // The hit vector is one-hot or empty and names a valid way. Each way's state of the granule and
  // its other-granules flag are read from that way's own states.
  gidx_t gidx;
  logic  lookup_ok;

  assign gidx = gidx_of_granule(i_op.granule);

  always_comb begin
    lookup_ok = ((i_lookup.hit & (i_lookup.hit - 1'b1)) == '0);
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (i_lookup.hit[way] && !i_lookup.entries[way].valid) lookup_ok = 1'b0;
      if (i_lookup.gs[way] != gstate_at(i_lookup.entries[way].gstates, gidx)) lookup_ok = 1'b0;
      if (i_lookup.others[way] != |gstate_set(i_lookup.entries[way].gstates, gidx, GS_I)) begin
        lookup_ok = 1'b0;
      end
    end
  end

  // A slice answers a snoop with I or S only.
  logic env_ok;

  assign env_ok = lookup_ok && !((i_op.opc == DOP_SNP_OUTCOME) && (rank(i_op.state) > 2'd1));

  // MODEL OF WHAT A SLICE MAY HOLD
  // An uncorrectable hit way and a miss in a quarantined set hide the state, so a slice may hold
  // the granule. So may it under a recall entry that still has it, or whose state is lost. An
  // atomic line or a claim on the data also keeps the answer from the directory.
  logic    row_hit;
  logic    row_ue;
  gstate_e row_state;
  logic    slice_may_hold;
  logic    data_elsewhere;

  always_comb begin
    row_hit = 1'b0;
    row_ue = 1'b0;
    row_state = GS_I;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (i_lookup.hit[way]) begin
        row_hit = 1'b1;
        row_ue = i_lookup.ue[way];
        row_state = gstate_at(i_lookup.entries[way].gstates, gidx);
      end
    end
  end

  assign slice_may_hold = row_ue || (i_quarantined && !row_hit) || (row_hit && row_state != GS_I)
      || (i_lookup.rcl.hit && (i_lookup.rcl.ue || i_lookup.rcl.gstate != GS_I));
  assign data_elsewhere = i_lookup.atm.held || i_lookup.trk.wb_claimed
      || (i_lookup.rcl.hit && (i_lookup.rcl.claimed || i_lookup.rcl.orphan));

  // SNOOP LOOKUP
  logic lookup_op;
  logic answer_ok;
  logic forward_ok;
  logic lookup_write_ok;

  assign lookup_op = i_valid && (i_op.opc == DOP_SNP_LOOKUP);
  assign answer_ok = !lookup_op || (decision.res.res != DRES_ANSWER_DIR)
      || (!slice_may_hold && !data_elsewhere && decision.res.state == GS_I);

  always_comb begin
    forward_ok = 1'b1;
    if (lookup_op && decision.res.res == DRES_FORWARD) begin
      unique case (i_op.snp_op)
        FSNP_UNIQUE:        forward_ok = decision.res.fwd_op == SSNP_UNIQUE;
        FSNP_CLEAN_INVALID: forward_ok = decision.res.fwd_op == SSNP_CLEAN_INVALID;
        default:            forward_ok = decision.res.fwd_op == SSNP_SHARED;
      endcase
    end
  end

  assign lookup_write_ok = !lookup_op || ((decision.write == WR_NONE) && !decision.alloc_valid);

  // A forwarded snoop reports U, or a lost state, wherever the slice may hold the data dirty, so
  // its answer gets a line.
  logic may_be_dirty;
  logic forward_line_ok;

  assign may_be_dirty = row_ue || (i_quarantined && !row_hit) || (row_hit && row_state == GS_U)
      || (i_lookup.rcl.hit && (i_lookup.rcl.ue || i_lookup.rcl.gstate == GS_U));
  assign forward_line_ok = !lookup_op || (decision.res.res != DRES_FORWARD) || !may_be_dirty
      || (rank(decision.res.state) == 2'd2) || decision.res.ue;

  // WRITEBACK CHECK
  // A writeback that completes leaves its granule I in a sound way, whether it was found U or S.
  logic wb_done;
  logic wb_clear_ok;

  assign wb_done = i_valid && (i_op.opc == DOP_CHECK) && (i_op.req == DREQ_WRITEBACK)
      && (decision.res.res inside {DRES_DONE, DRES_WB_TAKEN});
  assign wb_clear_ok = !wb_done || !row_hit || row_ue || (row_state == GS_I) || i_lookup.rcl.hit
      || i_lookup.rcl.live || ((decision.write == WR_STATE) && i_lookup.hit[decision.target]
      && (!decision.target_entry.valid
      || (gstate_at(decision.target_entry.gstates, gidx) == GS_I)));

  // ROW WRITE, GRANULE BY GRANULE
  // The old state of a granule is that of the written way was the operation, all U for an
  // uncorrectable way. The new state is that of the written entry, all I once it is invalid.
  way_t       target;
  dir_entry_t old_entry;
  logic       old_ue;
  logic       written;
  logic       handed;
  logic       handed_single;
  logic       drop_own;
  logic       drop_any;
  logic       drop_grant;
  logic       drop_ok;
  logic       grant_ok;
  logic       outcome_ok;

  assign target = decision.target;
  assign old_entry = i_lookup.entries[target];
  assign old_ue = i_lookup.ue[target];
  assign written = decision.write != WR_NONE;

  // A region taken by a recall entry keeps its states in the entry.
  assign handed = decision.alloc_valid && (decision.alloc.way == target)
      && (decision.alloc.gstates == old_entry.gstates);

  // A granule recall takes the one granule with its state, and the way keeps the rest.
  assign handed_single = decision.alloc_valid && decision.alloc.single
      && (decision.alloc.way == target) && (decision.alloc.gidx == gidx)
      && (decision.alloc.gstates == gstate_set('0, gidx, gstate_at(old_entry.gstates, gidx)));

  // Operations that may lower the granule they name, and those that may lower the whole way
  assign drop_own = (i_op.opc == DOP_SNP_OUTCOME) || ((i_op.opc == DOP_CHECK)
      && ((i_op.req == DREQ_WRITEBACK) || (i_op.req == DREQ_EVICT)));
  assign drop_grant = i_op.opc == DOP_COMPLETE;
  assign drop_any = (i_op.opc == DOP_RCL_RELEASE) || handed;

  always_comb begin
    drop_ok = 1'b1;
    grant_ok = 1'b1;
    outcome_ok = 1'b1;
    for (int unsigned granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      gstate_e was;
      gstate_e now;
      was = old_ue ? GS_U : (old_entry.valid ? gstate_at(old_entry.gstates, gidx_t'(granule))
          : GS_I);
      now = decision.target_entry.valid ?
          gstate_at(decision.target_entry.gstates, gidx_t'(granule)) : GS_I;
      if (written && rank(now) < rank(was)
          && !(drop_any || ((drop_own || drop_grant || handed_single) && gidx_t'(granule) == gidx)))
      begin
        drop_ok = 1'b0;
      end
      if (i_valid && written && drop_grant && gidx_t'(granule) == gidx
          && rank(now) != rank(i_op.state)) begin
        grant_ok = 1'b0;
      end
      if (i_valid && written && i_op.opc == DOP_SNP_OUTCOME && gidx_t'(granule) == gidx
          && (rank(now) > rank(i_op.state) || rank(now) > rank(was))) begin
        outcome_ok = 1'b0;
      end
    end
  end

  // Recall commands that take the granule from the recall entry
  logic recall_drop_ok;

  assign recall_drop_ok = !decision.rcl_cmd_valid || !(decision.rcl_cmd.cmd inside {RCMD_GONE_CLEAN,
      RCMD_CLAIM, RCMD_CLAIM_BY_WB, RCMD_DISCARD}) || drop_own || (i_op.opc == DOP_RCL_OUTCOME);

  // PROPERTIES
  // Every input is free, so the proof covers every entry state and every command.
`ifdef FORMAL
  always_comb begin
    assume (env_ok);
    f_answer : assert (answer_ok);
    f_forward : assert (forward_ok);
    f_lookup_write : assert (lookup_write_ok);
    f_forward_line : assert (forward_line_ok);
    f_wb_clear : assert (wb_clear_ok);
    f_outcome : assert (outcome_ok);
    f_drop : assert (drop_ok);
    f_grant : assert (grant_ok);
    f_recall_drop : assert (recall_drop_ok);
  end
`else
  a_answer :
  assert property (@(posedge i_clk) env_ok |-> answer_ok);

  a_forward :
  assert property (@(posedge i_clk) env_ok |-> forward_ok);

  a_lookup_write :
  assert property (@(posedge i_clk) env_ok |-> lookup_write_ok);

  a_forward_line :
  assert property (@(posedge i_clk) env_ok |-> forward_line_ok);

  a_wb_clear :
  assert property (@(posedge i_clk) env_ok |-> wb_clear_ok);

  a_outcome :
  assert property (@(posedge i_clk) env_ok |-> outcome_ok);

  a_drop :
  assert property (@(posedge i_clk) env_ok |-> drop_ok);

  a_grant :
  assert property (@(posedge i_clk) env_ok |-> grant_ok);

  a_recall_drop :
  assert property (@(posedge i_clk) env_ok |-> recall_drop_ok);
`endif

endmodule
