// Directory slice stage P3 error handling: uncorrectable ways, quarantine and error reports
module rpf_dir_ras
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    // stages
    input  set_t             i_p2_set,
    // The stage, lookup, decision and RAS inputs are read only in part.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t           i_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  set_t             i_p3_set,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t          i_p3_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  syndrome_t        i_p3_syndrome   [NUM_WAYS],
    input  logic       [1:0] i_p3_codeword   [NUM_WAYS],
    input  way_mask_t        i_p3_fatal,
    /* verilator lint_off UNUSEDSIGNAL */
    input  decision_t        i_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_mask_t        i_target_mask,
    input  logic             i_rcl_slot_avail,
    output logic             o_quarantined,
    output logic             o_ue_handoff,
    // errors
    output err_event_t       o_err,
    output logic             o_evt_ce,
    output logic             o_evt_ue,
    output err_ext_t         o_err_ext,
    // RAS unit
    input  logic             i_scrub_ready,
    input  logic             i_inj_land,
    output dir_ras_t         o_ras,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ras_dir_t         i_ras
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic err_event_t way_error(err_type_e err, set_t set, way_t way, tag_t tag,
                                           logic [7:0] syndrome);
    return
    '{
        valid: 1'b1,
        err: err,
        unit: UNIT_DIR,
        addr: {region_join(tag, set), {REGION_OFFSET{1'b0}}},
        syndrome: ERR_SYNDROME_W'(syndrome),
        set: set,
        way: way
    }
    ;
  endfunction

  // QUARANTINE READ
  // The quarantine bit of the set is read at P2, with a set that P3 quarantines now merged in.
  logic [NUM_SETS-1:0] quarantine_r;
  logic                p3_quarantine_r;
  logic                new_fatal;

  always_ff @(posedge i_clk) begin
    p3_quarantine_r <= quarantine_r[i_p2_set] || (new_fatal && i_p3_set == i_p2_set);
  end

  assign o_quarantined = p3_quarantine_r || (i_p3_fatal != '0);

  // UNCORRECTABLE WAYS
  way_mask_t ue_known;
  logic      ue_full;
  way_mask_t ue_new;
  way_t      ue_new_way;
  logic      ue_new_valid;
  logic      ue_insert;
  logic      ue_pending;
  way_mask_t cleared;

  // Only a recall release clears a way, the uncorrectable way that it hits. This is taken from the
  // P3 registers directly, to keep the error report off the decision.
  assign cleared = (i_p3.op.opc == DOP_RCL_RELEASE) ? (i_p3_lookup.hit & i_p3_lookup.ue) : '0;
  assign ue_new = i_p3.valid ? (i_p3_lookup.ue & ~ue_known & ~cleared) : '0;
  assign ue_insert = ue_new_valid && !ue_full;

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_ue (
      .i_vec  (ue_new),
      .o_idx  (ue_new_way),
      .o_valid(ue_new_valid)
  );

  // A pending way goes to the recall engine in a cycle whose P3 allocates nothing.
  assign o_ue_handoff = ue_pending && i_rcl_slot_avail && !i_decision.planned_alloc;

  assign ue_known = i_ras.ue_known;
  assign ue_full = i_ras.ue_full;
  assign ue_pending = i_ras.ue_pending;

  assign o_ras.ue_lookup_set = i_p3_set;
  assign o_ras.ue_insert = ue_insert;
  assign o_ras.ue_insert_region = region_join(i_p3_lookup.entries[ue_new_way].tag, i_p3_set);
  assign o_ras.ue_insert_way = ue_new_way;
  assign o_ras.ue_handoff = o_ue_handoff;
  assign o_ras.ue_release = i_p3.valid && i_decision.planned_write == WR_CLEAR;
  assign o_ras.ue_release_set = i_p3_set;
  assign o_ras.ue_release_way = i_decision.target;
  assign o_ras.scrub_ready = i_scrub_ready;
  assign o_ras.inj_land = i_inj_land;

  // ERROR REPORTS
  way_t first_ce_way;
  logic first_ce_valid;
  way_t first_fatal_way;
  logic first_fatal_valid;
  logic ce_any;

  assign ce_any = i_p3.valid && first_ce_valid;

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_ce (
      .i_vec  (i_p3_lookup.ce),
      .o_idx  (first_ce_way),
      .o_valid(first_ce_valid)
  );

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_fatal (
      .i_vec  (i_p3_fatal),
      .o_idx  (first_fatal_way),
      .o_valid(first_fatal_valid)
  );

  // QUARANTINE
  assign new_fatal = i_p3.valid && first_fatal_valid && !p3_quarantine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarantine_r <= '0;
    end else if (new_fatal) begin
      quarantine_r[i_p3_set] <= 1'b1;
    end
  end

  always_comb begin
    if (new_fatal) begin
      o_err = way_error(ERR_DIR_FATAL, i_p3_set, first_fatal_way, '0,
                        i_p3_syndrome[first_fatal_way][7:0]);
      // A fatal way has no tag, so its report carries address zero rather than the set alone.
      o_err.addr = '0;
    end else if (ue_insert) begin
      o_err = way_error(
        ERR_DIR_UE,
        i_p3_set,
        ue_new_way,
        i_p3_lookup.entries[ue_new_way].tag,
        i_p3_syndrome[ue_new_way][7:0]
      );
    end else if (ce_any) begin
      o_err = way_error(
        ERR_DIR_CE,
        i_p3_set,
        first_ce_way,
        i_p3_lookup.entries[first_ce_way].tag,
        i_p3_syndrome[first_ce_way][7:0]
      );
    end else begin
      o_err = '0;
    end
  end

  assign o_evt_ce = ce_any;
  assign o_evt_ue = ue_insert;

  always_comb begin
    o_err_ext = '0;
    if (new_fatal) begin
      o_err_ext.syndrome_hi = i_p3_syndrome[first_fatal_way][15:8];
      o_err_ext.codeword = i_p3_codeword[first_fatal_way];
    end else if (ue_insert) begin
      o_err_ext.codeword = i_p3_codeword[ue_new_way];
    end else if (ce_any) begin
      o_err_ext.codeword = i_p3_codeword[first_ce_way];
    end
  end

  // ASSERTIONS
  a_quarantine_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p3.valid |-> p3_quarantine_r == quarantine_r[i_p3_set]);

  a_cleared_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p3.valid |-> cleared == ((i_decision.write == WR_CLEAR) ? i_target_mask : '0));

endmodule
