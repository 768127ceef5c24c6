// Recall engine testbench with directory, slice, tracker, snoop-engine and line-buffer models
module tb_recall_engine;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::RCL_TIMERS_PER_PORT;

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned NREG = 320;  // recalls over the whole test
  localparam int unsigned P3_DELAY = 3;
  localparam int unsigned UE_BUDGET = 150;  // allocation to release of a UE region, in cycles
  localparam int unsigned WATCHDOG = 100000;
  localparam int NEVER = 1 << 30;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  cfg_t                   cfg;
  logic           [D-1:0] alloc_valid;
  rcl_alloc_t     [D-1:0] alloc;
  logic           [D-1:0] slot_avail;
  logic           [D-1:0] cmd_valid;
  rcl_cmd_t       [D-1:0] cmd;
  logic           [D-1:0] upd_valid;
  logic           [D-1:0] upd_ready;
  dir_op_t        [D-1:0] upd;
  logic           [D-1:0] rel_valid;
  logic           [D-1:0] rel_ready;
  dir_op_t        [D-1:0] rel;
  logic           [D-1:0] res_valid;
  dir_res_t       [D-1:0] res;
  region_t        [D-1:0] cam_region;
  gidx_t          [D-1:0] cam_gidx;
  rcl_cam_t       [D-1:0] cam_raw;
  rcl_cam_t       [D-1:0] cam;  // as the directory slice combines it
  logic                   msg_valid;
  logic                   msg_ready;
  slice_snp_t             msg;
  snp_msg_id_t            line_lookup_id;
  line_id_t               line_lookup_line;
  logic                   msg_rsp_valid;
  slice_snp_rsp_t         msg_rsp;
  logic                   trk_cam_valid;  // the tracker model answers every lookup
  granule_t               trk_cam_granule;
  trk_cam_t               trk_cam;
  logic                   trk_lost_valid;
  trk_id_t                trk_lost_entry;
  granule_t               snp_cam_granule;
  logic                   snp_cam_hit;
  logic                   lb_alloc_ready;
  line_id_t               lb_alloc_line;
  logic                   lb_alloc;
  logic                   lb_free_valid;
  line_id_t               lb_free_line;
  logic                   wb_valid;
  logic                   wb_ready;
  rcl_wb_t                wb;
  err_event_t             err;
  logic                   evt_recall;
  logic      [NUM_SLICES-1:0] pin_msg_valid;
  ssnp_t     [NUM_SLICES-1:0] pin_msg;
  logic      [NUM_SLICES-1:0] pin_rsp_valid;
  ssnp_rsp_t [NUM_SLICES-1:0] pin_rsp;
  logic                       lb_wr_valid;
  logic                       lb_wr_ready;
  lb_wr_t                     lb_wr;

  rpf_recall_engine u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_alloc_valid     (alloc_valid),
      .i_alloc           (alloc),
      .o_slot_avail      (slot_avail),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .o_dir_upd_valid   (upd_valid),
      .i_dir_upd_ready   (upd_ready),
      .o_dir_upd         (upd),
      .o_dir_rel_valid   (rel_valid),
      .i_dir_rel_ready   (rel_ready),
      .o_dir_rel         (rel),
      .i_dir_res_valid   (res_valid),
      .i_dir_res         (res),
      .i_cam_region      (cam_region),
      .i_cam_gidx        (cam_gidx),
      .o_cam             (cam_raw),
      .o_msg_valid       (msg_valid),
      .i_msg_ready       (msg_ready),
      .o_msg             (msg),
      .i_line_lookup_id  (line_lookup_id),
      .o_line_lookup_line(line_lookup_line),
      .i_msg_rsp_valid   (msg_rsp_valid),
      .i_msg_rsp         (msg_rsp),
      .o_trk_cam_valid   (trk_cam_valid),
      .o_trk_cam_granule (trk_cam_granule),
      .i_trk_cam         (trk_cam),
      .o_trk_lost_valid  (trk_lost_valid),
      .o_trk_lost_entry  (trk_lost_entry),
      .o_snp_cam_granule (snp_cam_granule),
      .i_snp_cam_hit     (snp_cam_hit),
      .i_lb_alloc_ready  (lb_alloc_ready),
      .i_lb_alloc_line   (lb_alloc_line),
      .o_lb_alloc        (lb_alloc),
      .o_lb_free_valid   (lb_free_valid),
      .o_lb_free_line    (lb_free_line),
      .o_wb_valid        (wb_valid),
      .i_wb_ready        (wb_ready),
      .o_wb              (wb),
      .o_err             (err),
      .o_evt_recall      (evt_recall),
      .i_pin_msg_valid   (pin_msg_valid),
      .i_pin_msg         (pin_msg),
      .i_pin_rsp_valid   (pin_rsp_valid),
      .i_pin_rsp         (pin_rsp),
      .o_lb_wr_valid     (lb_wr_valid),
      .i_lb_wr_ready     (lb_wr_ready),
      .o_lb_wr           (lb_wr)
  );

  always_comb begin
    for (int d = 0; d < D; d++) begin
      cam[d] = rcl_cam_combine(cam_raw[d]);
    end
  end

  // KNOBS
  int unsigned upd_ready_pct;
  int unsigned rel_ready_pct;
  int unsigned msg_ready_pct;
  int unsigned alloc_ready_pct;
  int unsigned wb_ready_pct;
  int unsigned slice_lat_max;
  int unsigned alloc_pct;
  int unsigned hold_pct;
  int unsigned foreign_pct;
  int unsigned taken_pct;
  int unsigned late_pct;  // answers held far past the recall timeout
  int unsigned wr_ready_pct;
  int unsigned single_pct;  // offers that are granule recalls
  int unsigned beside_pct;  // offers of a region recall beside a live granule recall

  // REGION MODEL
  // Hold windows are in cycles. A hold is active while cyc is at most its end.
  int cyc;
  int errors;
  int nreg;
  region_t rg[NREG];
  int rg_dslice[NREG];
  bit rg_ue[NREG];
  int rg_entry[NREG];
  int rg_alloc_cyc[NREG];
  int rg_rel_op_cyc[NREG];
  int rg_rel_cyc[NREG];  // cycle of the RCMD_RELEASE
  bit rg_active[NREG];
  bit rg_single[NREG];  // granule entry for rg_gidx alone
  int rg_gidx[NREG];
  int rg_beside[NREG];  // region recall: the granule recall it was allocated beside, or -1
  gstate_e g_state[NREG][G];  // state the entry should hold
  bit g_present[NREG][G];
  bit g_dirty[NREG][G];  // the slice answers with data
  int g_rsp_until[NREG][G];
  int g_home_until[NREG][G];
  int g_unsent_until[NREG][G];
  int g_snp_until[NREG][G];
  bit g_snp_gone[NREG][G];  // the snoop's outcome ends its window with RCMD_GONE_CLEAN
  int g_trk_entry[NREG][G];
  bit g_lost_seen[NREG][G];
  int g_set_unique_at[NREG][G];
  int g_foreign_at[NREG][G];
  rcl_cmd_e g_foreign_cmd[NREG][G];
  int g_msg_cyc[NREG][G];  // message transfer
  int g_msg_valid_cyc[NREG][G];  // first cycle the message is valid
  int g_ans_cyc[NREG][G];
  bit g_ans_dirty[NREG][G];
  line_id_t g_line[NREG][G];
  bit g_line_known[NREG][G];
  int g_finish_cyc[NREG][G];  // command that ended the granule
  bit g_outcome_flight[NREG][G];
  int g_outcomes[NREG][G];
  int g_claim_cyc[NREG][G];
  int g_claim_end[NREG][G];  // TAKEN or hand-off
  bit g_taken[NREG][G];
  bit g_handed[NREG][G];
  // Recall timeouts, from the pins as the crossbar shows them
  int g_pin_valid_cyc[NREG][G];
  int g_pin_ans_cyc[NREG][G];
  bit g_maybe_dirty[NREG][G];
  line_id_t g_rsv_line[NREG][G];
  bit g_rsv_known[NREG][G];
  bit g_fired[NREG][G];
  int g_fire_cyc[NREG][G];
  bit g_poisoned[NREG][G];
  int entry_owner[int];  // recall entry to region, while allocated

  // LINE BUFFER MODEL
  bit line_free[NUM_LINES];
  int lines_out;

  // PENDING DIRECTORY RESULTS
  typedef struct {
    int       due;
    dir_res_t res;
    rcl_cmd_t cmd;
    bit       has_cmd;
    bit       is_release;
    int       region;
    int       gidx;
    bit       dirty;
  } p3_t;
  p3_t p3_q[D][$];

  // SLICE ANSWERS
  // A message is valid at the pins a cycle or more after the crossbar takes it. An answer
  // reaches the pins first and is reported to the engine three cycles later.
  typedef struct {
    int due;
    int region;
    int gidx;
  } ans_t;
  ans_t ans_q[$];
  ans_t pin_q[$];
  ans_t rpt_q[$];
  int pin_last[NUM_SLICES];
  int port_held[NUM_SLICES];  // taken by the crossbar, answer not yet at the pins
  int rsp_region;
  int rsp_gidx;

  // RECALL TIMEOUT MODEL
  bit tmo_phase;
  int unsigned tmo_units;
  bit bucket_known;
  line_id_t bucket_line;
  bit alloc_prev;
  line_id_t alloc_line_prev;
  logic [1:0] poison_beats[NUM_LINES];
  int fires_clean;
  int fires_dirty;
  int late_discards;
  int fires_finished;  // timeouts of granules already finished
  int early_releases;  // releases ahead of a late answer

  // TAKEN CANDIDATES FROM THE LAST LOOKUP
  bit taken_cand[D];
  int taken_region[D];
  int taken_gidx[D];

  int messages;
  int evt_count;
  int claims_made;
  int claims_handed;
  int claims_taken;
  int ue_worst;
  int lost_marks;
  int set_uniques;
  int set_shareds;
  int late_answers;  // answers to discard after another op ended the granule
  int leaving_views;
  int beside_views;
  int beside_orphans;
  int released_claim_views;
  int live_claim_views;
  int window_region;  // region whose outcomes the directed case holds back, else -1
  int window_views;  // lookups of its answered granules while the outcomes wait
  int pending_claims[$];  // region * G + granule of claims not yet gone

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cyc, text);
    errors++;
  endfunction

  function automatic bit pct(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int region_index(region_t region);
    for (int r = 0; r < nreg; r++) begin
      if (rg[r] == region) return r;
    end
    return -1;
  endfunction

  // The recall that owns a granule: its granule recall, else the region recall of its region
  function automatic int record_of(granule_t granule);
    int wide;
    wide = -1;
    for (int r = 0; r < nreg; r++) begin
      if (rg[r] != region_of_granule(granule)) continue;
      if (rg_single[r] && rg_gidx[r] == int'(gidx_of_granule(granule))) return r;
      if (!rg_single[r]) wide = r;
    end
    return wide;
  endfunction

  // The region recall beside a granule recall, or -1
  function automatic int wide_of(int single);
    for (int r = 0; r < nreg; r++) begin
      if (!rg_single[r] && rg_beside[r] == single) return r;
    end
    return -1;
  endfunction

  function automatic bit live_at(int r, int when);
    return (r >= 0) && (rg_alloc_cyc[r] < when) && (rg_rel_cyc[r] >= when);
  endfunction

  // The entry a lookup names for a live recall the model has not yet named
  function automatic void name_entry(int r, int entry);
    if (rg_entry[r] >= 0) return;
    if (entry_owner.exists(entry)) fail("lookup names the entry of another recall");
    rg_entry[r] = entry;
    entry_owner[entry] = r;
  endfunction

  // A live recall on a directory slice whose entry the model has not yet seen, or -1
  function automatic int unnamed_on(int d);
    for (int r = 0; r < nreg; r++) begin
      if (rg_active[r] && rg_dslice[r] == d && rg_entry[r] < 0 && rg_alloc_cyc[r] < cyc) return r;
    end
    return -1;
  endfunction

  // Unique region for one directory slice
  function automatic region_t new_region(int dslice);
    region_t region;
    do begin
      region = region_t'({$urandom, $urandom});
    end while (dslice_of_region(
        region
    ) != dslice_id_t'(dslice) || region_index(
        region
    ) >= 0);
    return region;
  endfunction

  // COMBINATIONAL TRACKER AND SNOOP ENGINE LOOKUPS
  always_comb begin
    int r;
    int g;
    trk_cam = '0;
    r = record_of(trk_cam_granule);
    g = int'(gidx_of_granule(trk_cam_granule));
    if (r >= 0) begin
      trk_cam.any = 1'b1;
      trk_cam.rsp_unaccepted = (cyc <= g_rsp_until[r][g]);
      trk_cam.upgrade_at_home = (cyc <= g_home_until[r][g]);
      trk_cam.upgrade_unsent = (cyc <= g_unsent_until[r][g]);
      trk_cam.upgrade_entry = trk_id_t'(g_trk_entry[r][g]);
    end
  end

  // A snoop whose outcome ends or lowers its granule stays at the slice until that command is sent
  function automatic bit g_outcome_command(int r, int g);
    return g_snp_gone[r][g] || (g_foreign_cmd[r][g] == RCMD_SET_SHARED);
  endfunction

  always_comb begin
    int r;
    int g;
    snp_cam_hit = 1'b0;
    r = record_of(snp_cam_granule);
    g = int'(gidx_of_granule(snp_cam_granule));
    if (r >= 0) begin
      snp_cam_hit = (cyc <= g_snp_until[r][g]) ||
          (g_outcome_command(r, g) && (g_foreign_at[r][g] != NEVER));
    end
  end

  // Allocation at P3 happens only while the slot is available in that cycle
  logic [D-1:0] alloc_want;
  int           offer      [D];
  bit           ue_request;
  assign alloc_valid = alloc_want & slot_avail;

  // Directory P0: an outcome goes ahead of a release in the same slice
  logic [D-1:0] upd_ready_knob;
  logic [D-1:0] rel_ready_knob;
  assign upd_ready = upd_ready_knob;
  assign rel_ready = rel_ready_knob & ~upd_valid;

  // NEW REGION
  // A granule recall covers granule gidx alone. A region recall beside granule recall single
  // shares its region and never holds that granule: a victim's row shows it I, and the engine
  // keeps it out of an uncorrectable region.
  function automatic int allocate(int dslice, bit ue, output rcl_alloc_t a, input int single = -1,
                                  input int gidx = -1);
    int r;
    if (nreg >= int'(NREG)) $fatal(1, "more recalls than the model holds");
    r = nreg++;
    rg[r] = (single >= 0) ? rg[single] : new_region(dslice);
    rg_single[r] = (gidx >= 0);
    rg_gidx[r] = gidx;
    rg_beside[r] = single;
    rg_dslice[r] = dslice;
    rg_ue[r] = ue;
    rg_entry[r] = -1;
    rg_alloc_cyc[r] = NEVER;
    rg_rel_op_cyc[r] = NEVER;
    rg_rel_cyc[r] = NEVER;
    rg_active[r] = 0;
    a = '0;
    a.region = rg[r];
    a.ue = ue;
    for (int g = 0; g < G; g++) begin
      int roll;
      roll = int'($urandom % 10);
      g_state[r][g] = ue ? GS_U : (roll < 4) ? GS_I : (roll < 7) ? GS_S : GS_U;
      if (gidx >= 0) g_state[r][g] = (g != gidx) ? GS_I : (roll < 5) ? GS_S : GS_U;
      if (single >= 0 && g == rg_gidx[single]) g_state[r][g] = GS_I;
      g_present[r][g] = (g_state[r][g] != GS_I);
      g_dirty[r][g] = (g_state[r][g] == GS_U) && (ue || pct(60));
      g_rsp_until[r][g] = -1;
      g_home_until[r][g] = -1;
      g_unsent_until[r][g] = -1;
      g_snp_until[r][g] = -1;
      g_snp_gone[r][g] = 0;
      g_trk_entry[r][g] = int'($urandom % 64);
      g_lost_seen[r][g] = 0;
      g_set_unique_at[r][g] = NEVER;
      g_foreign_at[r][g] = NEVER;
      g_foreign_cmd[r][g] = RCMD_GONE_CLEAN;
      g_msg_cyc[r][g] = NEVER;
      g_msg_valid_cyc[r][g] = NEVER;
      g_ans_cyc[r][g] = NEVER;
      g_ans_dirty[r][g] = 0;
      g_line[r][g] = '0;
      g_line_known[r][g] = 0;
      g_finish_cyc[r][g] = g_present[r][g] ? NEVER : -1;
      g_outcome_flight[r][g] = 0;
      g_outcomes[r][g] = 0;
      g_claim_cyc[r][g] = NEVER;
      g_claim_end[r][g] = NEVER;
      g_taken[r][g] = 0;
      g_handed[r][g] = 0;
      g_pin_valid_cyc[r][g] = NEVER;
      g_pin_ans_cyc[r][g] = NEVER;
      g_maybe_dirty[r][g] = 0;
      g_rsv_line[r][g] = '0;
      g_rsv_known[r][g] = 0;
      g_fired[r][g] = 0;
      g_fire_cyc[r][g] = NEVER;
      g_poisoned[r][g] = 0;
      if (g_present[r][g] && !ue && pct(hold_pct)) begin
        case ($urandom % 4)
          0: g_rsp_until[r][g] = 5 + int'($urandom % 40);
          1: g_snp_until[r][g] = 5 + int'($urandom % 40);
          2:
          if (g_state[r][g] == GS_S) begin
            // Upgrade at the home: completes into the entry, then the grant waits at the slice
            g_home_until[r][g] = NEVER;
            g_set_unique_at[r][g] = 10 + int'($urandom % 40);
          end
          default: if (g_state[r][g] == GS_S) g_unsent_until[r][g] = NEVER;
        endcase
      end
      if (g_present[r][g] && !ue && g_set_unique_at[r][g] == NEVER && pct(foreign_pct)) begin
        g_foreign_at[r][g] = 2 + int'($urandom % 30);
        g_foreign_cmd[r][g] = (g_state[r][g] == GS_U && pct(50)) ? RCMD_CLAIM_BY_WB :
            RCMD_GONE_CLEAN;
      end
      a.gstates[2*g+:2] = ue ? GS_U : g_state[r][g];
    end
    a.single = (gidx >= 0);
    a.gidx = gidx_t'((gidx >= 0) ? gidx : 0);
    return r;
  endfunction

  // Hold windows and command times are drawn as offsets and start when the slice allocates.
  function automatic void activate(int r);
    rg_active[r] = 1;
    rg_alloc_cyc[r] = cyc;
    for (int g = 0; g < G; g++) begin
      if (g_rsp_until[r][g] >= 0) g_rsp_until[r][g] += cyc;
      if (g_snp_until[r][g] >= 0) g_snp_until[r][g] += cyc;
      if (g_set_unique_at[r][g] != NEVER) g_set_unique_at[r][g] += cyc;
      if (g_foreign_at[r][g] != NEVER) g_foreign_at[r][g] += cyc;
    end
  endfunction

  // EXPECTED LOOKUP
  // A granule with a granule recall and a region recall beside it. The region recall shows the
  // granule I and idle, and takes over the view when the granule recall is released first.
  function automatic void check_cam_beside(int d, int r, int q);
    int g;
    bit claim_open;
    bit live_r;
    bit live_q;
    rcl_cam_t c;
    c = cam[d];
    g = rg_gidx[r];
    live_r = live_at(r, cyc);
    live_q = live_at(q, cyc);
    claim_open = (g_claim_cyc[r][g] < cyc) && (g_claim_end[r][g] >= cyc);
    beside_views++;
    if (c.live != (live_r || live_q)) fail($sformatf("beside: lookup live %0d", c.live));
    if (c.single.hit != live_r) fail("beside: granule hit");
    if (c.region.hit != live_q) fail("beside: region hit");

    // A granule recall held for an upgrade at the home has sent no message, so its entry is
    // learned here. Its SET_UNIQUE waits for the name.
    if (live_r && c.single.hit) name_entry(r, int'(c.entry));
    if (live_q && c.region.hit) name_entry(q, int'(c.region.entry));

    if (live_q && (c.region.gstate != GS_I || c.region.msg_sent))
      fail("beside: the region recall holds the granule recall's granule");
    if (live_q && rg_entry[q] >= 0 && c.region.entry != rcl_id_t'(rg_entry[q]))
      fail("beside: region entry");
    if (live_r) begin
      bit sent;
      bit either;
      gstate_e held;
      if (rg_entry[r] >= 0 && c.entry != rcl_id_t'(rg_entry[r])) fail("beside: granule entry");
      held = (g_finish_cyc[r][g] < cyc) ? GS_I : g_state[r][g];
      if (c.gstate != held) fail($sformatf("beside: gstate %0d, expected %0d", c.gstate, held));
      sent = (msg_valid && msg.msg.granule == granule_join(rg[r], gidx_t'(g))) ||
          ((g_msg_cyc[r][g] < cyc) && (g_ans_cyc[r][g] >= cyc));
      either = 0;
      // the message stays shown from the answer until the outcome is applied
      if (g_msg_cyc[r][g] < cyc && g_ans_cyc[r][g] < cyc && g_finish_cyc[r][g] > g_ans_cyc[r][g])
      begin
        if (g_outcome_flight[r][g]) sent = 1;
        else if (g_outcomes[r][g] > 0) sent = 0;
        else if (g_finish_cyc[r][g] < cyc) either = 1;
        else sent = 1;
      end
      if (!either && c.msg_sent != sent)
        fail($sformatf("beside: msg_sent %0d, expected %0d", c.msg_sent, sent));
      if (c.ue) fail("beside: granule recall shown under uncorrectable-error recovery");
      if (c.orphan) fail("beside: orphan shown while the granule recall is live");
    end else if (live_q) begin
      if (rg_entry[q] >= 0 && c.entry != rcl_id_t'(rg_entry[q])) fail("beside: entry after release");
      if (c.gstate != GS_I || c.msg_sent) fail("beside: state after the granule recall's release");
      if (c.ue != rg_ue[q]) fail("beside: ue after release");
      if (claim_open && !g_taken[r][g] && !c.orphan) fail("beside: released claim not an orphan");
      if (claim_open) beside_orphans++;
    end
    if (claim_open && !(c.hit && (c.claimed || c.orphan || c.msg_sent)))
      fail("beside: a read would pass a claim");
    if (!claim_open && c.claimed) fail("beside: claim that does not exist");
  endfunction

  function automatic void check_cam(int d);
    int r;
    int g;
    bit leaving_ok;
    bit claim_open;
    bit live_now;
    rcl_cam_t c;
    c = cam[d];
    r = record_of(granule_join(cam_region[d], cam_gidx[d]));
    g = int'(cam_gidx[d]);
    if (r >= 0 && rg_single[r] && wide_of(r) >= 0) begin
      check_cam_beside(d, r, wide_of(r));
      return;
    end
    if (r < 0) begin
      if (c.hit || c.claimed || c.live) fail("lookup hit for a region never recalled");
      return;
    end
    claim_open = (g_claim_cyc[r][g] < cyc) && (g_claim_end[r][g] >= cyc);

    // The live flag tells a claim that outlived its entry from a claim in a live entry.
    live_now = (rg_alloc_cyc[r] < cyc) && (rg_rel_cyc[r] >= cyc);
    if (c.live != live_now)
      fail($sformatf("lookup live %0d, expected %0d (region %0d granule %0d)", c.live, live_now,
                     r, g));
    if (c.claimed && live_now) live_claim_views++;

    // DIRECTORY RULES ON THIS VIEW
    // While a claim holds the data, a snoop gets the data or waits and a read waits. A
    // writeback's check claims only for a live entry, because its command names the entry.
    if (claim_open) begin
      if (!(c.hit && (c.claimed || (c.ue ? c.msg_sent : c.gstate != GS_I))))
        fail($sformatf("snoop would pass a claim (region %0d granule %0d)", r, g));
      if (!(c.hit && (c.claimed || c.msg_sent)))
        fail($sformatf("read would pass a claim (region %0d granule %0d)", r, g));
    end
    if (c.hit && c.gstate == GS_U && !c.claimed &&
        !(rg_alloc_cyc[r] < cyc && rg_rel_cyc[r] >= cyc &&
          (rg_entry[r] < 0 || int'(c.entry) == rg_entry[r])))
      fail($sformatf(
           "writeback check would claim for entry %0d, not live for region %0d", c.entry, r));

    // A released claim is shown as claimed until it is armed for the tracker, and then as
    // held S with its message out.
    leaving_ok = (rg_rel_cyc[r] < cyc) && claim_open && !g_taken[r][g];
    if (leaving_ok && c.hit && !c.claimed && c.gstate == GS_S && c.msg_sent) begin
      // The line goes with the view, for the fence stamp of a writeback that finds it.
      if (c.claim_line != g_line[r][g]) fail("leaving claim shown without its line");
      if (!c.orphan) fail("leaving claim of a released entry not shown as an orphan");
      leaving_views++;
      return;
    end
    if ((rg_rel_cyc[r] < cyc) && claim_open && c.hit && c.claimed && c.gstate == GS_I &&
        !c.msg_sent && c.claim_line == g_line[r][g]) begin
      if (!c.orphan) fail("claim of a released entry not shown as an orphan");
      released_claim_views++;
      return;
    end
    // A claim of a live entry is that entry's own.
    if (c.orphan) fail($sformatf("orphan shown for region %0d granule %0d", r, g));
    if (rg_alloc_cyc[r] < cyc && rg_rel_cyc[r] >= cyc) begin
      bit sent;
      bit either;
      gstate_e held;
      if (!c.hit) begin
        fail($sformatf("lookup misses region %0d under recall", r));
        return;
      end
      name_entry(r, int'(c.entry));
      if (int'(c.entry) != rg_entry[r]) fail("lookup entry");
      if (c.ue != rg_ue[r]) fail("lookup ue");
      held = (g_finish_cyc[r][g] < cyc) ? GS_I : g_state[r][g];
      if (c.gstate != held)
        fail($sformatf(
             "lookup gstate %0d, expected %0d (region %0d granule %0d)", c.gstate, held, r, g));
      sent = (msg_valid && msg.msg.granule == granule_join(rg[r], gidx_t'(g))) ||
          ((g_msg_cyc[r][g] < cyc) && (g_ans_cyc[r][g] >= cyc));
      either = 0;
      // An answer to a granule still open keeps the message shown until its outcome is
      // applied. Another op that ends the granule first may meet the outcome already queued,
      // and the model sees the outcome only at the directory.
      if (g_msg_cyc[r][g] < cyc && g_ans_cyc[r][g] < cyc && g_finish_cyc[r][g] > g_ans_cyc[r][g])
      begin
        if (g_outcome_flight[r][g]) sent = 1;
        else if (g_outcomes[r][g] > 0) sent = 0;
        else if (g_finish_cyc[r][g] < cyc) either = 1;
        else sent = 1;
      end
      if (!either && c.msg_sent != sent)
        fail($sformatf("lookup msg_sent %0d, expected %0d (region %0d granule %0d)", c.msg_sent,
                       sent, r, g));
    end else if (c.hit) begin
      fail("lookup hit for a released region");
    end
    if ((g_claim_cyc[r][g] < cyc) && (g_claim_end[r][g] >= cyc)) begin
      if (!c.claimed || c.claim_line != g_line[r][g]) fail("lookup misses a claim");
    end else if (c.claimed) begin
      fail("lookup shows a claim that does not exist");
    end
  endfunction

  // A message needs a line when the granule may be dirty at the slice
  function automatic bit g_maybe_dirty_now(int r, int g);
    return rg_ue[r] || g_state[r][g] == GS_U;
  endfunction

  // MODELS
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      alloc_want <= '0;
      cmd_valid <= '0;
      res_valid <= '0;
      msg_rsp_valid <= 1'b0;
    end else begin
      // Recall timeouts reported in this cycle. The record follows the firing by a cycle.
      if (err.valid) begin
        int entry;
        int r;
        int g;
        entry = int'(err.syndrome[3:0]);
        g = int'(err.syndrome[8:4]);
        r = entry_owner.exists(entry) ? entry_owner[entry] : -1;
        if (!(tmo_phase && err.err == ERR_SNP_TIMEOUT && err.unit == UNIT_RECALL)) begin
          fail($sformatf("unexpected error %0d code %0d", err.err, err.syndrome));
        end else if (r < 0) begin
          fail($sformatf("recall timeout for entry %0d, which holds no region", entry));
        end else begin
          int elapsed;
          elapsed = cyc - 1 - g_pin_valid_cyc[r][g];
          if (err.addr != {rg[r], 11'd0}) fail("recall timeout address is not the region's");
          if (err.syndrome[15:9] != '0) fail("recall timeout syndrome bits above the granule");
          if (g_fired[r][g]) fail("second recall timeout for one message");
          if (g_pin_valid_cyc[r][g] == NEVER) fail("recall timeout before the message was valid");
          if (g_pin_ans_cyc[r][g] < cyc - 1) fail("recall timeout after the answer reached the pins");
          if (elapsed < 16 * int'(tmo_units) - 16 || elapsed > 16 * int'(tmo_units) + 16)
            fail($sformatf("recall timeout %0d cycles after the message, threshold %0d units",
                           elapsed, tmo_units));
          g_fired[r][g] = 1;
          g_fire_cyc[r][g] = cyc - 1;
          if (g_finish_cyc[r][g] < cyc - 1) fires_finished++;
          if (g_maybe_dirty[r][g]) begin
            fires_dirty++;
          end else begin
            // The timeout answers a granule that already finished too, so its region may be
            // released ahead of the late answer. No outcome follows for it.
            fires_clean++;
            g_ans_cyc[r][g]   = cyc - 1;
            g_ans_dirty[r][g] = 0;
          end
        end
      end

      // A reserved line is taken with the message that the register shows in the next cycle.
      // Any other line taken is the bucket for late answers.
      if (alloc_prev) begin
        int r;
        int g;
        r = msg_valid ? record_of(msg.msg.granule) : -1;
        g = int'(gidx_of_granule(msg.msg.granule));
        if (r >= 0 && g_msg_valid_cyc[r][g] == NEVER && g_maybe_dirty_now(r, g)) begin
          g_rsv_line[r][g]  = alloc_line_prev;
          g_rsv_known[r][g] = 1;
        end else begin
          if (!tmo_phase || bucket_known) fail("line taken without a message that needs it");
          bucket_known = 1;
          bucket_line  = alloc_line_prev;
        end
      end
      alloc_prev = lb_alloc;
      alloc_line_prev = lb_alloc_line;

      // Lookups seen in this cycle
      for (int d = 0; d < D; d++) begin
        int r;
        check_cam(d);
        if (cam_raw[d].hit || cam_raw[d].live || cam_raw[d].entry != '0 ||
            cam_raw[d].gstate != GS_I || cam_raw[d].msg_sent || cam_raw[d].ue)
          fail("lookup gives combined fields, which the directory slice forms itself");
        r = record_of(granule_join(cam_region[d], cam_gidx[d]));
        if (r >= 0 && r == window_region && g_ans_cyc[r][int'(cam_gidx[d])] < cyc &&
            g_outcomes[r][int'(cam_gidx[d])] == 0) begin
          if (!(cam[d].hit && cam[d].msg_sent && !cam[d].claimed && cam[d].gstate == GS_U))
            fail($sformatf("answered granule %0d not shown as sent while its outcome waits",
                           cam_gidx[d]));
          window_views++;
        end
        taken_cand[d] = (r >= 0) && cam[d].claimed && pct(taken_pct) && (rg_dslice[r] == d);
        taken_region[d] = r;
        taken_gidx[d] = int'(cam_gidx[d]);
      end

      // Slot reserve
      begin
        int free_count;
        int used[D];
        int empty_count;
        free_count = NUM_RECALL;
        for (int d = 0; d < D; d++) used[d] = 0;
        for (int r = 0; r < nreg; r++) begin
          if (rg_active[r] && rg_alloc_cyc[r] < cyc) begin
            free_count--;
            used[rg_dslice[r]]++;
          end
        end
        empty_count = 0;
        for (int d = 0; d < D; d++) if (used[d] == 0) empty_count++;
        if (free_count < empty_count) fail("a free entry is missing for an empty slice");
        for (int d = 0; d < D; d++) begin
          if (used[d] == 0 && free_count > 0 && !slot_avail[d])
            fail($sformatf("slice %0d has no entry but no slot", d));
          if (slot_avail[d] && free_count - 1 < empty_count - ((used[d] == 0) ? 1 : 0))
            fail($sformatf("slice %0d may take a reserved slot", d));
        end
      end

      // Allocations taken in this cycle
      for (int d = 0; d < D; d++) begin
        if (alloc_valid[d]) begin
          activate(offer[d]);
          offer[d] = -1;
        end
      end

      // Messages
      // A hold seen at S1 in cycle c lets the message be valid from c + 2 at the earliest. The
      // snoop engine is asked at S2 in the cycle of the commit, so its hold ends a cycle sooner.
      if (msg_valid) begin
        int r;
        int g;
        r = record_of(msg.msg.granule);
        g = int'(gidx_of_granule(msg.msg.granule));
        if (r >= 0 && g_msg_valid_cyc[r][g] == NEVER) begin
          g_msg_valid_cyc[r][g] = cyc;
          g_maybe_dirty[r][g] = g_maybe_dirty_now(r, g);
          if (cyc <= g_rsp_until[r][g] + 2) fail("message while a response waits at the slice");
          if (cyc <= g_home_until[r][g] + 2) fail("message while an upgrade is at the home");
          if (cyc <= g_unsent_until[r][g] + 2) fail("message before the upgrade was marked lost");
          if (cyc <= g_snp_until[r][g] + 1) fail("message while a snoop is at the slice");
          if (g_finish_cyc[r][g] < cyc - 1) fail("message for a granule already ended");
          // A timed-out message keeps its ID until its answer
          for (int q = 0; q < nreg; q++) begin
            if (q != r && g_fired[q][g] && g_pin_ans_cyc[q][g] >= cyc &&
                rg_entry[q] == int'(msg.msg.id[GIDX_W+:RCL_ID_W]))
              fail($sformatf("message with the ID of timed-out region %0d before its answer", q));
          end
        end
      end
      if (msg_valid && msg_ready) begin
        int r;
        int g;
        int entry;
        r = record_of(msg.msg.granule);
        g = int'(gidx_of_granule(msg.msg.granule));
        entry = int'(msg.msg.id[GIDX_W+:RCL_ID_W]);
        messages++;
        if (r < 0) begin
          fail("message for an unknown region");
        end else begin
          if (msg.msg.op != SSNP_RECALL) fail("message op");
          if (msg.port != l2_slice_of_granule(msg.msg.granule)) fail("message port");
          if (msg.msg.id != msg_id_of_recall(rcl_id_t'(entry), gidx_t'(g))) fail("message id");
          if (rg_entry[r] < 0) begin
            if (entry_owner.exists(entry)) fail("entry id of a live recall reused");
            rg_entry[r] = entry;
            entry_owner[entry] = r;
          end else if (rg_entry[r] != entry) begin
            fail("message entry differs within a region");
          end
          if (!g_present[r][g]) fail("message for a granule not present");
          if (g_msg_cyc[r][g] != NEVER) fail("second message for a granule");
          if (rg_alloc_cyc[r] >= cyc) fail("message before allocation");
          g_msg_cyc[r][g] = cyc;
          begin
            ans_t a;
            ans_t v;
            int port;
            port = int'(msg.port);
            port_held[port]++;
            v.due = cyc + 1 + int'($urandom % 3);
            if (v.due <= pin_last[port]) v.due = pin_last[port] + 1;
            pin_last[port] = v.due;
            v.region = r;
            v.gidx = g;
            pin_q.push_back(v);
            a.due = cyc + 1 + int'($urandom % slice_lat_max);
            if (a.due <= v.due) a.due = v.due + 1;
            if (tmo_phase && pct(late_pct)) a.due = v.due + 16 * int'(tmo_units) + 40 +
                int'($urandom % 200);
            a.region = r;
            a.gidx = g;
            ans_q.push_back(a);
          end
        end
      end
      if (evt_recall) evt_count++;

      // Upgrades marked lost
      if (trk_lost_valid) begin
        bit found;
        lost_marks++;
        found = 0;
        for (int r = 0; r < nreg; r++) begin
          if (!rg_active[r]) continue;
          for (int g = 0; g < G; g++) begin
            if (g_unsent_until[r][g] == NEVER && g_trk_entry[r][g] == int'(trk_lost_entry)) begin
              g_unsent_until[r][g] = cyc + 2;
              g_lost_seen[r][g] = 1;
              found = 1;
            end
          end
        end
        if (!found) begin
          for (int r = 0; r < nreg; r++) begin
            for (int g = 0; g < G; g++) begin
              if (g_lost_seen[r][g] && g_trk_entry[r][g] == int'(trk_lost_entry)) found = 1;
            end
          end
          if (!found) fail("lost mark for a tracker entry with no unsent upgrade");
        end
      end

      // Answers in this cycle, with the crossbar's line lookup for dirty data
      if (msg_rsp_valid && g_fired[rsp_region][rsp_gidx]) begin
        // A late answer after a timeout is discarded, and its data goes to the bucket line
        late_discards++;
        if (msg_rsp.dirty && (!bucket_known || line_lookup_line != bucket_line))
          fail($sformatf("late dirty answer names line %0d, not the bucket", line_lookup_line));
      end else if (msg_rsp_valid) begin
        int r;
        int g;
        r = rsp_region;
        g = rsp_gidx;
        g_ans_cyc[r][g] = cyc;
        g_ans_dirty[r][g] = msg_rsp.dirty;
        if (g_finish_cyc[r][g] < cyc) late_answers++;
        if (msg_rsp.dirty) begin
          if (int'(line_lookup_line) >= NUM_LINES || line_free[int'(line_lookup_line)])
            fail($sformatf(
                 {
                   "dirty answer names line %0d not held (region %0d granule %0d state %0d ",
                   "msg %0d valid %0d set_unique %0d home %0d)"
                 },
                 line_lookup_line,
                 r,
                 g,
                 g_state[r][g],
                 g_msg_cyc[r][g],
                 g_msg_valid_cyc[r][g],
                 g_set_unique_at[r][g],
                 g_home_until[r][g]
                 ));
          g_line[r][g] = line_lookup_line;
          g_line_known[r][g] = 1;
        end
      end

      // Line buffer
      if (lb_alloc) begin
        if (!lb_alloc_ready) fail("line taken without ready");
        if (!line_free[int'(lb_alloc_line)]) fail("line allocated twice");
        line_free[int'(lb_alloc_line)] = 0;
        lines_out++;
      end
      if (lb_free_valid) begin
        if (line_free[int'(lb_free_line)]) fail($sformatf("line %0d freed twice", lb_free_line));
        for (int r = 0; r < nreg; r++) begin
          for (int g = 0; g < G; g++) begin
            if (g_line_known[r][g] && g_line[r][g] == lb_free_line && g_claim_cyc[r][g] < cyc &&
                !g_taken[r][g] && !g_handed[r][g])
              fail("claimed line freed");
          end
        end
        line_free[int'(lb_free_line)] = 1;
        lines_out--;
      end

      // Claims to the tracker
      if (wb_valid && wb_ready) begin
        int r;
        int g;
        r = record_of(wb.granule);
        g = int'(gidx_of_granule(wb.granule));
        if (r < 0 || g_claim_cyc[r][g] >= cyc || g_taken[r][g] || g_handed[r][g]) begin
          fail("claim handed over that does not exist");
        end else begin
          if (rg_rel_cyc[r] >= cyc) fail("claim handed over before its region was released");
          if (wb.line != g_line[r][g]) fail("claim handed over with the wrong line");
          g_handed[r][g] = 1;
          g_claim_end[r][g] = cyc;
          claims_handed++;
          line_free[int'(wb.line)] = 1;
          lines_out--;
        end
      end

      // Directory ops at P0
      for (int d = 0; d < D; d++) begin
        if (upd_valid[d] && upd_ready[d]) begin
          int  r;
          int  g;
          p3_t p;
          r = entry_owner.exists(int'(upd[d].tag)) ? entry_owner[int'(upd[d].tag)] : -1;
          g = int'(gidx_of_granule(upd[d].granule));
          if (r < 0 || region_of_granule(upd[d].granule) != rg[r]) begin
            fail("outcome for an unknown entry");
          end else begin
            if (upd[d].opc != DOP_RCL_OUTCOME || upd[d].state != GS_I) fail("outcome form");
            if (g_ans_cyc[r][g] >= cyc) fail("outcome before the answer");
            if (g_finish_cyc[r][g] < g_ans_cyc[r][g]) fail("outcome for an answer to discard");
            if (upd[d].dirty != g_ans_dirty[r][g]) fail("outcome dirty flag");
            if (upd[d].dirty && upd[d].line != g_line[r][g]) fail("outcome line");
            if (rg_dslice[r] != d) fail("outcome routed wrong");
            g_outcomes[r][g]++;
            if (g_outcomes[r][g] > 1) fail("second outcome for a granule");
            g_outcome_flight[r][g] = 1;
            p.due = cyc + P3_DELAY;
            p.res = '0;
            p.res.opc = DOP_RCL_OUTCOME;
            p.res.tag = upd[d].tag;
            p.res.res = DRES_DONE;
            p.has_cmd = 1;
            p.is_release = 0;
            p.region = r;
            p.gidx = g;
            p.dirty = upd[d].dirty;
            p.cmd = '0;
            p3_q[d].push_back(p);
          end
        end
        if (rel_valid[d] && rel_ready[d]) begin
          int  r;
          p3_t p;
          r = entry_owner.exists(int'(rel[d].tag)) ? entry_owner[int'(rel[d].tag)] : -1;
          if (r < 0 || region_of_granule(
                  rel[d].granule
              ) != rg[r] || rel[d].opc != DOP_RCL_RELEASE) begin
            fail("release for an unknown entry");
          end else begin
            if (rg_rel_op_cyc[r] != NEVER) fail("second release");
            rg_rel_op_cyc[r] = cyc;
            for (int g = 0; g < G; g++) begin
              if (g_finish_cyc[r][g] >= cyc) fail($sformatf("release with granule %0d open", g));
              if (g_msg_cyc[r][g] != NEVER && g_ans_cyc[r][g] >= cyc)
                fail("release with a message unanswered");
              if (g_outcome_flight[r][g]) fail("release with an outcome in flight");
            end
            for (int g = 0; g < G; g++) begin
              if (g_fired[r][g] && g_pin_ans_cyc[r][g] >= cyc) begin
                early_releases++;
                break;
              end
            end
            p.due = cyc + P3_DELAY;
            p.res = '0;
            p.res.opc = DOP_RCL_RELEASE;
            p.res.tag = rel[d].tag;
            p.res.res = DRES_DONE;
            p.has_cmd = 1;
            p.is_release = 1;
            p.region = r;
            p.gidx = 0;
            p.dirty = 0;
            p.cmd = '0;
            p3_q[d].push_back(p);
          end
        end
      end

      // Commands and results applied in this cycle
      for (int d = 0; d < D; d++) begin
        if (cmd_valid[d]) begin
          int r;
          int g;
          r = record_of(cmd[d].granule);
          if (cmd[d].cmd == RCMD_RELEASE || (r >= 0 && rg_entry[r] >= 0 && cmd[d].cmd != RCMD_TAKEN
              && rg_entry[r] != int'(cmd[d].entry))) begin
            r = entry_owner.exists(int'(cmd[d].entry)) ? entry_owner[int'(cmd[d].entry)] : r;
          end
          g = int'(gidx_of_granule(cmd[d].granule));
          case (cmd[d].cmd)
            RCMD_RELEASE: begin
              rg_rel_cyc[r] = cyc;
              rg_active[r]  = 0;
              entry_owner.delete(rg_entry[r]);
              if (rg_ue[r] && cyc - rg_alloc_cyc[r] > ue_worst) ue_worst = cyc - rg_alloc_cyc[r];
            end
            RCMD_CLAIM: begin
              g_claim_cyc[r][g] = cyc;
              pending_claims.push_back(r * G + g);
              g_finish_cyc[r][g] = cyc;
              g_outcome_flight[r][g] = 0;
              claims_made++;
            end
            RCMD_DISCARD: begin
              g_outcome_flight[r][g] = 0;
              if (g_finish_cyc[r][g] == NEVER) g_finish_cyc[r][g] = cyc;
            end
            RCMD_TAKEN: begin
              g_taken[r][g] = 1;
              g_claim_end[r][g] = cyc;
              claims_taken++;
              line_free[int'(g_line[r][g])] = 1;
              lines_out--;
            end
            RCMD_SET_UNIQUE: begin
              g_state[r][g] = GS_U;
              set_uniques++;
              g_home_until[r][g] = cyc;
              g_rsp_until[r][g] = cyc + 6;
              g_dirty[r][g] = pct(50);
            end
            RCMD_SET_SHARED: begin
              g_state[r][g] = GS_S;
              g_dirty[r][g] = 0;
              set_shareds++;
            end
            default: begin
              if (res_valid[d] && res[d].opc == DOP_RCL_OUTCOME) g_outcome_flight[r][g] = 0;
              if (g_finish_cyc[r][g] == NEVER) g_finish_cyc[r][g] = cyc;
            end
          endcase
        end
      end

      // Poisoned data of timed-out granules, after this cycle's commands
      if (lb_wr_valid && lb_wr_ready) begin
        int l;
        l = int'(lb_wr.line);
        if (!tmo_phase) fail("line write outside the timeout phase");
        if (l >= NUM_LINES || line_free[l]) fail($sformatf("poisoned write to line %0d not held", l));
        if (lb_wr.poison != '1 || lb_wr.data != '0) fail("poisoned write without full poison");
        if (lb_wr.beat && !poison_beats[l][0]) fail("poisoned beat 1 before beat 0");
        poison_beats[l][lb_wr.beat] = 1'b1;
        if (lb_wr.beat) begin
          bit found;
          found = 0;
          for (int r = 0; r < nreg; r++) begin
            for (int g = 0; g < G; g++) begin
              if (g_fired[r][g] && !g_poisoned[r][g] && g_rsv_known[r][g] && g_rsv_line[r][g] == l)
              begin
                found = 1;
                g_poisoned[r][g] = 1;
                g_ans_cyc[r][g] = cyc;
                if (g_finish_cyc[r][g] > cyc) begin
                  g_ans_dirty[r][g] = 1;
                  g_line[r][g] = line_id_t'(l);
                  g_line_known[r][g] = 1;
                end
              end
            end
          end
          if (!found) fail($sformatf("poisoned data in line %0d, reserved for no timed-out granule", l));
          poison_beats[l] = '0;
        end
      end

      // Drive the next cycle: P3 results first, then a TAKEN, then other commands
      for (int d = 0; d < D; d++) begin
        bit used;
        used = 0;
        res_valid[d] <= 1'b0;
        cmd_valid[d] <= 1'b0;
        if (p3_q[d].size() > 0 && p3_q[d][0].due == cyc + 1) begin
          p3_t p;
          rcl_cmd_t c;
          p = p3_q[d].pop_front();
          c = '0;
          c.entry = rcl_id_t'(rg_entry[p.region]);
          c.granule = granule_join(rg[p.region], gidx_t'(p.gidx));
          if (p.is_release) begin
            c.cmd = RCMD_RELEASE;
          end else if (g_finish_cyc[p.region][p.gidx] <= cyc) begin
            c.cmd = p.dirty ? RCMD_DISCARD : RCMD_GONE_CLEAN;
          end else begin
            c.cmd = p.dirty ? RCMD_CLAIM : RCMD_GONE_CLEAN;
          end
          res_valid[d] <= 1'b1;
          res[d] <= p.res;
          cmd_valid[d] <= 1'b1;
          cmd[d] <= c;
          used = 1;
        end
        if (!used && taken_cand[d]) begin
          int r;
          int g;
          r = taken_region[d];
          g = taken_gidx[d];
          if (!g_taken[r][g] && !g_handed[r][g]) begin
            rcl_cmd_t c;
            c = '0;
            c.cmd = RCMD_TAKEN;
            c.entry = rcl_id_t'((rg_entry[r] < 0) ? 0 : rg_entry[r]);
            c.granule = granule_join(rg[r], gidx_t'(g));
            cmd_valid[d] <= 1'b1;
            cmd[d] <= c;
            used = 1;
          end
        end
        if (!used) begin
          for (int r = 0; r < nreg && !used; r++) begin
            if (!rg_active[r] || rg_dslice[r] != d || rg_entry[r] < 0 || rg_alloc_cyc[r] > cyc)
              continue;
            for (int g = 0; g < G && !used; g++) begin
              rcl_cmd_t c;
              c = '0;
              c.entry = rcl_id_t'(rg_entry[r]);
              c.granule = granule_join(rg[r], gidx_t'(g));
              if (g_set_unique_at[r][g] <= cyc + 1) begin
                g_set_unique_at[r][g] = NEVER;
                c.cmd = RCMD_SET_UNIQUE;
                cmd_valid[d] <= 1'b1;
                cmd[d] <= c;
                used = 1;
              end else if (g_foreign_at[r][g] <= cyc + 1) begin
                g_foreign_at[r][g] = NEVER;
                if (g_outcome_command(r, g)) g_snp_until[r][g] = cyc + 1;
                if (g_finish_cyc[r][g] == NEVER) begin
                  c.cmd = g_foreign_cmd[r][g];
                  cmd_valid[d] <= 1'b1;
                  cmd[d] <= c;
                  used = 1;
                end
              end
            end
          end
        end
      end

      // Messages at the pins
      pin_msg_valid <= '0;
      for (int i = pin_q.size() - 1; i >= 0; i--) begin
        if (pin_q[i].due == cyc + 1) begin
          int r;
          int g;
          int port;
          r = pin_q[i].region;
          g = pin_q[i].gidx;
          port = int'(l2_slice_of_granule(granule_join(rg[r], gidx_t'(g))));
          pin_msg_valid[port] <= 1'b1;
          pin_msg[port].op <= SSNP_RECALL;
          pin_msg[port].id <= msg_id_of_recall(rcl_id_t'(rg_entry[r]), gidx_t'(g));
          pin_msg[port].granule <= granule_join(rg[r], gidx_t'(g));
          g_pin_valid_cyc[r][g] = cyc + 1;
          pin_q.delete(i);
        end
      end

      // Slice answers at the pins, one a cycle
      pin_rsp_valid <= '0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < ans_q.size(); i++) begin
          if (ans_q[i].due <= cyc + 1 && pick < 0) pick = i;
        end
        if (pick >= 0) begin
          int r;
          int g;
          int port;
          ans_t a;
          r = ans_q[pick].region;
          g = ans_q[pick].gidx;
          port = int'(l2_slice_of_granule(granule_join(rg[r], gidx_t'(g))));
          pin_rsp_valid[port] <= 1'b1;
          port_held[port]--;
          pin_rsp[port] <= '0;
          pin_rsp[port].id <= msg_id_of_recall(rcl_id_t'(rg_entry[r]), gidx_t'(g));
          g_pin_ans_cyc[r][g] = cyc + 1;
          a.due = cyc + 4;
          a.region = r;
          a.gidx = g;
          rpt_q.push_back(a);
          ans_q.delete(pick);
        end
      end

      // Answer reports to the engine
      msg_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < rpt_q.size(); i++) begin
          if (rpt_q[i].due <= cyc + 1 && pick < 0) pick = i;
        end
        if (pick >= 0) begin
          int r;
          int g;
          r = rpt_q[pick].region;
          g = rpt_q[pick].gidx;
          rsp_region = r;
          rsp_gidx = g;
          msg_rsp_valid <= 1'b1;
          msg_rsp.id <= msg_id_of_recall(rcl_id_t'(rg_entry[r]), gidx_t'(g));
          msg_rsp.state <= GS_I;
          msg_rsp.dirty <= g_dirty[r][g] && (g_state[r][g] == GS_U);
          msg_rsp.poisoned <= 1'b0;
          line_lookup_id <= msg_id_of_recall(rcl_id_t'(rg_entry[r]), gidx_t'(g));
          rpt_q.delete(pick);
        end
      end

      // New regions, offered until the slice has a slot
      if (ue_request && offer[1] < 0) begin
        rcl_alloc_t a;
        offer[1] = allocate(1, 1'b1, a);
        alloc[1] <= a;
        ue_request = 0;
      end
      if (directed_r.size() > 0 && offer[rg_dslice[directed_r[0]]] < 0) begin
        offer[rg_dslice[directed_r[0]]] = directed_r[0];
        alloc[rg_dslice[directed_r[0]]] <= directed_a[0];
        void'(directed_r.pop_front());
        void'(directed_a.pop_front());
      end
      for (int d = 0; d < D; d++) begin
        if (offer[d] < 0 && nreg < NREG - D && pct(alloc_pct)) begin
          rcl_alloc_t a;
          int single;
          single = -1;
          for (int r = 0; r < nreg; r++) begin
            if (rg_single[r] && rg_dslice[r] == d && live_at(r, cyc) && wide_of(r) < 0) single = r;
          end
          if (single >= 0 && pct(beside_pct)) begin
            offer[d] = allocate(d, 1'b0, a, single);
          end else if (pct(single_pct)) begin
            offer[d] = allocate(d, 1'b0, a, -1, int'($urandom % G));
          end else begin
            offer[d] = allocate(d, 1'b0, a);
          end
          alloc[d] <= a;
        end
        alloc_want[d] <= (offer[d] >= 0);
      end

      // Lookups for the next cycle: regions and claims of interest
      for (int i = pending_claims.size() - 1; i >= 0; i--) begin
        if (g_taken[pending_claims[i] / G][pending_claims[i] % G] ||
            g_handed[pending_claims[i] / G][pending_claims[i] % G])
          pending_claims.delete(i);
      end
      for (int d = 0; d < D; d++) begin
        if (window_region >= 0 && window_region < nreg && rg_dslice[window_region] == d) begin
          cam_region[d] <= rg[window_region];
          cam_gidx[d]   <= gidx_t'($urandom);
        end else if (pending_claims.size() > 0 && pct(40)) begin
          int k;
          k = pending_claims[$urandom%pending_claims.size()];
          if (rg_dslice[k/G] == d) begin
            cam_region[d] <= rg[k/G];
            cam_gidx[d]   <= gidx_t'(k % G);
          end
        end else if (unnamed_on(d) >= 0 && pct(30)) begin
          // A recall whose holds keep every message back names its entry only in a lookup, and
          // its commands wait for that name.
          int r;
          r = unnamed_on(d);
          cam_region[d] <= rg[r];
          cam_gidx[d]   <= rg_single[r] ? gidx_t'(rg_gidx[r]) : gidx_t'($urandom);
        end else if (nreg > 0 && pct(90)) begin
          int r;
          r = nreg - 1 - int'($urandom % ((nreg < 24) ? nreg : 24));
          cam_region[d] <= rg[r];
          cam_gidx[d]   <= (rg_single[r] && pct(50)) ? gidx_t'(rg_gidx[r]) : gidx_t'($urandom);
        end else begin
          cam_region[d] <= region_t'({$urandom, $urandom});
          cam_gidx[d]   <= gidx_t'($urandom);
        end
      end

      // Ready signals
      begin
        int first_free;
        first_free = -1;
        for (int l = 0; l < NUM_LINES; l++) begin
          if (line_free[l] && first_free < 0) first_free = l;
        end
        lb_alloc_ready <= (first_free >= 0) && pct(alloc_ready_pct);
        lb_alloc_line  <= line_id_t'((first_free >= 0) ? first_free : 0);
      end
      for (int d = 0; d < D; d++) begin
        upd_ready_knob[d] <= pct(upd_ready_pct);
        rel_ready_knob[d] <= pct(rel_ready_pct);
      end
      msg_ready <= pct(msg_ready_pct);
      wb_ready  <= pct(wb_ready_pct);
      lb_wr_ready <= pct(wr_ready_pct);

      // Messages a port holds between commit and answer: the register, the crossbar and the
      // slice. The model counts from the crossbar's handshake, so it sees no more than the bound.
      for (int port = 0; port < NUM_SLICES; port++) begin
        if (port_held[port] > int'(RCL_TIMERS_PER_PORT))
          fail($sformatf("port %0d holds %0d recall messages", port, port_held[port]));
      end
    end
  end

  function automatic int count_singles(bit beside);
    int count;
    count = 0;
    for (int r = 0; r < nreg; r++) begin
      if (rg_single[r] && (!beside || wide_of(r) >= 0)) count++;
    end
    return count;
  endfunction

  // Offers queued by the test, taken in order as their slice has no offer
  int         directed_r[$];
  rcl_alloc_t directed_a[$];

  // PHASES
  task automatic drain(string name, int limit);
    int start;
    bit busy;
    start = cyc;
    do begin
      @(posedge clk);
      busy = ue_request || (directed_r.size() > 0);
      for (int d = 0; d < D; d++) if (offer[d] >= 0) busy = 1;
      for (int r = 0; r < nreg; r++) if (rg_active[r]) busy = 1;
      for (int r = 0; r < nreg; r++) begin
        for (int g = 0; g < G; g++) begin
          if (g_claim_cyc[r][g] != NEVER && !g_taken[r][g] && !g_handed[r][g]) busy = 1;
        end
      end
    end while (busy && cyc - start < limit);
    repeat (20) @(posedge clk);
    if (busy) fail($sformatf("%s: not drained after %0d cycles", name, limit));
    if (lines_out != (bucket_known ? 1 : 0))
      fail($sformatf("%s: %0d lines not returned", name, lines_out));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    errors = 0;
    nreg = 0;
    messages = 0;
    evt_count = 0;
    claims_made = 0;
    claims_handed = 0;
    claims_taken = 0;
    ue_worst = 0;
    lost_marks = 0;
    set_uniques = 0;
    set_shareds = 0;
    late_answers = 0;
    leaving_views = 0;
    beside_views = 0;
    beside_orphans = 0;
    single_pct = 0;
    beside_pct = 0;
    released_claim_views = 0;
    live_claim_views = 0;
    window_region = -1;
    window_views = 0;
    lines_out = 0;
    tmo_phase = 0;
    tmo_units = 0;
    bucket_known = 0;
    bucket_line = '0;
    alloc_prev = 0;
    alloc_line_prev = '0;
    fires_clean = 0;
    fires_dirty = 0;
    late_discards = 0;
    fires_finished = 0;
    early_releases = 0;
    late_pct = 0;
    wr_ready_pct = 100;
    rsp_region = 0;
    rsp_gidx = 0;
    for (int port = 0; port < NUM_SLICES; port++) begin
      pin_last[port]  = 0;
      port_held[port] = 0;
    end
    pin_msg_valid = '0;
    pin_msg = '0;
    pin_rsp_valid = '0;
    pin_rsp = '0;
    lb_wr_ready = 1'b1;
    for (int l = 0; l < NUM_LINES; l++) poison_beats[l] = '0;
    for (int l = 0; l < NUM_LINES; l++) line_free[l] = 1;
    for (int d = 0; d < D; d++) taken_cand[d] = 0;
    cfg = '0;
    upd_ready_pct = 100;
    rel_ready_pct = 100;
    msg_ready_pct = 100;
    alloc_ready_pct = 100;
    wb_ready_pct = 100;
    slice_lat_max = 8;
    alloc_pct = 0;
    hold_pct = 0;
    foreign_pct = 0;
    taken_pct = 0;
    rst_n = 1'b0;
    alloc_want = '0;
    for (int d = 0; d < D; d++) offer[d] = -1;
    ue_request = 0;
    cmd_valid = '0;
    res_valid = '0;
    msg_rsp_valid = 1'b0;
    msg_ready = 1'b1;
    wb_ready = 1'b1;
    lb_alloc_ready = 1'b0;
    lb_alloc_line = '0;
    upd_ready_knob = '1;
    rel_ready_knob = '1;
    cam_region = '0;
    cam_gidx = '0;
    line_lookup_id = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // One UE region: 32 dirty granules over the eight slices, answers within 8 cycles
    if (!slot_avail[1]) fail("no slot after reset");
    ue_request = 1;
    drain("UE region", 2000);
    $display("UE region: released %0d cycles after allocation, %0d claims", ue_worst, claims_made);
    if (ue_worst > int'(UE_BUDGET))
      fail($sformatf("UE region took %0d cycles, budget %0d", ue_worst, UE_BUDGET));
    if (claims_made != G) fail("UE region did not claim every granule");

    // Answer window: a UE region whose outcomes the directory holds back. Every answered
    // granule must show its message as sent, unclaimed and U until its outcome is applied.
    begin
      int ue_first;
      int claims_before;
      int answered;
      int spin;
      ue_first = ue_worst;
      claims_before = claims_made;
      upd_ready_pct = 0;
      window_region = nreg;
      ue_request = 1;
      spin = 0;
      do begin
        @(posedge clk);
        spin++;
        answered = 0;
        if (window_region < nreg) begin
          for (int g = 0; g < G; g++) if (g_ans_cyc[window_region][g] < cyc) answered++;
        end
      end while (answered < G && spin < 1000);
      if (answered < G) fail($sformatf("answer window: %0d of %0d granules answered", answered, G));
      repeat (60) @(posedge clk);
      upd_ready_pct = 100;
      drain("answer window", 2000);
      window_region = -1;
      ue_worst = ue_first;
      $display("answer window: %0d lookups of answered granules with the outcome held back",
               window_views);
      if (window_views < 60) fail("answer window: too few lookups of answered granules");
      if (claims_made - claims_before != G) fail("answer window: not every granule claimed");
    end

    // Snoop outcome window: a region whose granules meet forwarded snoops. The snoop engine's
    // lookup hits from the snoop's lookup until its outcome is applied, and an invalidating
    // outcome ends the window with RCMD_GONE_CLEAN, so such a granule must get no message. A
    // granule whose slice kept S gets its message once the window closes, and one held U that
    // the outcome lowers with RCMD_SET_SHARED gets it without a line.
    begin
      rcl_alloc_t a;
      int r;
      int gone;
      int kept;
      int lowered;
      r = allocate(2, 1'b0, a);
      for (int g = 0; g < G; g++) begin
        g_state[r][g] = (g % 2 == 0) ? GS_U : GS_S;
        g_present[r][g] = 1;
        g_dirty[r][g] = (g_state[r][g] == GS_U) && pct(50);
        g_finish_cyc[r][g] = NEVER;
        g_rsp_until[r][g] = -1;
        g_home_until[r][g] = -1;
        g_unsent_until[r][g] = -1;
        g_set_unique_at[r][g] = NEVER;
        g_foreign_at[r][g] = NEVER;
        a.gstates[2*g+:2] = g_state[r][g];
        if (g % 4 == 1 || g % 4 == 2) begin
          g_snp_until[r][g] = 30 + int'($urandom % 40);
          if (g % 4 == 2) begin
            g_snp_gone[r][g] = 1;
            g_foreign_at[r][g] = g_snp_until[r][g];
            g_foreign_cmd[r][g] = RCMD_GONE_CLEAN;
          end
        end
        if (g % 8 == 0) begin
          g_dirty[r][g] = 1'b1;
          g_snp_until[r][g] = 30 + int'($urandom % 40);
          g_foreign_at[r][g] = g_snp_until[r][g];
          g_foreign_cmd[r][g] = RCMD_SET_SHARED;
        end
      end
      directed_r.push_back(r);
      directed_a.push_back(a);
      drain("snoop outcome window", 3000);
      gone = 0;
      kept = 0;
      lowered = 0;
      for (int g = 0; g < G; g++) begin
        if (g % 8 == 0) begin
          if (g_msg_cyc[r][g] == NEVER || g_msg_cyc[r][g] <= g_snp_until[r][g] || g_maybe_dirty[r][g]
              || g_rsv_known[r][g])
            fail($sformatf("snoop outcome window: granule %0d lowered to S, message at %0d %s",
                           g, g_msg_cyc[r][g], g_rsv_known[r][g] ? "with a line" : "without a line"));
          else lowered++;
        end else if (g_snp_gone[r][g]) begin
          if (g_msg_cyc[r][g] != NEVER)
            fail($sformatf("snoop outcome window: message for granule %0d after its snoop took it",
                           g));
          else gone++;
        end else if (g % 4 == 1) begin
          if (g_msg_cyc[r][g] == NEVER || g_msg_cyc[r][g] <= g_snp_until[r][g])
            fail($sformatf("snoop outcome window: granule %0d kept S but its message was at %0d",
                           g, g_msg_cyc[r][g]));
          else kept++;
        end
      end
      $display("snoop outcome window: %0d granules given up, %0d kept S, %0d lowered to S", gone,
               kept, lowered);
      if (gone != G / 4 || kept != G / 4 || lowered != G / 8)
        fail("snoop outcome window: not every granule reached");
    end

    // Regions of clean and dirty granules with every hold, foreign commands and snoops taking
    // claims, back-pressure everywhere
    alloc_pct = 8;
    hold_pct = 25;
    foreign_pct = 15;
    taken_pct = 30;
    upd_ready_pct = 60;
    rel_ready_pct = 50;
    msg_ready_pct = 70;
    alloc_ready_pct = 60;
    wb_ready_pct = 20;
    slice_lat_max = 20;
    single_pct = 25;
    beside_pct = 40;
    repeat (4000) @(posedge clk);
    alloc_pct = 0;
    drain("mixed recalls", 20000);
    single_pct = 0;
    beside_pct = 0;

    // Granule recalls alone and beside a region recall of their region. A snoop hold on one
    // recall's granules makes the other one release first. The last round puts an
    // uncorrectable region beside the granule recall, which must leave that granule alone.
    hold_pct = 0;
    foreign_pct = 0;
    wb_ready_pct = 5;
    for (int round = 0; round < 8; round++) begin
      rcl_alloc_t a;
      int single;
      int wide;
      int d;
      int g;
      d = round % D;
      g = int'($urandom % G);
      single = allocate(d, 1'b0, a, -1, g);
      g_state[single][g] = GS_U;
      g_dirty[single][g] = 1;
      a.gstates[2*g+:2] = GS_U;
      if (round % 4 == 1 || round % 4 == 3) g_snp_until[single][g] = 300;
      directed_r.push_back(single);
      directed_a.push_back(a);
      if (round % 4 == 0) begin
        drain("granule recall alone", 5000);
        continue;
      end
      while (!live_at(single, cyc)) @(posedge clk);
      wide = allocate(d, round % 4 == 3, a, single);
      if (round % 4 == 2) begin
        for (int other = 0; other < G; other++) begin
          if (g_present[wide][other]) g_snp_until[wide][other] = 300;
        end
      end
      directed_r.push_back(wide);
      directed_a.push_back(a);
      drain("granule recall beside a region recall", 5000);
      if (!live_at(single, rg_alloc_cyc[wide]))
        fail("the region recall was not allocated beside the granule recall");
      if ((round % 4 == 2) != (rg_rel_cyc[single] < rg_rel_cyc[wide]))
        fail($sformatf("round %0d: releases in the wrong order (granule %0d, region %0d)", round,
                       rg_rel_cyc[single], rg_rel_cyc[wide]));
      if (round % 4 == 3 && g_msg_cyc[wide][g] != NEVER)
        fail("the uncorrectable region recalled the granule recall's granule");
    end

    // Recall timeouts: a threshold of three units, and one answer in five held far past it
    tmo_units = 3;
    cfg.snp_timeout = 16'(tmo_units);
    tmo_phase = 1;
    late_pct = 20;
    wr_ready_pct = 60;
    alloc_pct = 6;
    repeat (4000) @(posedge clk);
    alloc_pct = 0;
    drain("recall timeouts", 20000);
    repeat (600) @(posedge clk);
    if (ans_q.size() != 0 || rpt_q.size() != 0) fail("late answers still waiting at the end");
    $display("timeouts: %0d clean, %0d dirty, %0d late answers discarded", fires_clean, fires_dirty,
             late_discards);
    $display("          %0d after the granule finished, %0d releases ahead of a late answer",
             fires_finished, early_releases);
    if (fires_clean == 0 || fires_dirty == 0 || late_discards == 0)
      fail("the timeout phase reached no clean or no dirty timeout, or no late answer");

    // Totals
    if (evt_count != messages) fail("recall events differ from messages");
    if (claims_made != claims_handed + claims_taken) fail("claims lost");
    if (claims_taken == 0) fail("no claim was taken by a snoop");
    if (count_singles(1) < 10 || beside_views == 0 || beside_orphans == 0)
      fail($sformatf("granule recalls not reached: %0d beside, %0d lookups of both, %0d orphans",
                     count_singles(1), beside_views, beside_orphans));
    if (lost_marks == 0 || set_uniques == 0 || late_answers == 0 || leaving_views == 0 ||
        released_claim_views == 0 || live_claim_views == 0)
      fail($sformatf(
           "a case was not reached: lost %0d, set-unique %0d, late %0d, leaving %0d, released %0d, live %0d",
           lost_marks,
           set_uniques,
           late_answers,
           leaving_views,
           released_claim_views,
           live_claim_views
           ));
    for (int r = 0; r < nreg; r++) begin
      for (int g = 0; g < G; g++) begin
        if (g_present[r][g] && g_msg_cyc[r][g] == NEVER && g_finish_cyc[r][g] == NEVER)
          fail("granule never recalled");
      end
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors (seed %0d)", errors, seed);
      $fatal(1);
    end
    $display("PASS: %0d regions, %0d messages, %0d claims (%0d taken), UE %0d cycles (seed %0d)",
             nreg, messages, claims_made, claims_taken, ue_worst, seed);
    $display("      lost marks %0d, set-unique %0d, late answers %0d, claims seen leaving %0d",
             lost_marks, set_uniques, late_answers, leaving_views);
    $display("      claims seen after their release %0d, in a live entry %0d", released_claim_views,
             live_claim_views);
    $display("      granule recalls %0d, %0d beside a region recall, %0d lookups of both, %0d orphans",
             count_singles(0), count_singles(1), beside_views, beside_orphans);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("FAIL: watchdog at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
