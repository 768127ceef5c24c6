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
  assign scrub_set = i_ras.scrub_set;
  assign o_ras.scrub_ready = scrub_ready;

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
  stage_t                   p1_r;
  stage_t                   p2_r;
  stage_t                   p3_r;
  row_t                     p2_row_r;
  count_t                   p2_count_r     [NUM_WAYS];
  logic      [NUM_WAYS-1:0] p2_valid_raw_r;
  lookup_t                  p3_lookup_r;
  syndrome_t                p3_syndrome_r  [NUM_WAYS];
  logic      [         1:0] p3_codeword_r  [NUM_WAYS];
  way_mask_t                p3_fatal_r;
  set_t                     p2_set;
  set_t                     p3_set;
  decision_t                decision;
  way_mask_t                planned_mask;
  way_mask_t                target_mask;
  way_mask_t                p3_ways;
  way_mask_t                inj_force_mask;

  assign p2_set = set_of_region(region_of_granule(p2_r.op.granule));
  assign p3_set = set_of_region(region_of_granule(p3_r.op.granule));

  // P1: RAW ROW AND COUNTS
  // The RAM read missed the write of the op three ahead, now in write_r, and the write that P3
  // makes in this cycle. Only write_r is merged ahead of the count. The P3 write goes into the row
  // for decoding, and P2 takes the counts of its ways from write_r, to keep the P3 decision off the
  // popcount.
  row_write_t                write_r;
  row_t                      p1_row_read;
  row_t                      p1_row;
  count_t                    p1_count      [NUM_WAYS];
  logic       [NUM_WAYS-1:0] p1_valid_raw;
  set_t                      p1_set;
  way_mask_t                 p1_write_ways;
  way_mask_t                 p1_p3_ways;

  assign p1_set = set_of_region(region_of_granule(p1_r.op.granule));
  assign p1_write_ways = (write_r.valid && write_r.set == p1_set) ? write_r.ways : '0;

  // No operation is in P1 during initialisation, so the merge takes the ways of P3 alone.
  assign p1_p3_ways = (p3_set == p1_set) ? p3_ways : '0;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_p1_merge
    localparam int unsigned LSB = way * WAY_CODE_W;

    assign p1_row_read[LSB+:WAY_CODE_W] = p1_write_ways[way] ? write_r.data[LSB+:WAY_CODE_W]
                                                             : ram_rdata[LSB+:WAY_CODE_W];
    assign p1_row[LSB+:WAY_CODE_W] = p1_p3_ways[way] ? ram_write.data[LSB+:WAY_CODE_W]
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

  assign p2_write_ways = (write_r.valid && write_r.set == p2_set) ? write_r.ways : '0;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_p2_count
    assign p2_count[way] = p2_write_ways[way] ? count_present(
        write_r.data[way*WAY_CODE_W+STATE_LSB+:STATE_DATA_W]
    ) : p2_count_r[way];
  end

  // P2: MERGE OF THE P3 WRITE
  // Ways that P3 writes now are taken from P3 as clean data, with the count of the updated way.
  dir_entry_t write_entry   [NUM_WAYS];
  dir_entry_t kept_entry    [NUM_WAYS];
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

  assign p2_tag = tag_of_region(region_of_granule(p2_r.op.granule));
  assign p3_same_set = p3_r.valid && p3_same_set_r;

  assign planned_mask = (decision.planned_write != WR_NONE) ? way_mask_t'(1) << decision.target
                                                            : '0;
  assign target_mask = (decision.write != WR_NONE) ? way_mask_t'(1) << decision.target : '0;
  assign p3_ways = p3_r.valid ? (p3_lookup_r.ce | target_mask | inj_force_mask) : '0;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      row_key[way] = {p2_valid_raw_r[way], p2_count[way]};
      planned_key[way] = row_key[way];
      if (p3_same_set && (p3_lookup_r.ce[way] || planned_mask[way])) begin
        planned_key[way] = {
          planned_mask[way] ? decision.target_entry.valid : kept_entry[way].valid,
          planned_mask[way] ? decision.target_count : p3_lookup_r.counts[way]
        };
      end

      if (p3_same_set && p3_ways[way]) begin
        view_entry[way] = write_entry[way];
        view_count[way] = target_mask[way] ? decision.target_count : p3_lookup_r.counts[way];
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
      .i_touch_valid(decision.touch),
      .i_touch_set  (p3_set),
      .i_touch_way  (decision.target)
  );

  assign plru_planned = (p3_same_set && decision.planned_touch) ? plru_touch(
      plru_bits, decision.target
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

  assign victim_way = decision.slot_wait ? row_victim : planned_victim;

  // P2: TABLE LOOKUPS AND THEIR MERGE
  // The tracker and recall engine apply P3's effects at the clock edge that ends P3, after they
  // answered this lookup, so those effects are merged here.
  trk_cam_t trk_merged;
  rcl_cam_t rcl_merged;
  logic     rcl_fresh;
  logic     p3_same_granule;
  logic     p3_check_done;

  assign o_trk_cam_granule = p2_r.op.granule;
  assign o_rcl_cam_region = region_of_granule(p2_r.op.granule);
  assign o_rcl_cam_gidx = gidx_of_granule(p2_r.op.granule);

  assign p3_same_granule = p3_r.valid && (p3_r.op.granule == p2_r.op.granule);
  assign p3_check_done = p3_r.op.opc == DOP_CHECK && decision.res.res == DRES_DONE;

  always_comb begin
    trk_merged = i_trk_cam;
    if (p3_same_granule) begin
      if (p3_check_done && p3_r.op.req == DREQ_WRITEBACK) begin
        trk_merged.any = 1'b1;
        trk_merged.wb_claimed = 1'b1;
        trk_merged.wb_entry = p3_r.op.tag[TRK_ID_W-1:0];
        trk_merged.wb_line = p3_r.op.line;
      end
      if (p3_check_done && p3_r.op.req == DREQ_CLEAN_UNIQUE) begin
        trk_merged.any = 1'b1;
        trk_merged.upgrade_unsent = 1'b1;
        trk_merged.upgrade_at_home = 1'b0;
        trk_merged.upgrade_entry = p3_r.op.tag[TRK_ID_W-1:0];
      end
      if (p3_r.op.opc == DOP_COMPLETE && p3_r.op.req == DREQ_CLEAN_UNIQUE
          && decision.res.res == DRES_DONE) begin
        trk_merged.upgrade_unsent  = 1'b0;
        trk_merged.upgrade_at_home = 1'b0;
      end
      if (decision.trk_cmd_valid
          && decision.trk_cmd.cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}) begin
        trk_merged.wb_claimed = 1'b0;
      end
      if (decision.trk_cmd_valid && decision.trk_cmd.cmd == TCMD_MARK_LOST) begin
        trk_merged.upgrade_unsent  = 1'b0;
        trk_merged.upgrade_at_home = 1'b0;
      end
    end
  end

  // A claim of a released entry is keyed by granule and stays visible through an allocation or a
  // release of its region at P3.
  always_comb begin
    rcl_merged = i_rcl_cam;
    rcl_fresh  = 1'b0;
    if (o_rcl_alloc_valid && o_rcl_alloc.region == region_of_granule(p2_r.op.granule)) begin
      rcl_merged = '{
          hit: 1'b1,
          entry: '0,
          gstate: gstate_at(o_rcl_alloc.gstates, gidx_of_granule(p2_r.op.granule)),
          msg_sent: 1'b0,
          claimed: i_rcl_cam.claimed,
          claim_line: i_rcl_cam.claim_line,
          ue: o_rcl_alloc.ue,
          live: 1'b1
      };
      rcl_fresh = 1'b1;
    end
    if (decision.rcl_cmd_valid && region_of_granule(
            decision.rcl_cmd.granule
        ) == region_of_granule(
            p2_r.op.granule
        )) begin
      if (decision.rcl_cmd.cmd == RCMD_RELEASE) begin
        // Hiding the claim here would let a snoop answer I from the directory while the recall
        // line still holds the dirty data.
        rcl_merged = '{
            hit: i_rcl_cam.claimed,
            entry: '0,
            gstate: GS_I,
            msg_sent: 1'b0,
            claimed: i_rcl_cam.claimed,
            claim_line: i_rcl_cam.claim_line,
            ue: 1'b0,
            live: 1'b0
        };
        rcl_fresh = 1'b0;
      end else if (p3_same_granule) begin
        unique case (decision.rcl_cmd.cmd)
          RCMD_GONE_CLEAN: begin
            rcl_merged.gstate = GS_I;
            if (p3_r.op.opc == DOP_RCL_OUTCOME) begin
              rcl_merged.msg_sent = 1'b0;
            end
          end
          RCMD_CLAIM: begin
            rcl_merged.gstate = GS_I;
            rcl_merged.claimed = 1'b1;
            rcl_merged.claim_line = p3_r.op.line;
            rcl_merged.msg_sent = 1'b0;
          end
          RCMD_CLAIM_BY_WB: rcl_merged.gstate = GS_I;
          RCMD_DISCARD: rcl_merged.msg_sent = 1'b0;
          RCMD_SET_UNIQUE: rcl_merged.gstate = GS_U;
          RCMD_TAKEN: rcl_merged.claimed = 1'b0;
          default: begin
          end
        endcase
      end
    end
  end

  // A snoop that takes an atomic line at P3 leaves it gone for the operation behind.
  atm_cam_t atm_merged;

  assign o_atm_cam_granule = p2_r.op.granule;

  always_comb begin
    atm_merged = i_atm_cam;
    if (p3_same_granule && decision.atm_cmd_valid && (decision.atm_cmd.cmd == ACMD_TAKEN)) begin
      atm_merged = '0;
    end
  end

  // P2: LOOKUP RESULT
  // The granule's state in every way is read out here, which keeps the granule select off P3.
  lookup_t lookup;
  gidx_t   p2_gidx;

  assign p2_gidx = gidx_of_granule(p2_r.op.granule);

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
    p1_r.op <= issue.op;
    p2_r.src <= p1_r.src;
    p2_r.op <= p1_r.op;
    p2_row_r <= p1_row;
    p2_count_r <= p1_count;
    p2_valid_raw_r <= p1_valid_raw;
    p3_r.src <= p2_r.src;
    p3_r.op <= p2_r.op;
    p3_lookup_r <= lookup;
    p3_syndrome_r <= view_syndrome;
    p3_codeword_r <= dec_codeword;
    p3_fatal_r <= view_fatal;
  end

  // P3: DECISION
  // The quarantine bit of the set is read at P2, with a set that P3 quarantines now merged in.
  logic [NUM_SETS-1:0] quarantine_r;
  logic                p3_quarantine_r;
  logic                quarantined;
  logic                new_fatal;

  always_ff @(posedge i_clk) begin
    p3_quarantine_r <= quarantine_r[p2_set] || (new_fatal && p3_set == p2_set);
  end

  assign quarantined = p3_quarantine_r || (p3_fatal_r != '0);

  rpf_dir_decide u_decide (
      .i_valid      (p3_r.valid),
      .i_op         (p3_r.op),
      .i_lookup     (p3_lookup_r),
      .i_quarantined(quarantined),
      .i_slot_avail (i_rcl_slot_avail),
      .o_decision   (decision)
  );

  // P3: UNCORRECTABLE WAYS
  way_mask_t ue_known;
  logic      ue_full;
  way_mask_t ue_new;
  way_t      ue_new_way;
  logic      ue_new_valid;
  logic      ue_insert;
  logic      ue_pending;
  region_t   ue_pending_region;
  way_t      ue_pending_way;
  logic      ue_handoff;
  way_mask_t cleared;

  // Only a recall release clears a way, the uncorrectable way that it hits. This is taken from the
  // P3 registers directly, to keep the error report off the decision.
  assign cleared = (p3_r.op.opc == DOP_RCL_RELEASE) ? (p3_lookup_r.hit & p3_lookup_r.ue) : '0;
  assign ue_new = p3_r.valid ? (p3_lookup_r.ue & ~ue_known & ~cleared) : '0;
  assign ue_insert = ue_new_valid && !ue_full;

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_ue (
      .i_vec  (ue_new),
      .o_idx  (ue_new_way),
      .o_valid(ue_new_valid)
  );

  // A pending way goes to the recall engine in a cycle whose P3 allocates nothing.
  assign ue_handoff = ue_pending && i_rcl_slot_avail && !decision.planned_alloc;

  assign ue_known = i_ras.ue_known;
  assign ue_full = i_ras.ue_full;
  assign ue_pending = i_ras.ue_pending;
  assign ue_pending_region = i_ras.ue_pending_region;
  assign ue_pending_way = i_ras.ue_pending_way;

  assign o_ras.ue_lookup_set = p3_set;
  assign o_ras.ue_insert = ue_insert;
  assign o_ras.ue_insert_region = region_join(p3_lookup_r.entries[ue_new_way].tag, p3_set);
  assign o_ras.ue_insert_way = ue_new_way;
  assign o_ras.ue_handoff = ue_handoff;
  assign o_ras.ue_release = p3_r.valid && decision.planned_write == WR_CLEAR;
  assign o_ras.ue_release_set = p3_set;
  assign o_ras.ue_release_way = decision.target;

  // P3: ROW WRITE
  // A planned target that waits for a recall slot can still be written for a correction or an
  // injection, and then keeps its own entry. Both codewords are encoded ahead, so the slot input
  // only steers the last mux.
  way_code_t kept_code   [NUM_WAYS];
  way_code_t target_code;
  row_t      write_data;

  rpf_dir_way_enc u_target_enc (
      .i_entry(decision.target_entry),
      .o_code (target_code)
  );

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_write
    // An invalid way is written back with no present granule.
    always_comb begin
      kept_entry[way] = p3_lookup_r.entries[way];
      kept_entry[way].gstates = p3_lookup_r.entries[way].valid
          ? p3_lookup_r.entries[way].gstates : '0;
    end

    assign write_entry[way] = target_mask[way] ? decision.target_entry : kept_entry[way];

    rpf_dir_way_enc u_way_enc (
        .i_entry(kept_entry[way]),
        .o_code (kept_code[way])
    );

    assign write_data[way*WAY_CODE_W+:WAY_CODE_W] = target_mask[way] ? target_code
                                                                       : kept_code[way];
  end

  // P3: INJECTION
  // While armed, the first operation of any kind that reaches P3 in the set writes the chosen way
  // back with the mask applied. A way already uncorrectable is left alone, so its recovery is not
  // undone, and takes the flip at its next regular write.
  logic                         inj_armed_r;
  set_t                         inj_set_r;
  way_t                         inj_way_r;
  logic                         inj_tag_r;
  logic                         inj_second_r;
  logic      [STATE_CODE_W-1:0] inj_mask_r;
  logic                         inj_aimed;
  logic                         inj_hit;
  way_code_t                    inj_way_mask;
  logic                         inj_force;
  row_t                         inj_row_mask;
  way_mask_t                    write_ways;
  set_t                         write_set;

  assign write_ways = init_busy_r ? '1 : p3_ways;
  assign write_set  = init_busy_r ? init_set_r : p3_set;

  always_comb begin
    if (!inj_tag_r) begin
      inj_way_mask = way_code_t'(inj_mask_r) << STATE_LSB;
    end else if (!inj_second_r) begin
      inj_way_mask = way_code_t'(inj_mask_r[TAG_CODE_W-1:0]) << TAG0_LSB;
    end else begin
      inj_way_mask = way_code_t'(inj_mask_r[TAG_CODE_W-1:0]) << TAG1_LSB;
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_inj_mask
    assign inj_row_mask[way*WAY_CODE_W+:WAY_CODE_W] = (inj_way_r == way_t'(way)) ? inj_way_mask
                                                                                : '0;
  end
  assign inj_aimed = inj_armed_r && write_set == inj_set_r;
  assign inj_hit = inj_aimed && write_ways[inj_way_r];
  assign inj_force = p3_r.valid && inj_armed_r && p3_set == inj_set_r
      && !p3_lookup_r.ue[inj_way_r] && !p3_fatal_r[inj_way_r];
  assign inj_force_mask = inj_force ? way_mask_t'(1) << inj_way_r : '0;
  assign o_ras.inj_land = inj_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r <= 1'b0;
      inj_set_r <= '0;
      inj_way_r <= '0;
      inj_tag_r <= 1'b0;
      inj_second_r <= 1'b0;
      inj_mask_r <= '0;
    end else if (i_inj.valid && i_inj.dslice == dslice_id_t'(DSLICE)) begin
      inj_armed_r <= 1'b1;
      inj_set_r <= i_inj.set;
      inj_way_r <= i_inj.way;
      inj_tag_r <= i_inj.tag_copy;
      inj_second_r <= i_inj.second_copy;
      inj_mask_r <= i_inj.mask;
    end else if (inj_hit) begin
      inj_armed_r <= 1'b0;
    end
  end

  always_comb begin
    // Every P3 cycle is a write slot whose ways mask may be empty. The RAM enable then does not
    // wait for the decision.
    ram_write.valid = init_busy_r || p3_r.valid;
    ram_write.set   = write_set;
    ram_write.ways  = write_ways;
    // Initialisation writes zero rows, which decode as invalid ways with no error. The zeroing and
    // the flip are applied last, and the flip does not wait for the ways mask, which keeps the
    // P3 decision off the data. Data of a way outside the mask is never used.
    ram_write.data  = (init_busy_r ? '0 : write_data) ^ (inj_aimed ? inj_row_mask : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.valid <= 1'b0;
    end else begin
      write_r.valid <= ram_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    write_r.set  <= ram_write.set;
    write_r.ways <= ram_write.ways;
    write_r.data <= ram_write.data;
  end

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
          region: ue_pending_region,
          way: ue_pending_way,
          ue: 1'b1,
          gstates: all_unique()
      };
    end
  end

  // P3: ERROR REPORTS
  way_t first_ce_way;
  logic first_ce_valid;
  way_t first_fatal_way;
  logic first_fatal_valid;
  logic ce_any;

  assign ce_any = p3_r.valid && first_ce_valid;

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_ce (
      .i_vec  (p3_lookup_r.ce),
      .o_idx  (first_ce_way),
      .o_valid(first_ce_valid)
  );

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_fatal (
      .i_vec  (p3_fatal_r),
      .o_idx  (first_fatal_way),
      .o_valid(first_fatal_valid)
  );

  // P3: QUARANTINE
  assign new_fatal = p3_r.valid && first_fatal_valid && !p3_quarantine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarantine_r <= '0;
    end else if (new_fatal) begin
      quarantine_r[p3_set] <= 1'b1;
    end
  end

  always_comb begin
    if (new_fatal) begin
      o_err = way_error(ERR_DIR_FATAL, p3_set, first_fatal_way, '0,
                        p3_syndrome_r[first_fatal_way][7:0]);
    end else if (ue_insert) begin
      o_err = way_error(
        ERR_DIR_UE,
        p3_set,
        ue_new_way,
        p3_lookup_r.entries[ue_new_way].tag,
        p3_syndrome_r[ue_new_way][7:0]
      );
    end else if (ce_any) begin
      o_err = way_error(
        ERR_DIR_CE,
        p3_set,
        first_ce_way,
        p3_lookup_r.entries[first_ce_way].tag,
        p3_syndrome_r[first_ce_way][7:0]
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
      o_err_ext.syndrome_hi = p3_syndrome_r[first_fatal_way][15:8];
      o_err_ext.codeword = p3_codeword_r[first_fatal_way];
    end else if (ue_insert) begin
      o_err_ext.codeword = p3_codeword_r[ue_new_way];
    end else if (ce_any) begin
      o_err_ext.codeword = p3_codeword_r[first_ce_way];
    end
  end

  // ASSERTIONS
  // A way written beside the write target, for a correction or an injection, keeps its region.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_kept_checks
    a_side_write_keeps_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_r.valid && p3_ways[way] && !target_mask[way]
      |-> (write_entry[way].valid == p3_lookup_r.entries[way].valid)
          && (write_entry[way].tag == p3_lookup_r.entries[way].tag));
  end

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

  a_quarantine_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid |-> p3_quarantine_r == quarantine_r[p3_set]);

  a_cleared_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid |-> cleared == ((decision.write == WR_CLEAR) ? target_mask : '0));

  a_target_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(target_mask));

  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rcl_alloc_valid |-> i_rcl_slot_avail);

  a_alloc_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decision.alloc_valid && ue_handoff));

  a_no_ops_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_busy_r |-> !p3_r.valid && !issue.valid);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_checks
    a_valid_way_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_write.valid && !init_busy_r && ram_write.ways[way] && write_entry[way].valid
      |-> write_entry[way].gstates != '0);

    a_granule_state_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_r.valid |-> p3_lookup_r.gs[way] == gstate_at(
        p3_lookup_r.entries[way].gstates, gidx_of_granule(p3_r.op.granule)
    ) && p3_lookup_r.others[way] == |gstate_set(
        p3_lookup_r.entries[way].gstates, gidx_of_granule(p3_r.op.granule), GS_I
    ));

    // Checks the raw count against the decoded state, which holds only while the codeword keeps
    // its data in the low bits.
    a_raw_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_r.valid && !(p3_same_set && p3_ways[way]) && !dec_state_err[way]
      |-> p2_count[way] == count_present(
        dec_entry[way].gstates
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

  c_recall_meets_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_CLAIM_BY_WB));

  c_recall_claims_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_cmd_valid && (o_rcl_cmd.cmd == RCMD_CLAIM));

  c_recall_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rcl_alloc_valid);

  c_request_takes_atomic_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_atm_cmd_valid && (o_atm_cmd.cmd == ACMD_WRITEBACK));

  c_update_replayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_res_valid && (o_res.res == DRES_REPLAY));

endmodule
