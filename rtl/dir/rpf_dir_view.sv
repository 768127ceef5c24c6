// Directory slice stages P1 and P2: row merge, decode, victim and the table lookups
module rpf_dir_view
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    // stages, each read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t           i_p1,
    input  stage_t           i_p2,
    input  stage_t           i_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_t             i_ram_rdata,
    // P3 write and decision
    input  row_write_t       i_write_r,
    input  row_t             i_write_data,
    input  way_mask_t        i_p3_ways,
    input  way_mask_t        i_target_mask,
    input  dir_entry_t       i_write_entry    [NUM_WAYS],
    input  dir_entry_t       i_kept_entry     [NUM_WAYS],
    /* verilator lint_off UNUSEDSIGNAL */
    input  decision_t        i_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_rcl_alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rcl_alloc_t       i_rcl_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    // lookups of the other units' tables
    output granule_t         o_trk_cam_granule,
    input  trk_cam_t         i_trk_cam,
    output region_t          o_rcl_cam_region,
    output gidx_t            o_rcl_cam_gidx,
    input  rcl_cam_t         i_rcl_cam,
    output granule_t         o_atm_cam_granule,
    input  atm_cam_t         i_atm_cam,
    input  logic             i_snp_cam_fwd,
    // P3 registers
    output lookup_t          o_p3_lookup,
    output syndrome_t        o_p3_syndrome    [NUM_WAYS],
    output logic       [1:0] o_p3_codeword    [NUM_WAYS],
    output way_mask_t        o_p3_fatal
);

  // STAGE DECLARATIONS
  row_t                     p2_row_r;
  count_t                   p2_count_r     [NUM_WAYS];
  logic      [NUM_WAYS-1:0] p2_valid_raw_r;
  lookup_t                  p3_lookup_r;
  set_t                     p2_set;
  set_t                     p3_set;
  way_mask_t                planned_mask;

  assign p2_set = set_of_region(region_of_granule(i_p2.op.granule));
  assign p3_set = set_of_region(region_of_granule(i_p3.op.granule));

  // P1: RAW ROW AND COUNTS
  // The RAM read missed the write of the op three ahead, now in write_r, and the write that P3
  // makes in this cycle. Only write_r is merged ahead of the count. The P3 write goes into the row
  // for decoding, and P2 takes the counts of its ways from write_r, to keep the P3 decision off the
  // popcount.
  row_t                     p1_row_read;
  row_t                     p1_row;
  count_t                   p1_count      [NUM_WAYS];
  logic      [NUM_WAYS-1:0] p1_valid_raw;
  set_t                     p1_set;
  way_mask_t                p1_write_ways;
  way_mask_t                p1_p3_ways;

  assign p1_set = set_of_region(region_of_granule(i_p1.op.granule));
  assign p1_write_ways = (i_write_r.valid && i_write_r.set == p1_set) ? i_write_r.ways : '0;

  // No operation is in P1 during initialisation, so the merge takes the ways of P3 alone.
  assign p1_p3_ways = (p3_set == p1_set) ? i_p3_ways : '0;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_p1_merge
    localparam int unsigned LSB = way * WAY_CODE_W;

    assign p1_row_read[LSB+:WAY_CODE_W] = p1_write_ways[way] ? i_write_r.data[LSB+:WAY_CODE_W]
                                                             : i_ram_rdata[LSB+:WAY_CODE_W];
    assign p1_row[LSB+:WAY_CODE_W] = p1_p3_ways[way] ? i_write_data[LSB+:WAY_CODE_W]
                                                     : p1_row_read[LSB+:WAY_CODE_W];
    assign p1_count[way] = count_present(p1_row_read[LSB+STATE_LSB+:STATE_DATA_W]);
    assign p1_valid_raw[way] = p1_row[LSB+TAG0_LSB+VALID_BIT];
  end

  // P2: DECODE
  dir_entry_t                dec_entry        [NUM_WAYS];
  logic       [NUM_WAYS-1:0] dec_state_err;
  logic       [NUM_WAYS-1:0] dec_state_double;
  logic       [NUM_WAYS-1:0] dec_tag_err;
  logic       [NUM_WAYS-1:0] dec_fatal;
  syndrome_t                 dec_syndrome     [NUM_WAYS];
  logic       [         1:0] dec_codeword     [NUM_WAYS];

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_dec
    rpf_dir_way_dec u_way_dec (
        .i_code        (p2_row_r[way*WAY_CODE_W+:WAY_CODE_W]),
        .o_entry       (dec_entry[way]),
        .o_state_err   (dec_state_err[way]),
        .o_state_double(dec_state_double[way]),
        .o_tag_err     (dec_tag_err[way]),
        .o_fatal       (dec_fatal[way]),
        .o_syndrome    (dec_syndrome[way]),
        .o_codeword    (dec_codeword[way])
    );
  end

  // P2: COUNTS OF THE WRITE MISSED AT P1
  way_mask_t p2_write_ways;
  count_t    p2_count      [NUM_WAYS];

  assign p2_write_ways = (i_write_r.valid && i_write_r.set == p2_set) ? i_write_r.ways : '0;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_p2_count
    assign p2_count[way] = p2_write_ways[way] ? count_present(
        i_write_r.data[way*WAY_CODE_W+STATE_LSB+:STATE_DATA_W]
    ) : p2_count_r[way];
  end

  // P2: MERGE OF THE P3 WRITE
  // Ways that P3 writes now are taken from P3 as clean data, with the count of the updated way.
  logic       p3_same_set_r;
  logic       p3_same_set;
  dir_entry_t view_entry    [NUM_WAYS];
  count_t     view_count    [NUM_WAYS];
  syndrome_t  view_syndrome [NUM_WAYS];
  way_mask_t  view_fatal;
  way_mask_t  view_ue;
  way_mask_t  view_ce;
  way_mask_t  view_hit;
  key_t       row_key       [NUM_WAYS];
  key_t       planned_key   [NUM_WAYS];
  tag_t       p2_tag;

  always_ff @(posedge i_clk) begin
    p3_same_set_r <= p2_set == p1_set;
  end

  assign p2_tag = tag_of_region(region_of_granule(i_p2.op.granule));
  assign p3_same_set = i_p3.valid && p3_same_set_r;

  assign planned_mask = (i_decision.planned_write != WR_NONE) ? way_mask_t'(1) << i_decision.target
                                                            : '0;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      row_key[way] = {p2_valid_raw_r[way], p2_count[way]};
      planned_key[way] = row_key[way];
      if (p3_same_set && (p3_lookup_r.ce[way] || planned_mask[way])) begin
        planned_key[way] = {
          planned_mask[way] ? i_decision.target_entry.valid : i_kept_entry[way].valid,
          planned_mask[way] ? i_decision.target_count : p3_lookup_r.counts[way]
        };
      end

      if (p3_same_set && i_p3_ways[way]) begin
        view_entry[way] = i_write_entry[way];
        view_count[way] = i_target_mask[way] ? i_decision.target_count : p3_lookup_r.counts[way];
        view_syndrome[way] = '0;
        view_fatal[way] = 1'b0;
        view_ue[way] = 1'b0;
        view_ce[way] = 1'b0;
      end else begin
        view_entry[way] = dec_entry[way];
        view_count[way] = p2_count[way];
        view_syndrome[way] = dec_syndrome[way];
        view_fatal[way] = dec_fatal[way];
        view_ue[way] = dec_entry[way].valid && dec_state_double[way] && !dec_fatal[way];
        view_ce[way] = !dec_fatal[way] && !view_ue[way] && (dec_state_err[way] || dec_tag_err[way]);
      end
      view_hit[way] = view_entry[way].valid && !view_fatal[way] && view_entry[way].tag == p2_tag;
    end
  end

  // P2: VICTIM
  // The victim is chosen twice, with the planned P3 write and with the row as read. An allocation
  // at P3 that waits for a recall slot writes nothing (it has no corrected way either), so the slot
  // input only selects between the two at the end.
  plru_t plru_bits;
  plru_t plru_planned;
  way_t  planned_victim;
  way_t  row_victim;
  way_t  victim_way;

  rpf_plru u_plru (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_set     (p2_set),
      .o_rd_bits    (plru_bits),
      .i_touch_valid(i_decision.touch),
      .i_touch_set  (p3_set),
      .i_touch_way  (i_decision.target)
  );

  assign plru_planned = (p3_same_set && i_decision.planned_touch) ? plru_touch(
      plru_bits, i_decision.target
  ) : plru_bits;

  rpf_dir_victim u_victim (
      .i_key (planned_key),
      .i_plru(plru_planned),
      .o_way (planned_victim)
  );

  rpf_dir_victim u_row_victim (
      .i_key (row_key),
      .i_plru(plru_bits),
      .o_way (row_victim)
  );

  assign victim_way = i_decision.slot_wait ? row_victim : planned_victim;

  // P2: TABLE LOOKUPS AND THEIR MERGE
  // The tracker and recall engine apply P3's effects at the clock edge that ends P3, after they
  // answered this lookup, so those effects are merged here.
  trk_cam_t trk_merged;
  rcl_cam_t rcl_merged;
  logic     rcl_fresh;
  logic     p3_same_granule;
  logic     p3_check_done;

  assign o_trk_cam_granule = i_p2.op.granule;
  assign o_rcl_cam_region = region_of_granule(i_p2.op.granule);
  assign o_rcl_cam_gidx = gidx_of_granule(i_p2.op.granule);

  assign p3_same_granule = i_p3.valid && (i_p3.op.granule == i_p2.op.granule);
  assign p3_check_done = i_p3.op.opc == DOP_CHECK && i_decision.res.res == DRES_DONE;

  always_comb begin
    trk_merged = i_trk_cam;
    if (p3_same_granule) begin
      if (p3_check_done && i_p3.op.req == DREQ_WRITEBACK) begin
        trk_merged.any = 1'b1;
        trk_merged.wb_claimed = 1'b1;
        trk_merged.wb_entry = i_p3.op.tag[TRK_ID_W-1:0];
        trk_merged.wb_line = i_p3.op.line;
      end
      if (p3_check_done && i_p3.op.req == DREQ_CLEAN_UNIQUE) begin
        trk_merged.any = 1'b1;
        trk_merged.upgrade_unsent = 1'b1;
        trk_merged.upgrade_at_home = 1'b0;
        trk_merged.upgrade_entry = i_p3.op.tag[TRK_ID_W-1:0];
      end
      if (i_p3.op.opc == DOP_COMPLETE && i_p3.op.req == DREQ_CLEAN_UNIQUE
          && i_decision.res.res == DRES_DONE) begin
        trk_merged.upgrade_unsent  = 1'b0;
        trk_merged.upgrade_at_home = 1'b0;
      end
      if (i_decision.trk_cmd_valid
          && i_decision.trk_cmd.cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}) begin
        trk_merged.wb_claimed = 1'b0;
      end
      if (i_decision.trk_cmd_valid && i_decision.trk_cmd.cmd == TCMD_MARK_LOST) begin
        trk_merged.upgrade_unsent  = 1'b0;
        trk_merged.upgrade_at_home = 1'b0;
      end
    end
  end

  // A claim of a released entry is keyed by granule and stays visible through an allocation or a
  // release of its region at P3. The two hits are merged apart, so that the release of one entry
  // never hides the other.
  rcl_cam_t rcl_hits;
  logic     rcl_alloc_here;
  logic     rcl_release_here;
  rcl_id_t  rcl_release_entry;
  logic     rcl_release_single;
  logic     rcl_release_region;
  logic     rcl_release_own;
  gstate_e  rcl_alloc_gs;
  region_t  p2_region;
  gidx_t    p2_gidx;
  region_t  rcl_cmd_region;

  assign p2_region = region_of_granule(i_p2.op.granule);
  assign p2_gidx = gidx_of_granule(i_p2.op.granule);
  assign rcl_alloc_gs = gstate_at(i_rcl_alloc.gstates, p2_gidx);
  assign rcl_alloc_here = i_rcl_alloc_valid && (i_rcl_alloc.region == p2_region) &&
      (!i_rcl_alloc.single || (i_rcl_alloc.gidx == p2_gidx));
  assign rcl_cmd_region = region_of_granule(i_decision.rcl_cmd.granule);
  assign rcl_release_here = i_decision.rcl_cmd_valid && (i_decision.rcl_cmd.cmd == RCMD_RELEASE) &&
      (rcl_cmd_region == p2_region);
  assign rcl_release_entry = i_decision.rcl_cmd.entry;

  assign rcl_release_single = rcl_release_here && i_rcl_cam.single.hit
      && (i_rcl_cam.single.entry == rcl_release_entry);
  assign rcl_release_region = rcl_release_here && i_rcl_cam.region.hit
      && (i_rcl_cam.region.entry == rcl_release_entry);

  // The claim belongs to the entry that describes the granule, its granule entry if any.
  assign rcl_release_own = i_rcl_cam.single.hit ? rcl_release_single : rcl_release_region;

  always_comb begin
    rcl_hits  = i_rcl_cam;
    rcl_fresh = 1'b0;
    if (rcl_alloc_here) begin
      if (i_rcl_alloc.single) begin
        rcl_hits.single = '{
            hit: 1'b1,
            entry: '0,
            gstate: rcl_alloc_gs,
            msg_sent: 1'b0,
            ue: 1'b0
        };
        rcl_fresh = 1'b1;
      end else begin
        // A region entry leaves a granule that a granule entry covers idle and I.
        rcl_hits.region = '{
            hit: 1'b1,
            entry: '0,
            gstate: i_rcl_cam.single.hit ? GS_I : rcl_alloc_gs,
            msg_sent: 1'b0,
            ue: i_rcl_alloc.ue
        };
        rcl_fresh = !i_rcl_cam.single.hit;
      end
    end

    // Hiding the claim here would let a snoop answer I from the directory while the recall line
    // still holds the dirty data. Every claim of the released entry is an orphan now.
    if (rcl_release_single) begin
      rcl_hits.single.hit = 1'b0;
    end
    if (rcl_release_region) begin
      rcl_hits.region.hit = 1'b0;
    end
    if (rcl_release_own) begin
      rcl_hits.orphan = i_rcl_cam.claimed || i_rcl_cam.leaving || i_rcl_cam.orphan;
    end

    rcl_merged = rcl_cam_combine(rcl_hits);

    if (i_decision.rcl_cmd_valid && p3_same_granule
        && (i_decision.rcl_cmd.cmd != RCMD_RELEASE)) begin
      unique case (i_decision.rcl_cmd.cmd)
        RCMD_GONE_CLEAN: begin
          rcl_merged.gstate = GS_I;
          if (i_p3.op.opc == DOP_RCL_OUTCOME) begin
            rcl_merged.msg_sent = 1'b0;
          end
        end
        RCMD_CLAIM: begin
          rcl_merged.gstate = GS_I;
          rcl_merged.claimed = 1'b1;
          rcl_merged.claim_line = i_p3.op.line;
          rcl_merged.msg_sent = 1'b0;
        end
        RCMD_CLAIM_BY_WB: rcl_merged.gstate = GS_I;
        RCMD_DISCARD: rcl_merged.msg_sent = 1'b0;
        RCMD_SET_UNIQUE: rcl_merged.gstate = GS_U;
        RCMD_SET_SHARED: rcl_merged.gstate = GS_S;
        RCMD_TAKEN: begin
          rcl_merged.claimed = 1'b0;
          rcl_merged.leaving = 1'b0;
          rcl_merged.orphan  = 1'b0;
        end
        default: begin
        end
      endcase
    end
  end

  // A snoop that takes an atomic line at P3 leaves it gone for the operation behind.
  atm_cam_t atm_merged;

  assign o_atm_cam_granule = i_p2.op.granule;

  always_comb begin
    atm_merged = i_atm_cam;
    if (p3_same_granule && i_decision.atm_cmd_valid && (i_decision.atm_cmd.cmd == ACMD_TAKEN)) begin
      atm_merged = '0;
    end
  end

  // P2: LOOKUP RESULT
  // The granule's state in every way is read out here, which keeps the granule select off P3.
  lookup_t lookup;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      lookup.entries[way] = view_entry[way];
      lookup.counts[way] = view_count[way];
      lookup.gs[way] = gstate_at(view_entry[way].gstates, p2_gidx);
      lookup.others[way] = |gstate_set(view_entry[way].gstates, p2_gidx, GS_I);
    end
    lookup.hit = view_hit;
    lookup.ue = view_ue;
    lookup.ce = view_ce;
    lookup.victim = victim_way;
    lookup.corrected_ahead = p3_same_set && (p3_lookup_r.ce != '0);
    lookup.trk = trk_merged;
    lookup.rcl = rcl_merged;
    lookup.rcl_fresh = rcl_fresh;
    lookup.atm = atm_merged;
    lookup.snp_fwd = i_snp_cam_fwd;
  end

  // STAGE REGISTERS
  // Datapath registers hold garbage while their stage is empty and need no reset.
  always_ff @(posedge i_clk) begin
    p2_row_r <= p1_row;
    p2_count_r <= p1_count;
    p2_valid_raw_r <= p1_valid_raw;
    p3_lookup_r <= lookup;
    o_p3_syndrome <= view_syndrome;
    o_p3_codeword <= dec_codeword;
    o_p3_fatal <= view_fatal;
  end

  assign o_p3_lookup = p3_lookup_r;

  // ASSERTIONS
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_checks
    // Checks the raw count against the decoded state, which holds only while the codeword keeps
    // its data in the low bits.
    a_raw_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2.valid && !(p3_same_set && i_p3_ways[way]) && !dec_state_err[way]
      |-> p2_count[way] == count_present(
        dec_entry[way].gstates
    ));
  end

endmodule
