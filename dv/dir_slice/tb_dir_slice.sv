// Unit testbench of the directory slice against a transaction-level model of the directory
module tb_dir_slice;

  // The model keeps sets, ways and granule indices in plain integers, and its records carry
  // fields that only some operations read.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned DSLICE = 1;
  localparam int unsigned NUM_SRC = 6;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned OP_WAIT_LIMIT = 3000;
  localparam int unsigned UE_SLOTS = 4;
  localparam int unsigned NUM_KINDS = 7;  // six op kinds of the sources, then scrub
  localparam int unsigned KIND_SCRUB = 6;

  // Error codeword kinds used by the injection helpers
  localparam int unsigned CW_STATE = 0;
  localparam int unsigned CW_TAG0 = 1;
  localparam int unsigned CW_TAG1 = 2;
  localparam int unsigned CW_TAG_BOTH = 3;  // injection only: both tag copies in one write

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cfg_t       cfg;
  inj_t       inj;
  logic       init_done;
  logic       src_valid       [NUM_SRC];
  logic       src_ready       [NUM_SRC];
  dir_op_t    src_op          [NUM_SRC];
  logic       snp_res_valid;
  logic       trk_res_valid;
  logic       rcl_res_valid;
  dir_res_t   res;
  granule_t   trk_cam_granule;
  trk_cam_t   trk_cam;
  region_t    rcl_cam_region;
  gidx_t      rcl_cam_gidx;
  rcl_cam_t   rcl_cam;
  logic       trk_cmd_valid;
  trk_cmd_t   trk_cmd;
  logic       rcl_alloc_valid;
  rcl_alloc_t rcl_alloc;
  logic       rcl_slot_avail;
  logic       rcl_cmd_valid;
  rcl_cmd_t   rcl_cmd;
  // The model holds no atomic lines, so the atomic unit's lookup and commands stay idle.
  granule_t   atm_cam_granule;
  logic       atm_cmd_valid;
  atm_cmd_t   atm_cmd;
  logic       starve;
  err_event_t err;
  logic       evt_ce;
  logic       evt_ue;
  err_ext_t   err_ext;
  dir_ras_t   dir_ras;
  ras_dir_t   ras_dir;

  rpf_dir_slice #(
      .DSLICE(DSLICE)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_inj             (inj),
      .o_init_done       (init_done),
      .i_snp_lookup_valid(src_valid[0]),
      .o_snp_lookup_ready(src_ready[0]),
      .i_snp_lookup      (src_op[0]),
      .i_snp_update_valid(src_valid[1]),
      .o_snp_update_ready(src_ready[1]),
      .i_snp_update      (src_op[1]),
      .i_trk_update_valid(src_valid[2]),
      .o_trk_update_ready(src_ready[2]),
      .i_trk_update      (src_op[2]),
      .i_rcl_update_valid(src_valid[3]),
      .o_rcl_update_ready(src_ready[3]),
      .i_rcl_update      (src_op[3]),
      .i_trk_check_valid (src_valid[4]),
      .o_trk_check_ready (src_ready[4]),
      .i_trk_check       (src_op[4]),
      .i_rcl_op_valid    (src_valid[5]),
      .o_rcl_op_ready    (src_ready[5]),
      .i_rcl_op          (src_op[5]),
      .o_snp_res_valid   (snp_res_valid),
      .o_trk_res_valid   (trk_res_valid),
      .o_rcl_res_valid   (rcl_res_valid),
      .o_res             (res),
      .o_trk_cam_granule (trk_cam_granule),
      .i_trk_cam         (trk_cam),
      .o_rcl_cam_region  (rcl_cam_region),
      .o_rcl_cam_gidx    (rcl_cam_gidx),
      .i_rcl_cam         (rcl_cam),
      .o_atm_cam_granule (atm_cam_granule),
      .i_atm_cam         ('0),
      .i_snp_cam_fwd     (1'b0),
      .o_trk_cmd_valid   (trk_cmd_valid),
      .o_trk_cmd         (trk_cmd),
      .o_rcl_alloc_valid (rcl_alloc_valid),
      .o_rcl_alloc       (rcl_alloc),
      .i_rcl_slot_avail  (rcl_slot_avail),
      .o_rcl_cmd_valid   (rcl_cmd_valid),
      .o_rcl_cmd         (rcl_cmd),
      .o_atm_cmd_valid   (atm_cmd_valid),
      .o_atm_cmd         (atm_cmd),
      .o_starve          (starve),
      .o_err             (err),
      .o_evt_ce          (evt_ce),
      .o_evt_ue          (evt_ue),
      .o_err_ext         (err_ext),
      .o_ras             (dir_ras),
      .i_ras             (ras_dir)
  );

  // RAS UNIT PARTS OF THIS SLICE
  // The scrub walk and the uncorrectable-error queue of the RAS unit, with one port of the depth
  // that the model assumes. The interval timer is the testbench's own.
  logic [15:0] scrub_timer;
  logic        scrub_tick;
  logic        inj_read_now;
  set_t        inj_read_set;
  logic        ue_busy;
  logic        ue_done;

  assign scrub_tick = init_done && cfg.scrub_enable && (32'(scrub_timer) + 1 >= 32'(cfg.scrub_interval));

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done || !cfg.scrub_enable || scrub_tick) scrub_timer <= '0;
    else scrub_timer <= scrub_timer + 1'b1;
  end

  rpf_ras_scrub u_scrub (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_scrub_enable(cfg.scrub_enable),
      .i_tick        (scrub_tick),
      .i_inj_read    (inj_read_now || dir_ras.inj_land),
      .i_inj_set     (inj_read_now ? inj_read_set : set_t'(m_inj_set)),
      .o_valid       (ras_dir.scrub_valid),
      .i_ready       (dir_ras.scrub_ready),
      .o_set         (ras_dir.scrub_set)
  );

  rpf_ras_ue_queue #(
      .PORTS(1),
      .DEPTH(UE_SLOTS)
  ) u_ue_queue (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lookup_set    (dir_ras.ue_lookup_set),
      .o_known         (ras_dir.ue_known),
      .o_full          (ras_dir.ue_full),
      .i_insert_valid  (dir_ras.ue_insert),
      .i_insert_region (dir_ras.ue_insert_region),
      .i_insert_way    (dir_ras.ue_insert_way),
      .o_pending_valid (ras_dir.ue_pending),
      .o_pending_region(ras_dir.ue_pending_region),
      .o_pending_way   (ras_dir.ue_pending_way),
      .i_handoff       (dir_ras.ue_handoff),
      .i_release_valid (dir_ras.ue_release),
      .i_release_set   (dir_ras.ue_release_set),
      .i_release_way   (dir_ras.ue_release_way),
      .o_busy          (ue_busy),
      .o_done          (ue_done)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'(rng_state[62:31] % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // FAILURE LOG
  int unsigned failures;
  int unsigned checks;
  int unsigned cycle;
  string       phase;

  int unsigned failure_kinds[string];

  function automatic void fail(string what);
    string kind;
    failures++;
    kind = {phase, ": ", what.substr(0, (what.len() > 64) ? 63 : what.len() - 1)};
    if (!failure_kinds.exists(kind)) begin
      failure_kinds[kind] = 0;
      $display("FAIL [%s] cycle %0d: %s", phase, cycle, what);
    end
    failure_kinds[kind]++;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endfunction

  // MODEL: DIRECTORY
  logic        [1:0] m_gs              [NUM_SETS] [NUM_WAYS] [GRANULES_PER_REGION];
  bit                m_valid           [NUM_SETS] [NUM_WAYS];
  tag_t              m_tag             [NUM_SETS] [NUM_WAYS];
  logic        [6:0] m_plru            [NUM_SETS];
  bit                m_quarantine      [NUM_SETS];

  // Errors present in the RAM: 0 none, 1 single, 2 double, per codeword, seen from m_err_from
  int unsigned       m_err             [NUM_SETS] [NUM_WAYS] [                  3];
  int unsigned       m_err_from        [NUM_SETS] [NUM_WAYS];

  // Armed injection
  bit                m_inj_armed;
  int unsigned       m_inj_from;
  int unsigned       m_inj_set;
  int unsigned       m_inj_way;
  int unsigned       m_inj_code;
  int unsigned       m_inj_bits;
  int unsigned       injections_landed;

  // Uncorrectable ways known to the slice
  bit                m_ue_used         [UE_SLOTS];
  bit                m_ue_handed       [UE_SLOTS];
  int unsigned       m_ue_from         [UE_SLOTS];
  int unsigned       m_ue_set          [UE_SLOTS];
  int unsigned       m_ue_way          [UE_SLOTS];
  region_t           m_ue_region       [UE_SLOTS];

  // MODEL: TRACKER TABLE
  typedef struct packed {
    logic     wb_claimed;
    trk_id_t  wb_entry;
    line_id_t wb_line;
    logic     wb_unacked;  // the claim is past DBIDResp and waits for its Comp
    logic     up_unsent;
    logic     up_home;
    trk_id_t  up_entry;
    logic     rsp_held;
  } trk_row_t;

  trk_row_t          m_trk             [ granule_t];
  bit                m_rsp_coming      [ granule_t];

  // MODEL: RECALL ENGINE
  bit                m_rcl_used        [NUM_RECALL];
  region_t           m_rcl_region      [NUM_RECALL];
  bit                m_rcl_ue          [NUM_RECALL];
  int unsigned       m_rcl_since       [NUM_RECALL];
  logic        [1:0] m_rcl_gs          [NUM_RECALL] [GRANULES_PER_REGION];
  bit                m_rcl_msg         [NUM_RECALL] [GRANULES_PER_REGION];
  bit                m_rcl_claimed     [NUM_RECALL] [GRANULES_PER_REGION];
  line_id_t          m_rcl_line        [NUM_RECALL] [GRANULES_PER_REGION];
  bit                m_rcl_queued      [NUM_RECALL] [GRANULES_PER_REGION];
  bit                m_rcl_release     [NUM_RECALL];
  bit                m_rcl_single      [NUM_RECALL];  // granule entry
  int unsigned       m_rcl_gidx        [NUM_RECALL];
  int unsigned       recalls_allocated;
  int unsigned       singles_allocated;

  // Claims of released entries, until taken by a snoop or handed to the tracker. The cycle of
  // the last RCMD_TAKEN of each is kept as well, and the hand-off is held while the tracker is
  // full.
  line_id_t          m_orphan_line     [ granule_t];
  int unsigned       m_orphan_handoff  [ granule_t];
  int unsigned       m_orphan_taken    [ granule_t];
  bit                handoff_hold;
  int unsigned       claims_handed;
  int unsigned       wb_unacked_waits;  // writeback checks held for a claim's Comp
  int unsigned       ue_handoffs;

  // The region entry of a region
  function automatic int find_recall(region_t region);
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      if (m_rcl_used[entry] && !m_rcl_single[entry] && m_rcl_region[entry] == region) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // The granule entry of a granule
  function automatic int find_single(granule_t granule);
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      if (m_rcl_used[entry] && m_rcl_single[entry]
          && m_rcl_region[entry] == region_of_granule(granule)
          && m_rcl_gidx[entry] == gidx_of_granule(granule)) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // The entry that describes a granule: its granule entry, else its region entry
  function automatic int find_cover(granule_t granule);
    int entry;
    entry = find_single(granule);
    return (entry >= 0) ? entry : find_recall(region_of_granule(granule));
  endfunction

  function automatic int free_recalls();
    int count;
    count = 0;
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      count += m_rcl_used[entry] ? 0 : 1;
    end
    return count;
  endfunction

  // MODEL RESET
  function automatic void model_reset();
    for (int set = 0; set < NUM_SETS; set++) begin
      m_plru[set] = '0;
      m_quarantine[set] = 0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        m_valid[set][way] = 0;
        m_tag[set][way] = '0;
        m_err_from[set][way] = 0;
        for (int code = 0; code < 3; code++) begin
          m_err[set][way][code] = 0;
        end
        for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
          m_gs[set][way][granule] = GS_I;
        end
      end
    end
    m_inj_armed = 0;
    for (int slot = 0; slot < UE_SLOTS; slot++) begin
      m_ue_used[slot]   = 0;
      m_ue_handed[slot] = 0;
    end
    m_trk.delete();
    m_rsp_coming.delete();
    m_orphan_line.delete();
    m_orphan_handoff.delete();
    m_orphan_taken.delete();
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      m_rcl_used[entry] = 0;
      m_rcl_release[entry] = 0;
      m_rcl_single[entry] = 0;
      m_rcl_gidx[entry] = 0;
      for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
        m_rcl_queued[entry][granule] = 0;
      end
    end
  endfunction

  // PSEUDO-LRU
  function automatic logic [6:0] plru_touch(logic [6:0] bits, int way);
    logic [6:0] result;
    result = bits;
    result[0] = !way[2];
    result[1+way[2]] = !way[1];
    result[3+2*way[2]+way[1]] = !way[0];
    return result;
  endfunction

  // The lowest-numbered invalid way, else the lowest key with ties walked down the tree
  function automatic int choose_victim(int unsigned set);
    int unsigned key[NUM_WAYS];
    int unsigned best;
    bit tied[NUM_WAYS];
    int low;
    int size;
    int node;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (!m_valid[set][way]) return way;
    end
    best = 1000;
    for (int way = 0; way < NUM_WAYS; way++) begin
      key[way] = (m_valid[set][way] ? 64 : 0) + region_count(set, way);
      if (key[way] < best) begin
        best = key[way];
      end
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      tied[way] = key[way] == best;
    end
    low  = 0;
    size = NUM_WAYS;
    node = 0;
    while (size > 1) begin
      bit lower_any;
      bit upper_any;
      bit go_upper;
      lower_any = 0;
      upper_any = 0;
      for (int way = low; way < low + size / 2; way++) lower_any |= tied[way];
      for (int way = low + size / 2; way < low + size; way++) upper_any |= tied[way];
      go_upper = upper_any && (!lower_any || m_plru[set][node]);
      node = 2 * node + (go_upper ? 2 : 1);
      if (go_upper) low += size / 2;
      size /= 2;
    end
    return low;
  endfunction

  function automatic int unsigned region_count(int unsigned set, int unsigned way);
    int unsigned count;
    count = 0;
    for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      count += (m_gs[set][way][granule] != GS_I) ? 1 : 0;
    end
    return count;
  endfunction

  // EXPECTED OUTCOME OF ONE OPERATION
  typedef enum int {
    W_NONE,
    W_STATE,
    W_ALLOC,
    W_CLEAR
  } write_e;

  typedef struct {
    dir_res_t   res;
    bit         trk_cmd_valid;
    trk_cmd_t   trk_cmd;
    bit         alloc_valid;
    rcl_alloc_t alloc;
    bit         rcl_cmd_valid;
    rcl_cmd_t   rcl_cmd;
    write_e     write;
    int         target;
    logic [1:0] new_gs;
    bit         touch;
    bit         ce[NUM_WAYS];
    bit         keep[NUM_WAYS];  // uncorrectable or fatal: an injection does not rewrite it
    bit         ce_any;
    bit         ue_insert;
    int         ue_way;
    bit         fatal_new;
    int         err_way;
    err_type_e  err_type;
    bit         err_valid;
    tag_t       err_tag;
  } expect_t;

  typedef struct {
    bit          valid;
    int unsigned src;
    dir_op_t     op;
    int unsigned issued;
    expect_t     exp;
    bit          ready;
  } flight_t;

  function automatic expect_t empty_expect();
    expect_t e;
    e.res = '0;
    e.trk_cmd_valid = 0;
    e.trk_cmd = '0;
    e.alloc_valid = 0;
    e.alloc = '0;
    e.rcl_cmd_valid = 0;
    e.rcl_cmd = '0;
    e.write = W_NONE;
    e.target = 0;
    e.new_gs = '0;
    e.touch = 0;
    for (int way = 0; way < NUM_WAYS; way++) e.ce[way] = 0;
    e.ce_any = 0;
    e.ue_insert = 0;
    e.ue_way = 0;
    e.fatal_new = 0;
    e.err_way = 0;
    e.err_type = ERR_NONE;
    e.err_valid = 0;
    e.err_tag = '0;
    return e;
  endfunction

  function automatic flight_t empty_flight();
    flight_t flight;
    flight.valid = 0;
    flight.src = 0;
    flight.op = '0;
    flight.issued = 0;
    flight.exp = empty_expect();
    flight.ready = 0;
    return flight;
  endfunction

  function automatic int first_set(bit vec[NUM_WAYS]);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (vec[way]) return way;
    end
    return -1;
  endfunction

  function automatic bit ue_known(int unsigned set, int unsigned way);
    for (int slot = 0; slot < UE_SLOTS; slot++) begin
      if (m_ue_used[slot] && m_ue_set[slot] == set && m_ue_way[slot] == way) return 1;
    end
    return 0;
  endfunction

  function automatic bit ue_full();
    for (int slot = 0; slot < UE_SLOTS; slot++) begin
      if (!m_ue_used[slot]) return 0;
    end
    return 1;
  endfunction

  int unsigned corrected_set;  // set whose ways the P3 op of this cycle rewrote
  bit          corrected_now;

  function automatic expect_t decide(dir_op_t op, int unsigned when, bit slot_avail);
    expect_t e;
    region_t region;
    int unsigned set;
    tag_t tag;
    int unsigned gidx;
    int unsigned errs[NUM_WAYS][3];
    bit fatal[NUM_WAYS];
    bit ue[NUM_WAYS];
    bit hit[NUM_WAYS];
    int hit_way;
    bit hit_ue;
    bit normal_hit;
    bit quarantined;
    bit unknown;
    logic [1:0] dir_gs;
    int recall;
    bit orphan;
    bit taken_now;
    bit rcl_hit;
    bit rcl_live;
    logic [1:0] rcl_gs;
    bit rcl_msg;
    bit rcl_claimed;
    line_id_t rcl_line;
    bit rcl_ue;
    bit fresh;
    rcl_id_t rcl_entry;
    trk_row_t trk;
    bit upgrade;
    bit invalidating;
    bit any_ue;
    bit set_dirty;
    int victim;
    logic [1:0] seen;
    dir_res_e code;
    ssnp_op_e fwd;
    line_id_t line;

    e = empty_expect();
    region = region_of_granule(op.granule);
    set = set_of_region(region);
    tag = tag_of_region(region);
    gidx = gidx_of_granule(op.granule);

    // way view with the errors this op reads
    hit_way = -1;
    any_ue = 0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int code_idx = 0; code_idx < 3; code_idx++) begin
        errs[way][code_idx] = (m_err_from[set][way] <= when) ? m_err[set][way][code_idx] : 0;
      end
      fatal[way] = errs[way][CW_TAG0] == 2 && errs[way][CW_TAG1] == 2;
      ue[way] = m_valid[set][way] && errs[way][CW_STATE] == 2 && !fatal[way];
      e.keep[way] = ue[way] || fatal[way];
      e.ce[way] = !fatal[way] && !ue[way]
          && (errs[way][CW_STATE] != 0 || errs[way][CW_TAG0] != 0 || errs[way][CW_TAG1] != 0);
      hit[way] = m_valid[set][way] && !fatal[way] && m_tag[set][way] == tag;
      if (hit[way]) hit_way = way;
      any_ue |= ue[way];
      e.ce_any |= e.ce[way];
    end
    quarantined = m_quarantine[set] || (first_set(fatal) >= 0);
    hit_ue = hit_way >= 0 && ue[hit_way];
    normal_hit = hit_way >= 0 && !hit_ue;
    unknown = hit_ue || (quarantined && hit_way < 0);
    dir_gs = unknown ? GS_U : (hit_way >= 0 ? m_gs[set][hit_way][gidx] : GS_I);

    // An orphan claim hits on its own, as claimed with state I and no entry. The P2 merge of an
    // RCMD_TAKEN clears only the claim, so the op right behind the snoop that took an orphan
    // claim still sees the hit.
    recall = find_cover(op.granule);
    orphan = m_orphan_line.exists(op.granule);
    taken_now = m_orphan_taken.exists(op.granule) && m_orphan_taken[op.granule] == when;
    rcl_hit = recall >= 0 || orphan || taken_now;
    rcl_live = recall >= 0;
    rcl_gs = (recall >= 0) ? m_rcl_gs[recall][gidx] : GS_I;
    rcl_msg = recall >= 0 && m_rcl_msg[recall][gidx];
    rcl_claimed = orphan || (recall >= 0 && m_rcl_claimed[recall][gidx]);
    rcl_line = orphan ? m_orphan_line[op.granule] : rcl_claimed ? m_rcl_line[recall][gidx] : '0;
    rcl_ue = recall >= 0 && m_rcl_ue[recall];
    fresh = recall >= 0 && m_rcl_since[recall] == when;
    rcl_entry = (recall >= 0) ? rcl_id_t'(recall) : '0;
    if (fresh) rcl_entry = '0;

    trk = m_trk.exists(op.granule) ? m_trk[op.granule] : '0;
    upgrade = trk.up_unsent || trk.up_home;
    invalidating = op.snp_op == FSNP_UNIQUE || op.snp_op == FSNP_CLEAN_INVALID;
    set_dirty = e.ce_any || any_ue || (corrected_now && corrected_set == set);
    victim = choose_victim(set);

    code = DRES_DONE;
    fwd = SSNP_SHARED;
    line = '0;
    e.write = W_NONE;
    e.target = hit_way;

    case (op.opc)
      DOP_SNP_LOOKUP: begin
        if (trk.wb_claimed) begin
          code = DRES_TAKE_DATA;
          line = trk.wb_line;
          e.trk_cmd_valid = 1;
          e.trk_cmd = '{cmd: TCMD_WB_TAKEN, entry: trk.wb_entry};
        end else if (rcl_claimed) begin
          code = DRES_TAKE_DATA;
          line = rcl_line;
          e.rcl_cmd_valid = 1;
          e.rcl_cmd = '{cmd: RCMD_TAKEN, entry: rcl_entry, granule: op.granule};
        end else if (rcl_hit && rcl_msg) begin
          code = DRES_WAIT;
        end else if ((unknown || quarantined || rcl_ue || (rcl_live && rcl_gs != GS_I)
            || (normal_hit && dir_gs != GS_I)) && trk.rsp_held) begin
          code = DRES_HOLD_RSP;
        end else if (unknown || quarantined || rcl_ue || (rcl_live && rcl_gs != GS_I)
            || (normal_hit && dir_gs != GS_I)) begin
          code = DRES_FORWARD;
          fwd = (op.snp_op == FSNP_UNIQUE) ? SSNP_UNIQUE
              : (op.snp_op == FSNP_CLEAN_INVALID) ? SSNP_CLEAN_INVALID : SSNP_SHARED;
          if (invalidating && upgrade) begin
            e.trk_cmd_valid = 1;
            e.trk_cmd = '{cmd: TCMD_MARK_LOST, entry: trk.up_entry};
          end
        end else begin
          code = DRES_ANSWER_DIR;
        end
      end

      DOP_SNP_OUTCOME: begin
        // An answer of I ends the entry's granule, one of S lowers a granule it holds U
        if (rcl_live && !rcl_claimed && ((op.state == GS_I && rcl_gs != GS_I) ||
                                         (op.state == GS_S && rcl_gs == GS_U))) begin
          if (fresh) begin
            code = DRES_REPLAY;
          end else begin
            e.rcl_cmd_valid = 1;
            e.rcl_cmd = '{cmd: (op.state == GS_I) ? RCMD_GONE_CLEAN : RCMD_SET_SHARED,
                          entry: rcl_entry, granule: op.granule};
          end
        end
        if (code == DRES_DONE && normal_hit && dir_gs != GS_I) begin
          e.write  = W_STATE;
          e.new_gs = op.state;
        end
        if (op.state == GS_I && upgrade) begin
          e.trk_cmd_valid = 1;
          e.trk_cmd = '{cmd: TCMD_MARK_LOST, entry: trk.up_entry};
        end
        if (op.dirty && trk.wb_claimed) begin
          e.trk_cmd_valid = 1;
          e.trk_cmd = '{cmd: TCMD_WB_SUPERSEDED, entry: trk.wb_entry};
        end
      end

      DOP_CHECK: begin
        case (op.req)
          // An atomic acquisition or far atomic recalls its granule alone when the owning slice
          // holds it. It waits without a recall slot, and while any recall or claim covers the
          // granule.
          DREQ_ATOMIC_ACQ, DREQ_ATOMIC_FAR: begin
            if (rcl_hit || unknown) begin
              code = DRES_WAIT;
            end else if (normal_hit && dir_gs != GS_I) begin
              code = DRES_WAIT;
              if (slot_avail) begin
                e.write = W_STATE;
                e.new_gs = GS_I;
                e.target = hit_way;
                e.alloc_valid = 1;
                e.alloc.region = region;
                e.alloc.way = way_t'(hit_way);
                e.alloc.ue = 0;
                e.alloc.single = 1;
                e.alloc.gidx = gidx_t'(gidx);
                e.alloc.gstates = '0;
                e.alloc.gstates[2*gidx+:2] = dir_gs;
              end
            end
          end
          DREQ_CLEAN_UNIQUE: begin
            if ((rcl_hit && (rcl_gs != GS_I || orphan)) || !(normal_hit && dir_gs == GS_S)) begin
              code = DRES_CONVERT;
            end
          end
          DREQ_WRITEBACK: begin
            if (rcl_live && rcl_gs == GS_U && !rcl_claimed) begin
              // under error recovery the check waits for the slice's answer
              if (fresh || rcl_ue) begin
                code = DRES_WAIT;
              end else begin
                e.rcl_cmd_valid = 1;
                e.rcl_cmd = '{cmd: RCMD_CLAIM_BY_WB, entry: rcl_entry, granule: op.granule};
              end
            end else if (normal_hit && dir_gs == GS_U) begin
              e.write  = W_STATE;
              e.new_gs = GS_I;
            end else if (rcl_live && rcl_gs == GS_S && !rcl_claimed) begin
              // a snoop took the data and left S; the slice holds nothing after the completion
              if (fresh) begin
                code = DRES_WAIT;
              end else begin
                code = DRES_WB_TAKEN;
                e.rcl_cmd_valid = 1;
                e.rcl_cmd = '{cmd: RCMD_GONE_CLEAN, entry: rcl_entry, granule: op.granule};
              end
            end else if (hit_ue && !rcl_hit) begin
              code = DRES_WAIT;
            end else if (trk.wb_unacked) begin
              code = DRES_WAIT;
              wb_unacked_waits++;
            end else if (!(quarantined && hit_way < 0)) begin
              code = DRES_WB_TAKEN;
              if (normal_hit && dir_gs == GS_S) begin
                e.write  = W_STATE;
                e.new_gs = GS_I;
              end
              // The claim that holds the data, in the recall engine or the tracker, takes the stamp.
              // An orphan claim that a snoop took in the cycle before holds no data any more.
              if (rcl_claimed) begin
                e.trk_cmd_valid = 1;
                e.trk_cmd = '{cmd: TCMD_WB_INHERITED, entry: op.tag[TRK_ID_W-1:0]};
                line = rcl_line;
              end else if (trk.wb_claimed) begin
                e.trk_cmd_valid = 1;
                e.trk_cmd = '{cmd: TCMD_WB_INHERITED, entry: op.tag[TRK_ID_W-1:0]};
                line = trk.wb_line;
              end
            end
          end
          DREQ_EVICT: begin
            code = DRES_EVICT_DONE;
            if (normal_hit && dir_gs != GS_I) begin
              e.write  = W_STATE;
              e.new_gs = GS_I;
            end else if (rcl_live && rcl_gs != GS_I && !rcl_claimed) begin
              if (fresh) begin
                code = DRES_WAIT;
              end else begin
                e.rcl_cmd_valid = 1;
                e.rcl_cmd = '{cmd: RCMD_GONE_CLEAN, entry: rcl_entry, granule: op.granule};
              end
            end else if (hit_ue && !rcl_hit) begin
              code = DRES_WAIT;
            end
          end
          default: begin
            if (rcl_claimed || rcl_msg) code = DRES_WAIT;
          end
        endcase
      end

      DOP_COMPLETE: begin
        if (op.req == DREQ_READ_SHARED || op.req == DREQ_READ_UNIQUE
            || op.req == DREQ_CLEAN_UNIQUE) begin
          if (rcl_hit) begin
            // A claim that outlived its entry is not the live entry's, so nothing may name that
            // entry for it.
            if (op.req != DREQ_CLEAN_UNIQUE || fresh || !rcl_live || orphan) begin
              code = DRES_REPLAY;
            end else begin
              e.rcl_cmd_valid = 1;
              e.rcl_cmd = '{cmd: RCMD_SET_UNIQUE, entry: rcl_entry, granule: op.granule};
            end
          end else if (hit_ue) begin
            code = DRES_REPLAY;
          end else if (normal_hit) begin
            e.write  = W_STATE;
            e.new_gs = op.state;
            e.touch  = 1;
          end else if (quarantined) begin
            code = DRES_DONE;
          end else if (set_dirty || (m_valid[set][victim] && !slot_avail)) begin
            code = DRES_REPLAY;
          end else begin
            e.write  = W_ALLOC;
            e.target = victim;
            e.new_gs = op.state;
            e.touch  = 1;
            if (m_valid[set][victim]) begin
              e.alloc_valid = 1;
              e.alloc.region = region_join_tb(m_tag[set][victim], set);
              e.alloc.way = way_t'(victim);
              e.alloc.ue = 0;
              for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
                e.alloc.gstates[2*granule+:2] = m_gs[set][victim][granule];
              end
            end
          end
        end
      end

      DOP_RCL_OUTCOME: begin
        e.rcl_cmd_valid   = 1;
        e.rcl_cmd.entry   = op.tag[RCL_ID_W-1:0];
        e.rcl_cmd.granule = op.granule;
        if (!op.dirty) begin
          e.rcl_cmd.cmd = RCMD_GONE_CLEAN;
        end else if (rcl_gs == GS_U && !rcl_claimed && !trk.wb_claimed) begin
          e.rcl_cmd.cmd = RCMD_CLAIM;
        end else begin
          e.rcl_cmd.cmd = RCMD_DISCARD;
        end
        line = op.line;
      end

      DOP_RCL_RELEASE: begin
        e.rcl_cmd_valid = 1;
        e.rcl_cmd = '{cmd: RCMD_RELEASE, entry: op.tag[RCL_ID_W-1:0], granule: op.granule};
        if (hit_ue) begin
          e.write = W_CLEAR;
        end
      end

      default: begin
      end
    endcase

    // the higher of the way's state and a recall entry's, also beside a valid way
    seen = (rcl_hit && rcl_gs > dir_gs) ? rcl_gs : dir_gs;
    if (seen == 2'b11) seen = GS_U;
    e.res = '{
        opc: op.opc,
        tag: op.tag,
        res: code,
        state: gstate_e'(seen),
        fwd_op: fwd,
        line: line,
        ue: hit_ue || rcl_ue
    };

    // errors reported at P3
    e.fatal_new = (first_set(fatal) >= 0) && !m_quarantine[set];
    e.ue_insert = 0;
    if (!ue_full()) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (!e.ue_insert && ue[way] && !ue_known(
                set, way
            ) && !(e.write == W_CLEAR && way == hit_way)) begin
          e.ue_insert = 1;
          e.ue_way = way;
        end
      end
    end
    e.err_valid = 1;
    if (e.fatal_new) begin
      e.err_type = ERR_DIR_FATAL;
      e.err_way  = first_set(fatal);
      e.err_tag  = '0;
    end else if (e.ue_insert) begin
      e.err_type = ERR_DIR_UE;
      e.err_way  = e.ue_way;
      e.err_tag  = m_tag[set][e.ue_way];
    end else if (e.ce_any) begin
      e.err_type = ERR_DIR_CE;
      e.err_way  = first_set(e.ce);
      e.err_tag  = m_tag[set][e.err_way];
    end else begin
      e.err_valid = 0;
    end
    return e;
  endfunction

  function automatic region_t region_join_tb(tag_t tag, int unsigned set);
    return {tag, set_t'(set)};
  endfunction

  // APPLY AN OUTCOME AT THE END OF P3
  function automatic void apply(dir_op_t op, expect_t e, int unsigned now, rcl_id_t alloc_id);
    region_t region;
    int unsigned set;
    int unsigned gidx;
    bit written[NUM_WAYS];
    region = region_of_granule(op.granule);
    set = set_of_region(region);
    gidx = gidx_of_granule(op.granule);

    for (int way = 0; way < NUM_WAYS; way++) begin
      written[way] = e.ce[way];
    end
    if (injection_forced(set, now, e.keep)) written[m_inj_way] = 1;

    // directory row
    case (e.write)
      W_STATE: begin
        m_gs[set][e.target][gidx] = e.new_gs;
        if (region_count(set, e.target) == 0) begin
          m_valid[set][e.target] = 0;
        end
        written[e.target] = 1;
      end
      W_ALLOC: begin
        m_valid[set][e.target] = 1;
        m_tag[set][e.target]   = tag_of_region(region);
        for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
          m_gs[set][e.target][granule] = GS_I;
        end
        m_gs[set][e.target][gidx] = e.new_gs;
        written[e.target] = 1;
      end
      W_CLEAR: begin
        m_valid[set][e.target] = 0;
        for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
          m_gs[set][e.target][granule] = GS_I;
        end
        written[e.target] = 1;
        for (int slot = 0; slot < UE_SLOTS; slot++) begin
          if (m_ue_used[slot] && m_ue_set[slot] == set && m_ue_way[slot] == e.target) begin
            m_ue_used[slot] = 0;
          end
        end
      end
      default: begin
      end
    endcase
    if (e.touch) begin
      m_plru[set] = plru_touch(m_plru[set], e.target);
    end
    rewrite_ways(set, written, now);

    // error bookkeeping
    if (e.fatal_new) begin
      m_quarantine[set] = 1;
    end
    if (e.ue_insert) begin
      ue_insert(set, e.ue_way, region_join_tb(m_tag[set][e.ue_way], set), now);
    end
    corrected_now = e.ce_any;
    corrected_set = set;

    // tracker table
    if (op.opc == DOP_CHECK && e.res.res == DRES_DONE && op.req == DREQ_WRITEBACK) begin
      trk_row_t row;
      row = m_trk.exists(op.granule) ? m_trk[op.granule] : '0;
      row.wb_claimed = 1;
      row.wb_entry = op.tag[TRK_ID_W-1:0];
      row.wb_line = op.line;
      m_trk[op.granule] = row;
    end
    if (op.opc == DOP_CHECK && e.res.res == DRES_DONE && op.req == DREQ_CLEAN_UNIQUE) begin
      trk_row_t row;
      row = m_trk.exists(op.granule) ? m_trk[op.granule] : '0;
      row.up_unsent = 1;
      row.up_home = 0;
      row.up_entry = op.tag[TRK_ID_W-1:0];
      m_trk[op.granule] = row;
    end
    // A completion is followed by its slice response, which can stay unaccepted for a while. The
    // tracker shows it later, once no operation on the granule is in the pipeline.
    if (tracker_active && op.opc == DOP_COMPLETE && e.res.res == DRES_DONE && chance(50)) begin
      m_rsp_coming[op.granule] = 1;
    end
    if (m_trk.exists(op.granule)) begin
      if (op.opc == DOP_COMPLETE && op.req == DREQ_CLEAN_UNIQUE && e.res.res == DRES_DONE) begin
        m_trk[op.granule].up_unsent = 0;
        m_trk[op.granule].up_home   = 0;
      end
      if (e.trk_cmd_valid && e.trk_cmd.cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}) begin
        m_trk[op.granule].wb_claimed = 0;
      end
      if (e.trk_cmd_valid && e.trk_cmd.cmd == TCMD_MARK_LOST) begin
        m_trk[op.granule].up_unsent = 0;
        m_trk[op.granule].up_home   = 0;
      end
    end

    // recall engine
    if (e.alloc_valid) begin
      recall_alloc(alloc_id, e.alloc, now);
    end
    if (e.rcl_cmd_valid) begin
      recall_command(e.rcl_cmd, op, now);
    end
  endfunction

  // An armed injection makes the first operation in its set at P3 write its way, unless that way
  // is uncorrectable or fatal.
  function automatic bit injection_forced(int unsigned set, int unsigned now, bit keep[NUM_WAYS]);
    return m_inj_armed && now >= m_inj_from && m_inj_set == set && !keep[m_inj_way];
  endfunction

  // Ways rewritten clean lose their errors, and the armed injection lands on one of them.
  function automatic void rewrite_ways(int unsigned set, bit written[NUM_WAYS], int unsigned now);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (written[way]) begin
        for (int code = 0; code < 3; code++) begin
          m_err[set][way][code] = 0;
        end
        if (m_inj_armed && now >= m_inj_from && m_inj_set == set && m_inj_way == way) begin
          if (m_inj_code == CW_TAG_BOTH) begin
            m_err[set][way][CW_TAG0] = m_inj_bits;
            m_err[set][way][CW_TAG1] = m_inj_bits;
          end else begin
            m_err[set][way][m_inj_code] = m_inj_bits;
          end
          m_err_from[set][way] = now + 1;
          m_inj_armed = 0;
          injections_landed++;
        end
      end
    end
  endfunction

  function automatic void ue_insert(int unsigned set, int unsigned way, region_t region,
                                    int unsigned now);
    for (int slot = 0; slot < UE_SLOTS; slot++) begin
      if (!m_ue_used[slot]) begin
        m_ue_used[slot] = 1;
        m_ue_handed[slot] = 0;
        m_ue_from[slot] = now + 1;
        m_ue_set[slot] = set;
        m_ue_way[slot] = way;
        m_ue_region[slot] = region;
        return;
      end
    end
    fail("model UE table overflow");
  endfunction

  function automatic void recall_alloc(rcl_id_t id, rcl_alloc_t alloc, int unsigned now);
    if (m_rcl_used[id]) begin
      fail("recall id already in use");
    end
    m_rcl_used[id] = 1;
    m_rcl_region[id] = alloc.region;
    m_rcl_ue[id] = alloc.ue;
    m_rcl_since[id] = now;
    m_rcl_release[id] = 0;
    m_rcl_single[id] = alloc.single;
    m_rcl_gidx[id] = alloc.gidx;
    for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      m_rcl_gs[id][granule] = alloc.gstates[2*granule+:2];
      // a granule entry keeps its granule from a region entry beside it
      if (!alloc.single && find_single(granule_join(alloc.region, gidx_t'(granule))) >= 0) begin
        m_rcl_gs[id][granule] = GS_I;
      end
      m_rcl_msg[id][granule] = 0;
      m_rcl_claimed[id][granule] = 0;
      m_rcl_line[id][granule] = '0;
      m_rcl_queued[id][granule] = 0;
    end
    if (alloc.single) singles_allocated++;
    recalls_allocated++;
  endfunction

  function automatic void recall_command(rcl_cmd_t command, dir_op_t op, int unsigned now);
    int entry;
    int unsigned gidx;
    entry = (command.cmd == RCMD_RELEASE) ? int'(command.entry) : find_cover(command.granule);
    gidx  = gidx_of_granule(command.granule);
    if (op.opc == DOP_RCL_OUTCOME && command.cmd != RCMD_RELEASE) begin
      if (op.tag[RCL_ID_W-1:0] < NUM_RECALL) begin
        m_rcl_queued[op.tag[RCL_ID_W-1:0]][gidx] = 0;
      end
    end
    if (command.cmd == RCMD_TAKEN && m_orphan_line.exists(command.granule)) begin
      m_orphan_line.delete(command.granule);
      m_orphan_handoff.delete(command.granule);
      m_orphan_taken[command.granule] = now;
      return;
    end
    if (entry < 0) begin
      return;
    end
    case (command.cmd)
      RCMD_GONE_CLEAN: begin
        m_rcl_gs[entry][gidx] = GS_I;
        if (op.opc == DOP_RCL_OUTCOME) m_rcl_msg[entry][gidx] = 0;
      end
      RCMD_CLAIM: begin
        m_rcl_gs[entry][gidx] = GS_I;
        m_rcl_claimed[entry][gidx] = 1;
        m_rcl_line[entry][gidx] = op.line;
        m_rcl_msg[entry][gidx] = 0;
      end
      RCMD_CLAIM_BY_WB: m_rcl_gs[entry][gidx] = GS_I;
      RCMD_DISCARD: m_rcl_msg[entry][gidx] = 0;
      RCMD_SET_UNIQUE: m_rcl_gs[entry][gidx] = GS_U;
      RCMD_SET_SHARED: m_rcl_gs[entry][gidx] = GS_S;
      RCMD_TAKEN: m_rcl_claimed[entry][gidx] = 0;
      RCMD_RELEASE: begin
        m_rcl_used[entry] = 0;
        m_rcl_release[entry] = 0;
        for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
          if (m_rcl_claimed[entry][granule]) begin
            granule_t name;
            name = granule_join(m_rcl_region[entry], gidx_t'(granule));
            m_orphan_line[name] = m_rcl_line[entry][granule];
            m_orphan_handoff[name] = now + 3 + rnd(4);
            m_rcl_claimed[entry][granule] = 0;
          end
        end
      end
      default: begin
      end
    endcase
  endfunction

  // SOURCES
  dir_op_t     queue_op                                                [NUM_SRC] [$];
  int unsigned queue_from                                              [NUM_SRC] [$];
  bit          presenting                                              [NUM_SRC];
  int unsigned wait_cycles                                             [NUM_SRC];
  bit          hold_snoops;  // the fabric port withholds snoop lookups
  bit          retry_waits;  // sources reissue after WAIT and REPLAY
  int unsigned ops_done;

  function automatic int unsigned source_of(dir_opc_e opc);
    case (opc)
      DOP_SNP_LOOKUP: return 0;
      DOP_SNP_OUTCOME: return 1;
      DOP_COMPLETE: return 2;
      DOP_RCL_OUTCOME: return 3;
      DOP_CHECK: return 4;
      default: return 5;
    endcase
  endfunction

  function automatic void push(dir_op_t op, int unsigned delay);
    int unsigned src;
    src = source_of(op.opc);
    queue_op[src].push_back(op);
    queue_from[src].push_back(cycle + delay);
  endfunction

  function automatic int unsigned queued();
    int unsigned count;
    count = 0;
    for (int src = 0; src < NUM_SRC; src++) count += queue_op[src].size();
    return count;
  endfunction

  // PIPELINE MIRROR
  flight_t p1;
  flight_t p2;
  flight_t p3;
  flight_t accepted;

  // Scrub ops are issued by the slice itself when the scrub port handshakes, so they are
  // mirrored from that port beside the ops of the sources.
  typedef struct {
    bit   valid;
    set_t set;
  } scrub_flight_t;

  scrub_flight_t scrub_now;
  scrub_flight_t scrub_p1;
  scrub_flight_t scrub_p2;
  scrub_flight_t scrub_p3;
  bit      slot_next;
  bit      slot_block;
  bit      slot_always;

  // Pair coverage by distance 1 to 3 in one set
  bit      pair_seen   [NUM_KINDS][NUM_KINDS][3];

  function automatic int kind_of(dir_opc_e opc);
    case (opc)
      DOP_SNP_LOOKUP: return 0;
      DOP_SNP_OUTCOME: return 1;
      DOP_CHECK: return 2;
      DOP_COMPLETE: return 3;
      DOP_RCL_OUTCOME: return 4;
      DOP_RCL_RELEASE: return 5;
      default: return KIND_SCRUB;
    endcase
  endfunction

  function automatic bit granule_busy(granule_t granule);
    return (p1.valid && p1.op.granule == granule) || (p2.valid && p2.op.granule == granule)
        || (p3.valid && p3.op.granule == granule)
        || (accepted.valid && accepted.op.granule == granule);
  endfunction

  // RANDOM TRAFFIC
  int unsigned pool_sets;
  int unsigned pool_tags;
  int unsigned pool_granules;
  int unsigned traffic_rate;
  int unsigned inject_rate;
  int unsigned ue_inject_rate;

  function automatic granule_t pool_granule();
    region_t region;
    region = {tag_t'(rnd(pool_tags) * 3 + 1), set_t'(7 + 40 * rnd(pool_sets))};
    return granule_join(region, gidx_t'(rnd(pool_granules) * 5));
  endfunction

  function automatic dir_op_t random_op();
    dir_op_t op;
    int unsigned pick;
    op = '0;
    op.granule = pool_granule();
    op.tag = 8'(rnd(64));
    op.line = line_id_t'(rnd(96));
    pick = rnd(100);
    if (pick < 22) begin
      op.opc = DOP_SNP_LOOKUP;
      op.snp_op = fsnp_op_e'(rnd(3));
      op.tag = 8'(rnd(32));
    end else if (pick < 36) begin
      op.opc   = DOP_SNP_OUTCOME;
      op.state = chance(50) ? GS_I : GS_S;
    end else if (pick < 66) begin
      op.opc = DOP_CHECK;
      op.req = dir_req_e'(rnd(7));
    end else begin
      op.opc = DOP_COMPLETE;
      pick = rnd(100);
      op.req = (pick < 40) ? DREQ_READ_SHARED : (pick < 75) ? DREQ_READ_UNIQUE
             : (pick < 95) ? DREQ_CLEAN_UNIQUE : DREQ_ATOMIC_ACQ;
      op.state = (op.req == DREQ_READ_SHARED && chance(60)) ? GS_S : GS_U;
    end
    return op;
  endfunction

  // The recall engine model sends messages and reports answers and releases.
  function automatic void recall_engine_step();
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      bit busy;
      if (!m_rcl_used[entry]) continue;
      busy = 0;
      for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
        granule_t name;
        name = granule_join(m_rcl_region[entry], gidx_t'(granule));
        if (m_rcl_gs[entry][granule] != GS_I && !m_rcl_msg[entry][granule] && !granule_busy(
                name
            ) && chance(
                30
            )) begin
          m_rcl_msg[entry][granule] = 1;
        end
        if (m_rcl_msg[entry][granule] && !m_rcl_queued[entry][granule] && chance(40)) begin
          dir_op_t op;
          op = '0;
          op.opc = DOP_RCL_OUTCOME;
          op.granule = name;
          op.tag = 8'(entry);
          op.state = GS_I;
          op.dirty = (m_rcl_gs[entry][granule] == GS_U) && chance(50);
          op.line = line_id_t'(rnd(96));
          m_rcl_queued[entry][granule] = 1;
          push(op, rnd(3));
        end
        busy |= m_rcl_gs[entry][granule] != GS_I || m_rcl_msg[entry][granule]
            || m_rcl_queued[entry][granule];
      end
      if (!busy && !m_rcl_release[entry] && chance(50)) begin
        dir_op_t op;
        op = '0;
        op.opc = DOP_RCL_RELEASE;
        op.granule = granule_join(m_rcl_region[entry], '0);
        op.tag = 8'(entry);
        m_rcl_release[entry] = 1;
        push(op, rnd(3));
      end
    end
  endfunction

  // Tracker events that are not decided at P3
  function automatic void tracker_step();
    granule_t shown[$];
    foreach (m_rsp_coming[granule]) begin
      if (!granule_busy(granule)) shown.push_back(granule);
    end
    foreach (shown[index]) begin
      trk_row_t row;
      row = m_trk.exists(shown[index]) ? m_trk[shown[index]] : '0;
      row.rsp_held = 1;
      m_trk[shown[index]] = row;
      m_rsp_coming.delete(shown[index]);
    end
    foreach (m_trk[granule]) begin
      if (granule_busy(granule)) continue;
      if (m_trk[granule].wb_unacked && chance(10)) m_trk[granule].wb_unacked = 0;
      if (m_trk[granule].wb_claimed && chance(5)) begin
        m_trk[granule].wb_claimed = 0;
        m_trk[granule].wb_unacked = chance(50);
      end
      if (m_trk[granule].rsp_held && chance(10)) m_trk[granule].rsp_held = 0;
      if (m_trk[granule].up_unsent && chance(10)) begin
        m_trk[granule].up_unsent = 0;
        m_trk[granule].up_home   = 1;
      end else if (m_trk[granule].up_home && chance(4)) begin
        m_trk[granule].up_home = 0;
      end
    end
  endfunction

  // The recall engine hands an orphan claim to the tracker as a claimed writeback a few cycles
  // after the release. It waits while the granule is in the pipeline, so that every lookup made
  // before the hand-off is answered and decided on the same side of it.
  function automatic void claim_handoff_step();
    granule_t leaving[$];
    foreach (m_orphan_line[name]) begin
      bit chained;
      chained = m_trk.exists(name) && m_trk[name].wb_claimed;
      if (!handoff_hold && !chained && !granule_busy(name) && cycle >= m_orphan_handoff[name]) begin
        leaving.push_back(name);
      end
    end
    foreach (leaving[index]) begin
      trk_row_t row;
      granule_t name;
      name = leaving[index];
      row = m_trk.exists(name) ? m_trk[name] : '0;
      row.wb_claimed = 1;
      row.wb_entry = trk_id_t'(rnd(64));
      row.wb_line = m_orphan_line[name];
      m_trk[name] = row;
      m_orphan_line.delete(name);
      m_orphan_handoff.delete(name);
      claims_handed++;
    end
  endfunction

  // INJECTION
  inj_t inj_next;

  function automatic void arm_injection(int unsigned set, int unsigned way, int unsigned code,
                                        int unsigned bits);
    inj_t request;
    int unsigned width;
    int unsigned first;
    int unsigned second;
    width = (code == CW_STATE) ? 72 : 38;
    first = rnd(width);
    second = (first + 1 + rnd(width - 1)) % width;
    request = '0;
    request.valid = 1;
    request.dslice = dslice_id_t'(DSLICE);
    request.set = set_t'(set);
    request.way = way_t'(way);
    request.tag_copies = 2'(code);
    request.mask = 72'(1) << first;
    if (bits == 2) request.mask |= 72'(1) << second;
    inj_next = request;
    inj_read_set = set_t'(set);
    m_inj_armed = 1;
    m_inj_from = cycle + 2;
    m_inj_set = set;
    m_inj_way = way;
    m_inj_code = code;
    m_inj_bits = bits;
  endfunction

  // RAM BACKDOOR
  localparam int unsigned MACROS = (148 * NUM_WAYS + 63) / 64;

  bit                          poke_now;
  int unsigned                 poke_set;
  logic        [MACROS*64-1:0] poke_row;

  // The macros of a netlist have flat instance names, so there the backdoor is left out, a poke
  // corrupts nothing, and the scrub walk runs over clean codewords.
`ifndef RPF_NETLIST
  for (genvar column = 0; column < MACROS; column++) begin : g_poke
    always @(negedge clk) begin
      if (poke_now) begin
        dut.u_ram.g_macro.g_column[column].u_macro.words[poke_set] ^= poke_row[column*64+:64];
      end
    end
  end
`endif

  // Flips bits of one codeword in the RAM. The pipeline must be empty.
  task automatic poke(int unsigned set, int unsigned way, int unsigned code, int unsigned bits);
    int unsigned width;
    int unsigned base;
    int unsigned first;
    int unsigned second;
    width = (code == CW_STATE) ? 72 : 38;
    base = way * 148 + ((code == CW_STATE) ? 0 : (code == CW_TAG0) ? 72 : 110);
    first = rnd(width);
    second = (first + 1 + rnd(width - 1)) % width;
    poke_row = '0;
    poke_row[base+first] = 1'b1;
    if (bits == 2) poke_row[base+second] = 1'b1;
    poke_set = set;
`ifndef RPF_NETLIST
    poke_now = 1;
    m_err[set][way][code] = bits;
    m_err_from[set][way] = cycle + 3;
`endif
    step();
    poke_now = 0;
    run(3);
  endtask

  // CYCLE LOOP
  bit          running;
  bit          in_reset;
  int unsigned error_reports;
  int unsigned ce_events;
  int unsigned ue_events;
  int unsigned fatal_reports;

  task automatic drive_inputs();
    // table lookups answer the query of the op now in P2
    begin
      trk_row_t row;
      int entry;
      int single;
      granule_t orphan;
      row = m_trk.exists(trk_cam_granule) ? m_trk[trk_cam_granule] : '0;
      trk_cam = '0;
      trk_cam.any = chance(50);
      trk_cam.wb_claimed = row.wb_claimed;
      trk_cam.wb_entry = row.wb_entry;
      trk_cam.wb_line = row.wb_line;
      trk_cam.wb_unacked = row.wb_unacked;
      trk_cam.upgrade_unsent = row.up_unsent;
      trk_cam.upgrade_at_home = row.up_home;
      trk_cam.upgrade_entry = row.up_entry;
      trk_cam.rsp_unaccepted = row.rsp_held;
      rcl_cam = '0;
      rcl_cam.claim_line = line_id_t'(rnd(96));
      entry = find_recall(rcl_cam_region);
      if (entry >= 0) begin
        rcl_cam.region = '{
            hit: 1,
            entry: rcl_id_t'(entry),
            gstate: gstate_e'(m_rcl_gs[entry][rcl_cam_gidx]),
            msg_sent: m_rcl_msg[entry][rcl_cam_gidx],
            ue: m_rcl_ue[entry]
        };
      end
      single = find_single(granule_join(rcl_cam_region, rcl_cam_gidx));
      if (single >= 0) begin
        rcl_cam.single = '{
            hit: 1,
            entry: rcl_id_t'(single),
            gstate: gstate_e'(m_rcl_gs[single][rcl_cam_gidx]),
            msg_sent: m_rcl_msg[single][rcl_cam_gidx],
            ue: 0
        };
      end
      if (entry >= 0 && m_rcl_claimed[entry][rcl_cam_gidx]) begin
        rcl_cam.claimed = 1;
        rcl_cam.claim_line = m_rcl_line[entry][rcl_cam_gidx];
      end
      if (single >= 0 && m_rcl_claimed[single][rcl_cam_gidx]) begin
        rcl_cam.claimed = 1;
        rcl_cam.claim_line = m_rcl_line[single][rcl_cam_gidx];
      end
      orphan = granule_join(rcl_cam_region, rcl_cam_gidx);
      if (m_orphan_line.exists(orphan)) begin
        rcl_cam.claimed = 1;
        rcl_cam.claim_line = m_orphan_line[orphan];
        rcl_cam.orphan = 1;
      end
      rcl_cam = rcl_cam_combine(rcl_cam);
    end

    rcl_slot_avail = slot_next;
    inj = inj_next;
    inj_read_now = inj_next.valid;
    inj_next = '0;

    for (int src = 0; src < NUM_SRC; src++) begin
      if (!presenting[src] && queue_op[src].size() > 0 && queue_from[src][0] <= cycle
          && !(src == 0 && hold_snoops) && !in_reset) begin
        presenting[src] = 1;
      end
      src_valid[src] = presenting[src];
      src_op[src] = presenting[src] ? queue_op[src][0] : dir_op_t'(rnd(1 << 30));
    end
  endtask

  // Checks one stage-3 operation against its expected outcome.
  task automatic check_p3();
    bit any_result;
    any_result = snp_res_valid || trk_res_valid || rcl_res_valid;
    corrected_now = 0;
    if (!p3.valid) begin
      check(!any_result, "result with no operation in P3");
      check(!trk_cmd_valid, "tracker command with no operation in P3");
      check(!rcl_cmd_valid, "recall command with no operation in P3");
      check(!(rcl_alloc_valid && !rcl_alloc.ue), "victim hand-off with no operation in P3");
      scrub_reports();
      return;
    end
    begin
      expect_t e;
      bit exp_snp;
      bit exp_trk;
      bit exp_rcl;
      rcl_id_t alloc_id;
      e = p3.exp;
      exp_snp = p3.src <= 1;
      exp_trk = p3.src == 2 || p3.src == 4;
      exp_rcl = p3.src == 3 || p3.src == 5;
      check(snp_res_valid == exp_snp && trk_res_valid == exp_trk && rcl_res_valid == exp_rcl,
            $sformatf("result valid to the wrong source (opc %0d)", p3.op.opc));
      check(res == e.res, $sformatf(
            "result opc %0d granule %h: got res %0d state %0d fwd %0d line %0d ue %0d tag %0d, want res %0d state %0d fwd %0d line %0d ue %0d tag %0d",
            p3.op.opc,
            p3.op.granule,
            res.res,
            res.state,
            res.fwd_op,
            res.line,
            res.ue,
            res.tag,
            e.res.res,
            e.res.state,
            e.res.fwd_op,
            e.res.line,
            e.res.ue,
            e.res.tag
            ));
      check(trk_cmd_valid == e.trk_cmd_valid && (!e.trk_cmd_valid || trk_cmd == e.trk_cmd),
            $sformatf(
            "tracker command: got %0d %0d/%0d, want %0d %0d/%0d",
            trk_cmd_valid,
            trk_cmd.cmd,
            trk_cmd.entry,
            e.trk_cmd_valid,
            e.trk_cmd.cmd,
            e.trk_cmd.entry
            ));
      check(rcl_cmd_valid == e.rcl_cmd_valid && (!e.rcl_cmd_valid || rcl_cmd == e.rcl_cmd),
            $sformatf(
            "recall command: got %0d %0d/%0d, want %0d %0d/%0d",
            rcl_cmd_valid,
            rcl_cmd.cmd,
            rcl_cmd.entry,
            e.rcl_cmd_valid,
            e.rcl_cmd.cmd,
            e.rcl_cmd.entry
            ));
      if (e.alloc_valid) begin
        check(rcl_alloc_valid && rcl_alloc == e.alloc, $sformatf(
              "victim hand-off: got %0d region %h way %0d, want region %h way %0d",
              rcl_alloc_valid,
              rcl_alloc.region,
              rcl_alloc.way,
              e.alloc.region,
              e.alloc.way
              ));
      end else begin
        check(!(rcl_alloc_valid && !rcl_alloc.ue), "unexpected victim hand-off");
      end
      check_error(e.err_valid, e.err_type, region_of_granule(p3.op.granule), e.err_way, e.err_tag);
      check(evt_ce == e.ce_any, "corrected-error event");
      check(evt_ue == e.ue_insert, "uncorrectable-error event");
      alloc_id = '0;
      if (e.alloc_valid) begin
        for (int entry = NUM_RECALL - 1; entry >= 0; entry--) begin
          if (!m_rcl_used[entry]) alloc_id = rcl_id_t'(entry);
        end
      end
      apply(p3.op, e, cycle, alloc_id);
      ops_done++;
      if (retry_waits && (e.res.res == DRES_WAIT || e.res.res == DRES_REPLAY)) begin
        push(p3.op, rnd(6));
      end
    end
  endtask

  task automatic check_error(bit want, err_type_e kind, region_t region, int way, tag_t tag);
    check(err.valid == want, $sformatf("error report valid %0d, want %0d", err.valid, want));
    if (want && err.valid) begin
      check(
          err.err == kind && err.unit == UNIT_DIR && err.set == set_of_region(region
          ) && int'(err.way) == way, $sformatf(
          "error report %0d set %0d way %0d, want %0d way %0d", err.err, err.set, err.way, kind, way
          ));
      check(err.syndrome != '0, "error report with a zero syndrome");
      if (kind == ERR_DIR_FATAL) begin
        check(err.addr == '0, $sformatf("fatal error report address %h, want zero", err.addr));
      end else begin
        check(err.addr == {region_join_tb(tag, set_of_region(region)), 11'b0}, $sformatf(
              "error report address %h, want %h", err.addr, {
              region_join_tb(tag, set_of_region(region)), 11'b0}));
      end
    end
  endtask

  // Reports from a scrub op in P3, which the testbench did not issue.
  task automatic scrub_reports();
    int unsigned set;
    bit ce[NUM_WAYS];
    bit ue[NUM_WAYS];
    bit fatal[NUM_WAYS];
    bit keep[NUM_WAYS];
    bit written[NUM_WAYS];
    bit any;
    if (!scrub_p3.valid) begin
      check(!err.valid && !evt_ce && !evt_ue, "error report with no operation in P3");
      return;
    end
    set = scrub_p3.set;
    check(!err.valid || err.set == set_t'(set), "scrub report of another set");
    any = 0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      bit seen;
      seen = m_err_from[set][way] + 1 <= cycle;
      fatal[way] = seen && m_err[set][way][CW_TAG0] == 2 && m_err[set][way][CW_TAG1] == 2;
      ue[way] = seen && m_valid[set][way] && m_err[set][way][CW_STATE] == 2 && !fatal[way];
      ce[way] = seen && !fatal[way] && !ue[way] && (m_err[set][way][CW_STATE] != 0
          || m_err[set][way][CW_TAG0] != 0 || m_err[set][way][CW_TAG1] != 0);
      any |= ce[way];
      keep[way] = ue[way] || fatal[way];
      written[way] = ce[way];
    end
    if (injection_forced(set, cycle, keep)) written[m_inj_way] = 1;
    check(err.valid == (evt_ce || evt_ue || (first_set(fatal) >= 0 && !m_quarantine[set])),
          "scrub error event without a report");
    if (err.valid && err.err == ERR_DIR_FATAL) begin
      check(first_set(fatal) == int'(err.way) && !m_quarantine[set], "scrub fatal report");
      check(err.addr == '0, $sformatf("scrub fatal report address %h, want zero", err.addr));
      m_quarantine[set] = 1;
    end
    if (evt_ue) begin
      int way;
      way = -1;
      for (int candidate = NUM_WAYS - 1; candidate >= 0; candidate--) begin
        if (ue[candidate] && !ue_known(set, candidate)) way = candidate;
      end
      check(way >= 0 && !ue_full(), "scrub uncorrectable report with no such way");
      if (err.err == ERR_DIR_UE) check(int'(err.way) == way, "scrub uncorrectable report way");
      if (way >= 0 && !ue_full()) begin
        ue_insert(set, way, region_join_tb(m_tag[set][way], set), cycle);
      end
    end
    check(evt_ce == any, "scrub corrected-error event");
    if (err.valid && err.err == ERR_DIR_CE) begin
      check(first_set(ce) == int'(err.way), "scrub corrected report way");
      check(err.addr == {region_join_tb(m_tag[set][err.way], set), 11'b0},
            $sformatf("scrub corrected report address %h, tag %h", err.addr, m_tag[set][err.way]));
    end
    rewrite_ways(set, written, cycle);
    if (evt_ce) begin
      corrected_now = 1;
      corrected_set = set;
    end
  endtask

  // A hand-off of an uncorrectable way from the slice's own table
  task automatic check_ue_handoff();
    bit expect_any;
    bit matched;
    expect_any = rcl_slot_avail && !(p3.valid && p3.exp.alloc_valid);
    begin
      bit pending;
      pending = 0;
      for (int slot = 0; slot < UE_SLOTS; slot++) begin
        pending |= m_ue_used[slot] && !m_ue_handed[slot] && m_ue_from[slot] <= cycle;
      end
      expect_any &= pending;
    end
    if (!(rcl_alloc_valid && rcl_alloc.ue)) begin
      check(!expect_any, "uncorrectable way pending but not handed off");
      return;
    end
    check(expect_any, "unexpected uncorrectable hand-off");
    matched = 0;
    for (int slot = 0; slot < UE_SLOTS; slot++) begin
      if (!matched && m_ue_used[slot] && !m_ue_handed[slot] && m_ue_region[slot] == rcl_alloc.region
          && int'(rcl_alloc.way) == m_ue_way[slot]) begin
        matched = 1;
        m_ue_handed[slot] = 1;
      end
    end
    check(matched, "uncorrectable hand-off of an unknown way");
    for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      check(rcl_alloc.gstates[2*granule+:2] == GS_U, "uncorrectable hand-off not all unique");
    end
    if (matched) begin
      rcl_id_t id;
      id = '0;
      for (int entry = NUM_RECALL - 1; entry >= 0; entry--) begin
        if (!m_rcl_used[entry]) id = rcl_id_t'(entry);
      end
      recall_alloc(id, rcl_alloc, cycle);
      ue_handoffs++;
    end
  endtask

  // Starvation as seen by the sources
  task automatic check_starvation();
    bit want;
    want = 0;
    for (int src = 1; src < NUM_SRC; src++) begin
      if (src_valid[src] && cfg.starve_limit != 0 && wait_cycles[src] >= cfg.starve_limit) begin
        want = 1;
      end
    end
    // Scrub waits are not visible here, so only a missing starve signal is an error.
    check(!(want && !starve), "source starved without o_starve");
  endtask

  bit retry_refused;  // a retried lookup gave up the last slot

  task automatic sample ();
    bit one;
    check_starvation();
    // acceptance
    scrub_now.valid = ras_dir.scrub_valid && dir_ras.scrub_ready;
    scrub_now.set = ras_dir.scrub_set;
    accepted = empty_flight();
    one = 0;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (src_valid[src] && src_ready[src]) begin
        check(!one, "two sources accepted in one cycle");
        one = 1;
        accepted.valid = 1;
        accepted.src = src;
        accepted.op = queue_op[src][0];
        accepted.issued = cycle;
        void'(queue_op[src].pop_front());
        void'(queue_from[src].pop_front());
        presenting[src]  = 0;
        wait_cycles[src] = 0;
      end else if (src_valid[src] && init_done) begin
        wait_cycles[src]++;
        check(wait_cycles[src] < OP_WAIT_LIMIT, $sformatf("source %0d waits forever", src));
      end
    end
    // A retried lookup may leave one slot to another source, never two in a row.
    check(!(src_valid[0] && !src_ready[0] && init_done && (!src_op[0].retry || retry_refused)),
          "snoop lookup not taken first");
    retry_refused = src_valid[0] && !src_ready[0] && init_done;
    if (!src_valid[0] && init_done) begin
      bit any_valid;
      any_valid = 0;
      for (int src = 1; src < NUM_SRC; src++) any_valid |= src_valid[src];
      // A starving scrub may take the slot ahead of the sources.
      check(!any_valid || one || scrub_now.valid, "free slot left unused");
    end
    check(!(one && scrub_now.valid), "a scrub and a source accepted in one cycle");
`ifndef RPF_NETLIST
    check(dut.issue.valid == (one || scrub_now.valid) && dut.p3_r.valid == (p3.valid || scrub_p3.valid)
          && (!scrub_now.valid || dut.issue.src == DSRC_SCRUB)
          && (!scrub_p3.valid || dut.p3_r.src == DSRC_SCRUB), "pipeline mirror out of step");
`endif

    slot_next = !slot_block && (free_recalls() > 0) && (slot_always || chance(85));

    check_p3();
    check_ue_handoff();

    if (p2.valid) begin
      p2.exp = decide(p2.op, cycle, slot_next);
    end
    cover_pairs();
  endtask

  function automatic void mirror_stage(flight_t flight, scrub_flight_t scrub, output bit valid,
                                       output int kind, output int set);
    valid = flight.valid || scrub.valid;
    kind = scrub.valid ? KIND_SCRUB : kind_of(flight.op.opc);
    set = scrub.valid ? int'(scrub.set) : int'(set_of_region(region_of_granule(flight.op.granule)));
  endfunction

  // Pair coverage from the pipeline mirror
  function automatic void cover_pairs();
    int kind [4];
    int set  [4];
    bit valid[4];
    mirror_stage(accepted, scrub_now, valid[0], kind[0], set[0]);
    mirror_stage(p1, scrub_p1, valid[1], kind[1], set[1]);
    mirror_stage(p2, scrub_p2, valid[2], kind[2], set[2]);
    mirror_stage(p3, scrub_p3, valid[3], kind[3], set[3]);
    for (int younger = 0; younger < 3; younger++) begin
      for (int older = younger + 1; older <= 3; older++) begin
        if (valid[younger] && valid[older] && set[younger] == set[older]) begin
          pair_seen[kind[older]][kind[younger]][older-younger-1] = 1;
        end
      end
    end
  endfunction

  // The recall engine and tracker models act once a cycle while enabled.
  bit recall_active;
  bit tracker_active;

  // The monitor drives and checks every cycle. Test code runs between its sample and the next
  // clock edge.
  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      p3 = p2;
      p2 = p1;
      p1 = accepted;
      scrub_p3 = scrub_p2;
      scrub_p2 = scrub_p1;
      scrub_p1 = scrub_now;
      scrub_now = '{default: 0};
      #1;
      drive_inputs();
      #6;
      if (!in_reset) begin
        sample ();
        if (recall_active) recall_engine_step();
        if (tracker_active) tracker_step();
        claim_handoff_step();
      end
      if (cycle >= WATCHDOG_CYCLES) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1, "dir_slice unit test hit the cycle watchdog");
      end
    end
  end

  task automatic step();
    @(posedge clk);
    #8;
  endtask




  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  // Runs until every queue is empty and the pipeline has drained.
  task automatic drain(int unsigned limit);
    int unsigned spent;
    spent = 0;
    while ((queued() > 0 || p1.valid || p2.valid || p3.valid || accepted.valid) && spent < limit)
    begin
      step();
      spent++;
    end
    check(spent < limit, "operations did not drain");
    run(4);
  endtask

  task automatic flush_sources();
    for (int src = 0; src < NUM_SRC; src++) begin
      queue_op[src].delete();
      queue_from[src].delete();
      presenting[src]  = 0;
      wait_cycles[src] = 0;
      src_valid[src]   = 0;
    end
    accepted = empty_flight();
    p1 = empty_flight();
    p2 = empty_flight();
    p3 = empty_flight();
    scrub_now = '{default: 0};
    scrub_p1 = '{default: 0};
    scrub_p2 = '{default: 0};
    scrub_p3 = '{default: 0};
  endtask

  task automatic do_reset(int unsigned length);
    in_reset = 1;
    rst_n = 0;
    flush_sources();
    model_reset();
    run(length);
    rst_n = 1;
    in_reset = 0;
  endtask

  // Waits for the end of initialisation and checks its length.
  task automatic wait_init();
    int unsigned spent;
    spent = 0;
    while (!init_done && spent < 400) begin
      check(!src_ready[0] && !src_ready[2], "ready during initialisation");
      step();
      spent++;
    end
    check(spent >= NUM_SETS - 2 && spent <= NUM_SETS + 2, $sformatf(
          "initialisation took %0d cycles", spent));
  endtask

  // DIRECTED HELPERS
  function automatic dir_op_t make_op(dir_opc_e opc, region_t region, int unsigned gidx);
    dir_op_t op;
    op = '0;
    op.opc = opc;
    op.granule = granule_join(region, gidx_t'(gidx));
    op.tag = 8'(rnd(32));
    op.line = line_id_t'(rnd(96));
    return op;
  endfunction

  function automatic dir_op_t complete_op(region_t region, int unsigned gidx, gstate_e state);
    dir_op_t op;
    op = make_op(DOP_COMPLETE, region, gidx);
    op.req = (state == GS_S) ? DREQ_READ_SHARED : DREQ_READ_UNIQUE;
    op.state = state;
    return op;
  endfunction

  function automatic dir_op_t check_op(region_t region, int unsigned gidx, dir_req_e req);
    dir_op_t op;
    op = make_op(DOP_CHECK, region, gidx);
    op.req = req;
    return op;
  endfunction

  function automatic dir_op_t lookup_op(region_t region, int unsigned gidx, fsnp_op_e snoop);
    dir_op_t op;
    op = make_op(DOP_SNP_LOOKUP, region, gidx);
    op.snp_op = snoop;
    return op;
  endfunction

  function automatic dir_op_t outcome_op(region_t region, int unsigned gidx, gstate_e kept);
    dir_op_t op;
    op = make_op(DOP_SNP_OUTCOME, region, gidx);
    op.state = kept;
    return op;
  endfunction

  function automatic region_t make_region(int unsigned tag, int unsigned set);
    return {tag_t'(tag), set_t'(set)};
  endfunction

  // Last result seen for an operation, for directed checks on top of the model
  dir_res_t last_res           [$];
  bit       last_trk_cmd_valid;
  trk_cmd_t last_trk_cmd;
  bit       last_rcl_cmd_valid;
  rcl_cmd_t last_rcl_cmd;

  always @(posedge clk) begin
    if (snp_res_valid || trk_res_valid || rcl_res_valid) begin
      last_res.push_back(res);
      last_trk_cmd_valid <= trk_cmd_valid;
      last_trk_cmd <= trk_cmd;
      last_rcl_cmd_valid <= rcl_cmd_valid;
      last_rcl_cmd <= rcl_cmd;
      if (last_res.size() > 64) void'(last_res.pop_front());
    end
  end

  task automatic expect_last(dir_res_e code, string what);
    check(last_res.size() > 0 && last_res[$].res == code, $sformatf(
          "%s: last result %0d, want %0d", what, last_res.size() > 0 ? last_res[$].res : 15, code));
  endtask

  task automatic quiet_config();
    cfg = '0;
    cfg.starve_limit = 8'd16;
    cfg.scrub_interval = 16'd200;
    hold_snoops = 0;
    retry_waits = 0;
  endtask

  // TESTS
  task automatic test_init_first_op();
    phase = "init";
    quiet_config();
    do_reset(5);
    // ops already waiting while the slice initialises
    push(lookup_op(make_region(5, 3), 1, FSNP_SHARED), 0);
    push(complete_op(make_region(5, 3), 1, GS_U), 0);
    wait_init();
    check(accepted.valid && accepted.src == 0, "no op in the first cycle after initialisation");
    drain(100);
    push(lookup_op(make_region(5, 3), 1, FSNP_UNIQUE), 0);
    drain(100);
    expect_last(DRES_FORWARD, "lookup after allocation");
  endtask

  task automatic test_basic();
    region_t region;
    phase  = "basic";
    region = make_region(9, 20);
    push(complete_op(region, 0, GS_S), 0);
    drain(100);
    push(complete_op(region, 3, GS_U), 0);
    drain(100);
    push(lookup_op(region, 0, FSNP_SHARED), 0);
    drain(100);
    expect_last(DRES_FORWARD, "lookup of a shared granule");
    begin
      granule_t held;
      trk_row_t row;
      held = lookup_op(region, 0, FSNP_SHARED).granule;
      row = m_trk.exists(held) ? m_trk[held] : '0;
      row.rsp_held = 1;
      m_trk[held] = row;
      push(lookup_op(region, 0, FSNP_UNIQUE), 0);
      drain(100);
      expect_last(DRES_HOLD_RSP, "lookup of a shared granule whose response is unaccepted");
      m_trk[held].rsp_held = 0;
    end
    push(lookup_op(region, 1, FSNP_SHARED), 0);
    drain(100);
    expect_last(DRES_ANSWER_DIR, "lookup of an invalid granule");
    push(check_op(region, 0, DREQ_CLEAN_UNIQUE), 0);
    drain(100);
    expect_last(DRES_DONE, "upgrade of a shared granule");
    push(lookup_op(region, 0, FSNP_UNIQUE), 0);
    drain(100);
    check(last_res[$].res == DRES_FORWARD, "invalidating lookup under an upgrade");
    push(outcome_op(region, 0, GS_I), 0);
    drain(100);
    push(check_op(region, 0, DREQ_CLEAN_UNIQUE), 0);
    drain(100);
    expect_last(DRES_CONVERT, "upgrade after the copy was lost");
    push(check_op(region, 3, DREQ_WRITEBACK), 0);
    drain(100);
    expect_last(DRES_DONE, "writeback of a unique granule");
    push(lookup_op(region, 3, FSNP_UNIQUE), 0);
    drain(100);
    expect_last(DRES_TAKE_DATA, "snoop takes a claimed writeback");
    push(check_op(region, 3, DREQ_WRITEBACK), 0);
    drain(100);
    expect_last(DRES_WB_TAKEN, "writeback after the snoop took it");
    push(lookup_op(region, 3, FSNP_SHARED), 0);
    drain(100);
    expect_last(DRES_ANSWER_DIR, "region left invalid");
    check(!m_valid[20][0] && !m_valid[20][1], "region invalidated when its last granule left");
  endtask

  // Fills one set, then allocates past it.
  task automatic test_victim();
    int unsigned set;
    phase = "victim";
    set   = 33;
    for (int round = 0; round < 6; round++) begin
      for (int tag = 0; tag < 12; tag++) begin
        int unsigned granules;
        granules = 1 + rnd(4);
        for (int granule = 0; granule < granules; granule++) begin
          push(complete_op(
               make_region(100 + tag + 20 * round, set), rnd(32), chance(50) ? GS_S : GS_U), 0);
        end
        drain(200);
      end
      // slot refused: the allocation replays
      slot_block = 1;
      push(complete_op(make_region(300 + 8 * round, set), 2, GS_U), 0);
      drain(100);
      expect_last(DRES_REPLAY, "allocation without a recall slot");
      slot_block  = 0;
      retry_waits = 1;
      for (int attempt = 0; attempt < 4; attempt++) begin
        push(complete_op(make_region(300 + attempt + 8 * round, set), 2, GS_U), rnd(3));
      end
      drain(400);
      retry_waits   = 0;
      // release the recalls made so far
      recall_active = 1;
      for (int spin = 0; spin < 400 && free_recalls() < NUM_RECALL; spin++) step();
      recall_active = 0;
      drain(400);
    end
    check(recalls_allocated > 20, $sformatf("only %0d victims recalled", recalls_allocated));
  endtask

  // Pairs of kinds at distance 1 to 3 in one set, issued at exact cycles
  task automatic test_pairs();
    phase = "pairs";
    recall_active = 1;
    tracker_active = 1;
    cfg.scrub_enable = 1;
    cfg.scrub_interval = 16'd5;
    pool_sets = 1;
    pool_tags = 10;
    pool_granules = 3;
    for (int round = 0; round < 600; round++) begin
      dir_op_t first;
      dir_op_t second;
      int unsigned distance;
      first  = random_op();
      second = random_op();
      if (rnd(4) == 0) begin
        first = pick_recall_op(first);
      end
      if (rnd(4) == 0) begin
        second = pick_recall_op(second);
      end
      if (chance(40)) second.granule = first.granule;
      cfg.scrub_interval = (round % 3 == 0) ? 16'd1 : 16'd5;
      distance = rnd(3);
      push(first, 0);
      push(second, distance);
      for (int idle = 0; idle < 4; idle++) begin
        step();
      end
      drain(200);
    end
    cfg.scrub_enable = 0;
    recall_active = 0;
    tracker_active = 0;
  endtask

  // An outcome or release of a live recall entry when there is one
  function automatic dir_op_t pick_recall_op(dir_op_t fallback);
    for (int entry = 0; entry < NUM_RECALL; entry++) begin
      if (m_rcl_used[entry] && chance(50)) begin
        dir_op_t op;
        int unsigned gidx;
        op   = '0;
        gidx = rnd(32);
        if (chance(60)) begin
          op.opc = DOP_RCL_OUTCOME;
          op.granule = granule_join(m_rcl_region[entry], gidx_t'(gidx));
          op.dirty = chance(50);
          op.line = line_id_t'(rnd(96));
        end else begin
          op.opc = DOP_RCL_RELEASE;
          op.granule = granule_join(m_rcl_region[entry], '0);
        end
        op.tag = 8'(entry);
        return op;
      end
    end
    return fallback;
  endfunction

  // Injects one error, makes the next write to the way land it, and lets the scrub find it.
  task automatic inject_and_land(int unsigned set, int unsigned way, int unsigned code,
                                 int unsigned bits, region_t region, int unsigned gidx,
                                 gstate_e state);
    arm_injection(set, way, code, bits);
    step();
    push(complete_op(region, gidx, state), 0);
    drain(100);
    check(!m_inj_armed, "injection did not land");
    run(8);
  endtask

  task automatic test_errors();
    int unsigned set;
    phase = "errors";
    quiet_config();
    set = 50;
    for (int code = 0; code < 3; code++) begin
      for (int bits = 1; bits <= 2; bits++) begin
        for (int way_pick = 0; way_pick < 2; way_pick++) begin
          region_t region;
          int way;
          int unsigned reports_before;
          region = make_region(700 + 10 * code + 3 * bits + way_pick, set);
          push(complete_op(region, 4, GS_U), 0);
          push(complete_op(region, 9, GS_S), 2);
          drain(100);
          way = -1;
          for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
            if (m_valid[set][candidate] && m_tag[set][candidate] == tag_of_region(region)) begin
              way = candidate;
            end
          end
          check(way >= 0, "error test region not allocated");
          if (way < 0) continue;
          reports_before = error_reports;
          // an uncorrectable way must wait in the slice until a recall slot opens
          slot_block = code == CW_STATE && bits == 2;
          inject_and_land(set, way, code, bits, region, 9, GS_U);
          if (slot_block) begin
            run(20);
            check(find_recall(region) < 0, "uncorrectable region handed off without a slot");
            slot_block = 0;
          end
          check(error_reports == reports_before + 1, $sformatf(
                "codeword %0d bits %0d: %0d reports", code, bits, error_reports - reports_before));
          // the region keeps working, or is recovered when its state was lost
          push(lookup_op(region, 4, FSNP_SHARED), 0);
          drain(100);
          expect_last(DRES_FORWARD, "lookup after an injected error");
          if (code == CW_STATE && bits == 2) begin
            push(check_op(region, 4, DREQ_WRITEBACK), 0);
            drain(100);
            check(last_res[$].res == DRES_WAIT || last_res[$].res == DRES_DONE,
                  "writeback of a region under recovery");
            for (int spin = 0; spin < 2000 && find_recall(region) < 0; spin++) step();
            check(find_recall(region) >= 0, "uncorrectable region not handed off");
            recall_active = 1;
            for (int spin = 0; spin < 3000 && find_recall(region) >= 0; spin++) step();
            recall_active = 0;
            drain(200);
            check(find_recall(region) < 0, "uncorrectable region not released");
            check(!m_valid[set][way], "uncorrectable way not rewritten invalid");
          end else begin
            push(outcome_op(region, 4, GS_I), 0);
            push(outcome_op(region, 9, GS_I), 2);
            drain(100);
          end
        end
      end
    end

    // an invalid way with a lost state codeword
    begin
      int way;
      region_t region;
      region = make_region(900, set);
      push(complete_op(region, 1, GS_S), 0);
      drain(100);
      way = -1;
      for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
        if (m_valid[set][candidate] && m_tag[set][candidate] == tag_of_region(region)) begin
          way = candidate;
        end
      end
      arm_injection(set, way, CW_STATE, 2);
      step();
      push(outcome_op(region, 1, GS_I), 0);
      drain(100);
      check(!m_valid[set][way], "region not invalidated");
      run(10);
    end

    // both tag copies lost: the set is quarantined
`ifndef RPF_NETLIST
    begin
      int way;
      region_t region;
      region = make_region(901, set + 1);
      push(complete_op(region, 2, GS_U), 0);
      drain(100);
      way = 0;
      for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
        if (m_valid[set+1][candidate] && m_tag[set+1][candidate] == tag_of_region(region)) begin
          way = candidate;
        end
      end
      // Both copies are out of the fault model and cannot be reached through the injection port.
      poke(set + 1, way, CW_TAG0, 2);
      poke(set + 1, way, CW_TAG1, 2);
      push(lookup_op(region, 2, FSNP_SHARED), 0);
      drain(100);
      expect_last(DRES_FORWARD, "lookup of a region whose tags are lost");
      check(m_quarantine[set+1], "set not quarantined");
      push(lookup_op(make_region(902, set + 1), 3, FSNP_SHARED), 0);
      drain(100);
      expect_last(DRES_FORWARD, "lookup in a quarantined set");
      push(complete_op(make_region(902, set + 1), 3, GS_U), 0);
      drain(100);
      expect_last(DRES_DONE, "completion in a quarantined set");
    end

    // both tag copies lost through one injection
    begin
      int unsigned fatal_set;
      int way;
      int sound_way;
      region_t region;
      region_t sound;
      int unsigned reports_before;
      int unsigned fatal_before;
      fatal_set = set + 2;
      sound = make_region(910, fatal_set);
      region = make_region(911, fatal_set);
      push(complete_op(sound, 0, GS_S), 0);
      push(complete_op(region, 2, GS_U), 0);
      drain(100);
      way = -1;
      sound_way = -1;
      for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
        if (m_valid[fatal_set][candidate]) begin
          if (m_tag[fatal_set][candidate] == tag_of_region(region)) way = candidate;
          if (m_tag[fatal_set][candidate] == tag_of_region(sound)) sound_way = candidate;
        end
      end
      check(way >= 0 && sound_way >= 0, "fatal test regions not allocated");
      if (way >= 0 && sound_way >= 0) begin
        reports_before = error_reports;
        fatal_before = fatal_reports;
        inject_and_land(fatal_set, way, CW_TAG_BOTH, 2, region, 2, GS_U);
        check(error_reports == reports_before + 1 && fatal_reports == fatal_before + 1,
              $sformatf("both tag copies: %0d reports, %0d fatal", error_reports - reports_before,
                        fatal_reports - fatal_before));
        check(dut.u_ras.quarantine_r[fatal_set], "set not quarantined after the injection");
        // the failed region and a sound way of the set both forward
        push(lookup_op(region, 2, FSNP_SHARED), 0);
        drain(100);
        expect_last(DRES_FORWARD, "snoop of the region whose tag copies are lost");
        push(lookup_op(sound, 5, FSNP_SHARED), 0);
        drain(100);
        expect_last(DRES_FORWARD, "snoop of an absent granule in a sound way of the set");
        // fills of the set allocate nothing, so the failed way is never reused
        for (int index = 0; index < NUM_WAYS + 2; index++) begin
          push(complete_op(make_region(920 + index, fatal_set), 1, GS_U), 0);
          drain(100);
          expect_last(DRES_DONE, "completion in a set quarantined by injection");
        end
        reports_before = error_reports;
        push(lookup_op(region, 3, FSNP_UNIQUE), 0);
        drain(100);
        check(error_reports == reports_before, "fatal way reported again in a quarantined set");
        check(p3_fatal_seen[fatal_set][way], "failed way rewritten after the quarantine");
      end
    end
`endif
  endtask

  task automatic test_starve();
    phase = "starve";
    quiet_config();
    cfg.starve_limit = 8'd6;
    // a steady stream of snoop lookups holds off a check until the port withholds a snoop
    for (int index = 0; index < 40; index++) begin
      push(lookup_op(make_region(60 + index % 5, 70), index % 4, FSNP_SHARED), 0);
    end
    push(check_op(make_region(61, 71), 0, DREQ_READ_SHARED), 0);
    begin
      int unsigned spent;
      bit was_starved;
      spent = 0;
      was_starved = 0;
      while (queue_op[4].size() > 0 && spent < 200) begin
        step();
        spent++;
        was_starved |= starve;
        hold_snoops = starve;
      end
      hold_snoops = 0;
      check(was_starved, "starve never raised");
      check(queue_op[4].size() == 0, "starving check never served");
      check(spent >= 6 && spent < 12, $sformatf("check served after %0d cycles", spent));
    end
    drain(200);
  endtask

  // Retried snoop lookups at one slice, presented every cycle and never withheld, must leave
  // every other slot to the waiting updates and check. First lookups still go ahead of them.
  task automatic test_retry_yield();
    int unsigned spent;
    int unsigned others;
    int unsigned lookups_before;
    phase = "retry yield";
    quiet_config();
    for (int index = 0; index < 60; index++) begin
      dir_op_t op;
      op = lookup_op(make_region(90 + index % 5, 40), index % 4, FSNP_SHARED);
      op.retry = 1'b1;
      push(op, 0);
    end
    push(complete_op(make_region(91, 41), 2, GS_S), 0);
    push(outcome_op(make_region(92, 42), 3, GS_I), 0);
    push(check_op(make_region(93, 43), 0, DREQ_READ_SHARED), 0);
    others = queued() - queue_op[0].size();
    lookups_before = queue_op[0].size();
    spent = 0;
    while (queued() - queue_op[0].size() > 0 && spent < 200) begin
      step();
      spent++;
    end
    check(queued() - queue_op[0].size() == 0, "updates and check never served beside retries");
    check(spent <= 2 * others + 2, $sformatf("%0d ops beside retries took %0d cycles", others,
                                             spent));
    check(lookups_before - queue_op[0].size() + 2 >= spent / 2, $sformatf(
          "retries took %0d of %0d slots", lookups_before - queue_op[0].size(), spent));
    drain(300);

    // the same with first lookups, which keep every slot until the port withholds them
    for (int index = 0; index < 30; index++) begin
      push(lookup_op(make_region(90 + index % 5, 40), index % 4, FSNP_SHARED), 0);
    end
    push(complete_op(make_region(91, 41), 4, GS_S), 0);
    for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      step();
      check(queue_op[0].size() == 0 || queued() - queue_op[0].size() == 1,
            "an update went ahead of a first lookup");
    end
    drain(300);
  endtask

  task automatic test_scrub_walk();
    phase = "scrub";
    quiet_config();
    for (int index = 0; index < 6; index++) begin
      region_t region;
      int way;
      int unsigned set;
      set = 90 + 5 * index;
      region = make_region(40 + index, set);
      push(complete_op(region, 0, GS_U), 0);
      drain(100);
      way = -1;
      for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
        if (m_valid[set][candidate] && m_tag[set][candidate] == tag_of_region(region)) begin
          way = candidate;
        end
      end
      poke(set, way, index % 3, 1 + index / 3);
    end
    cfg.scrub_enable   = 1;
    cfg.scrub_interval = 16'd2;
    run(600);
    cfg.scrub_enable = 0;
    run(4);
    for (int index = 0; index < 6; index++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (index % 3 == 0 && index / 3 == 1) continue;
        check(
            m_err[90+5*index][way][0] == 0 && m_err[90+5*index][way][1] == 0
              && m_err[90+5*index][way][2] == 0,
            "scrub left an error behind");
      end
    end
  endtask

  // Finds the way that holds a region in the model, or -1.
  function automatic int way_of(region_t region);
    int unsigned set;
    set = set_of_region(region);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (m_valid[set][way] && m_tag[set][way] == tag_of_region(region)) return way;
    end
    return -1;
  endfunction

  // Issues two ops exactly the given number of cycles apart and returns the second result.
  task automatic issue_pair(dir_op_t first, dir_op_t second, int unsigned distance,
                            output dir_res_t second_res);
    // A push becomes valid in the next cycle at the earliest.
    push(first, 0);
    push(second, distance + 1);
    drain(100);
    second_res = last_res[$];
  endtask

  // Each P3 side effect met by the next op at distances 1 to 3
  task automatic test_bypass();
    region_t  region;
    dir_res_t got;
    phase = "bypass";
    quiet_config();
    region = make_region(501, 40);
    for (int distance = 1; distance <= 3; distance++) begin
      dir_op_t first;
      dir_op_t second;

      // upgrade check then an invalidating snoop: the snoop marks it lost
      push(complete_op(region, 0, GS_S), 0);
      drain(100);
      first = check_op(region, 0, DREQ_CLEAN_UNIQUE);
      first.tag = 8'(20 + distance);
      issue_pair(first, lookup_op(region, 0, FSNP_UNIQUE), distance, got);
      check(
          got.res == DRES_FORWARD && last_trk_cmd_valid && last_trk_cmd.cmd == TCMD_MARK_LOST
            && last_trk_cmd.entry == trk_id_t'(20 + distance),
          $sformatf("upgrade check then snoop at distance %0d", distance));
      push(outcome_op(region, 0, GS_I), 0);
      drain(100);

      // upgrade completion then an invalidating snoop: nothing left to mark
      push(complete_op(region, 0, GS_S), 0);
      push(check_op(region, 0, DREQ_CLEAN_UNIQUE), 2);
      drain(100);
      first = complete_op(region, 0, GS_U);
      first.req = DREQ_CLEAN_UNIQUE;
      issue_pair(first, lookup_op(region, 0, FSNP_CLEAN_INVALID), distance, got);
      check(got.res == DRES_FORWARD && !last_trk_cmd_valid, $sformatf(
            "upgrade completion then snoop at distance %0d", distance));
      push(outcome_op(region, 0, GS_I), 0);
      drain(100);

      // writeback check then a snoop, which takes the data, then a second snoop
      push(complete_op(region, 1, GS_U), 0);
      drain(100);
      first = check_op(region, 1, DREQ_WRITEBACK);
      first.line = line_id_t'(40 + distance);
      issue_pair(first, lookup_op(region, 1, FSNP_SHARED), distance, got);
      check(got.res == DRES_TAKE_DATA && got.line == line_id_t'(40 + distance), $sformatf(
            "writeback check then snoop at distance %0d", distance));
      issue_pair(lookup_op(region, 1, FSNP_SHARED), lookup_op(region, 1, FSNP_UNIQUE), distance,
                 got);
      check(got.res == DRES_ANSWER_DIR, $sformatf(
            "snoop after a taken claim at distance %0d", distance));
    end
    bypass_victims();
  endtask

  // A victim hand-off met by ops on the old region, then recall outcomes and the release
  // Every granule of the set given up, so that its recalls end and the next round starts empty
  task automatic empty_set(int unsigned set, bit wait_orphans);
    recall_active = 1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (m_valid[set][way]) begin
        for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
          if (m_gs[set][way][granule] != GS_I) begin
            push(outcome_op(make_region(m_tag[set][way], set), granule, GS_I), 0);
          end
        end
      end
    end
    drain(400);
    for (int spin = 0; spin < 2000 && free_recalls() < NUM_RECALL; spin++) step();
    for (int spin = 0; wait_orphans && spin < 2000 && m_orphan_line.num() > 0; spin++) step();
    recall_active = 0;
    drain(100);
  endtask

  task automatic bypass_victims();
    int unsigned set;
    dir_res_t got;
    set = 41;
    slot_always = 1;
    for (int round = 0; round < 3 * 6; round++) begin
      int unsigned distance;
      int unsigned follower;
      int victim;
      region_t old;
      region_t fresh_region;
      dir_op_t second;
      int entry;
      distance = 1 + round % 3;
      follower = round / 3;
      // fill the set, every region holding granule 2 unique and a few more
      for (int tag = 0; tag < NUM_WAYS; tag++) begin
        region_t filler;
        filler = make_region(600 + 10 * round + tag, set);
        push(complete_op(filler, 2, GS_U), 0);
        for (int extra = 0; extra < tag % 3; extra++)
        push(complete_op(filler, 10 + extra, GS_S), 0);
      end
      drain(200);
      victim = choose_victim(set);
      old = make_region(m_tag[set][victim], set);
      fresh_region = make_region(690 + 10 * round, set);
      case (follower)
        0: second = lookup_op(old, 2, FSNP_SHARED);
        1: second = outcome_op(old, 2, GS_I);
        2: second = check_op(old, 2, DREQ_WRITEBACK);
        3: second = check_op(old, 2, DREQ_EVICT);
        4: begin
          second = complete_op(old, 2, GS_U);
          second.req = DREQ_CLEAN_UNIQUE;
        end
        default: second = complete_op(make_region(695 + 10 * round, set), 4, GS_S);
      endcase
      slot_block = 0;
      issue_pair(complete_op(fresh_region, 3, GS_U), second, distance, got);
      entry = find_recall(old);
      check(entry >= 0, "victim not recalled");
      if (entry < 0) continue;

      // recall outcome claims the data, a snoop then takes it
      begin
        dir_op_t outcome;
        outcome = '0;
        outcome.opc = DOP_RCL_OUTCOME;
        outcome.granule = granule_join(old, 5'd2);
        outcome.tag = 8'(entry);
        outcome.dirty = 1;
        outcome.line = line_id_t'(70 + round);
        if (m_rcl_gs[entry][2] == GS_U && !m_rcl_claimed[entry][2]) begin
          issue_pair(outcome, lookup_op(old, 2, FSNP_UNIQUE), distance, got);
          check(got.res == DRES_TAKE_DATA && got.line == line_id_t'(70 + round), $sformatf(
                "recall claim then snoop at distance %0d", distance));
        end
      end

      // the recall ends and the region allocates again right behind the release
      recall_active = 1;
      for (int spin = 0; spin < 2000 && recall_busy(entry); spin++) step();
      recall_active = 0;
      drain(100);
      if (find_recall(old) >= 0) begin
        dir_op_t release_op;
        release_op = '0;
        release_op.opc = DOP_RCL_RELEASE;
        release_op.granule = granule_join(old, 5'd0);
        release_op.tag = 8'(entry);
        if (!m_rcl_release[entry]) begin
          issue_pair(release_op, complete_op(old, 6, GS_S), distance, got);
          check(got.res != DRES_REPLAY || free_recalls() == 0, $sformatf(
                "completion right after the release at distance %0d", distance));
        end
        drain(100);
      end
      empty_set(set, 0);
    end
    slot_always = 0;
  endtask

  // A recall entry that still has granules, messages or queued answers
  function automatic bit recall_busy(int entry);
    if (!m_rcl_used[entry]) return 0;
    for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      if (m_rcl_gs[entry][granule] != GS_I || m_rcl_msg[entry][granule]
          || m_rcl_queued[entry][granule]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic dir_op_t recall_outcome_op(region_t region, int unsigned gidx, int entry,
                                                bit dirty);
    dir_op_t op;
    op = make_op(DOP_RCL_OUTCOME, region, gidx);
    op.tag = 8'(entry);
    op.dirty = dirty;
    return op;
  endfunction

  task automatic expect_lost(int unsigned entry, string what);
    check(
        last_res.size() > 0 && last_res[$].res == DRES_DONE && last_trk_cmd_valid
          && last_trk_cmd.cmd == TCMD_MARK_LOST && last_trk_cmd.entry == trk_id_t'(entry),
        what);
  endtask

  // An invalidating snoop is looked up ahead of an upgrade's check and its outcome comes after
  // it. The outcome, not the lookup, then has to mark the upgrade lost.
  task automatic test_upgrade_lost();
    region_t  region;
    granule_t granule;
    dir_op_t  upgrade;
    dir_res_t got;
    phase = "upgrade lost";
    quiet_config();
    region  = make_region(801, 120);
    granule = granule_join(region, 5'd0);

    // upgrade not yet sent
    push(complete_op(region, 0, GS_S), 0);
    drain(100);
    push(lookup_op(region, 0, FSNP_UNIQUE), 0);
    drain(100);
    check(last_res[$].res == DRES_FORWARD && !last_trk_cmd_valid, "lookup ahead of the upgrade");
    upgrade = check_op(region, 0, DREQ_CLEAN_UNIQUE);
    upgrade.tag = 8'(33);
    push(upgrade, 0);
    drain(100);
    expect_last(DRES_DONE, "upgrade checked between lookup and outcome");
    push(outcome_op(region, 0, GS_I), 0);
    drain(100);
    expect_lost(33, "outcome after an unsent upgrade");
    push(check_op(region, 0, DREQ_CLEAN_UNIQUE), 0);
    drain(100);
    expect_last(DRES_CONVERT, "upgrade checked after the outcome");

    // upgrade at the home
    push(complete_op(region, 0, GS_S), 0);
    drain(100);
    push(lookup_op(region, 0, FSNP_CLEAN_INVALID), 0);
    drain(100);
    upgrade.tag = 8'(34);
    push(upgrade, 0);
    drain(100);
    expect_last(DRES_DONE, "second upgrade checked between lookup and outcome");
    // The tracker sends the upgrade, which P3 does not order.
    m_trk[granule].up_unsent = 0;
    m_trk[granule].up_home   = 1;
    push(outcome_op(region, 0, GS_I), 0);
    drain(100);
    expect_lost(34, "outcome after an upgrade at the home");

    // the slice keeps S, then loses it
    push(complete_op(region, 0, GS_S), 0);
    drain(100);
    upgrade.tag = 8'(35);
    push(upgrade, 0);
    drain(100);
    push(outcome_op(region, 0, GS_S), 0);
    drain(100);
    check(last_res[$].res == DRES_DONE && !last_trk_cmd_valid, "outcome that keeps S");
    push(outcome_op(region, 0, GS_I), 0);
    drain(100);
    expect_lost(35, "outcome that keeps I after one that kept S");

    // outcome right behind the check
    for (int distance = 1; distance <= 3; distance++) begin
      push(complete_op(region, 0, GS_S), 0);
      drain(100);
      upgrade.tag = 8'(40 + distance);
      issue_pair(upgrade, outcome_op(region, 0, GS_I), distance, got);
      expect_lost(40 + distance, $sformatf("upgrade check then outcome at distance %0d", distance));
    end
  endtask

  // A read checked while the recall message of its granule is unanswered waits for the outcome,
  // and then for the writeback of a claim.
  task automatic test_read_waits_recall();
    int unsigned set;
    region_t     old;
    int          entry;
    granule_t    shared;
    dir_res_t    got;
    phase = "read waits recall";
    quiet_config();
    set = 122;
    slot_always = 1;

    // victim region with granules 2 and 10 to 18 unique and 19 shared
    for (int tag = 0; tag < NUM_WAYS; tag++) begin
      region_t filler;
      filler = make_region(820 + tag, set);
      push(complete_op(filler, 2, GS_U), 0);
      push(complete_op(filler, 19, GS_S), 0);
      for (int granule = 10; granule < 19; granule++) push(complete_op(filler, granule, GS_U), 0);
    end
    drain(300);
    old = make_region(m_tag[set][choose_victim(set)], set);
    push(complete_op(make_region(830, set), 3, GS_U), 0);
    drain(100);
    entry = find_recall(old);
    check(entry >= 0, "victim not recalled");

    if (entry >= 0) begin
      // The recall engine sends a message, which P3 does not order.
      m_rcl_msg[entry][2] = 1;
      push(check_op(old, 2, DREQ_READ_SHARED), 0);
      drain(100);
      expect_last(DRES_WAIT, "ReadShared with the recall message unanswered");
      push(check_op(old, 2, DREQ_READ_UNIQUE), 0);
      drain(100);
      expect_last(DRES_WAIT, "ReadUnique with the recall message unanswered");
      push(recall_outcome_op(old, 2, entry, 1), 0);
      drain(100);
      check(last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_CLAIM, "dirty recall answer claimed");
      push(check_op(old, 2, DREQ_READ_SHARED), 0);
      drain(100);
      expect_last(DRES_WAIT, "ReadShared with the recall's claim");
      // The claimed writeback leaves the recall engine, which P3 does not order either.
      m_rcl_claimed[entry][2] = 0;
      push(check_op(old, 2, DREQ_READ_SHARED), 0);
      drain(100);
      expect_last(DRES_DONE, "ReadShared after the claimed writeback");

      // answer at P3 and the read right behind it
      for (int distance = 1; distance <= 3; distance++) begin
        int unsigned clean;
        int unsigned dirty;
        int unsigned written;
        dir_op_t writeback;
        clean = 10 + 3 * (distance - 1);
        dirty = clean + 1;
        written = clean + 2;
        m_rcl_msg[entry][clean] = 1;
        m_rcl_msg[entry][dirty] = 1;
        m_rcl_msg[entry][written] = 1;
        issue_pair(recall_outcome_op(old, clean, entry, 0), check_op(old, clean, DREQ_READ_SHARED),
                   distance, got);
        check(got.res == DRES_DONE, $sformatf("read behind a clean answer at distance %0d", distance
              ));
        issue_pair(recall_outcome_op(old, dirty, entry, 1), check_op(old, dirty, DREQ_READ_UNIQUE),
                   distance, got);
        check(got.res == DRES_WAIT, $sformatf(
              "read behind a claimed answer at distance %0d", distance));
        // a writeback claims the data first, so the dirty answer is discarded
        writeback = check_op(old, written, DREQ_WRITEBACK);
        issue_pair(writeback, check_op(old, written, DREQ_READ_SHARED), distance, got);
        check(got.res == DRES_WAIT, $sformatf(
              "read behind a writeback claim at distance %0d", distance));
        issue_pair(recall_outcome_op(old, written, entry, 1), check_op(
                   old, written, DREQ_READ_SHARED), distance, got);
        check(got.res == DRES_DONE, $sformatf(
              "read behind a discarded answer at distance %0d", distance));
      end

      // An outcome that leaves the slice I marks an upgrade lost under recall as well.
      shared = granule_join(old, 5'd19);
      m_trk[shared] = '{
          wb_claimed: 0,
          wb_entry: '0,
          wb_line: '0,
          wb_unacked: 0,
          up_unsent: 0,
          up_home: 1,
          up_entry: trk_id_t'(45),
          rsp_held: 0
      };
      push(outcome_op(old, 19, GS_I), 0);
      drain(100);
      expect_lost(45, "outcome under recall with an upgrade at the home");
      check(last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_GONE_CLEAN,
            "outcome under recall leaves the recall entry");

      // the recall ends
      recall_active = 1;
      for (int spin = 0; spin < 2000 && find_recall(old) >= 0; spin++) step();
      recall_active = 0;
      drain(100);
      check(find_recall(old) < 0, "recall of the victim did not end");
    end
    slot_always = 0;
  endtask

  // A victim recall holds granule 4 S behind an upgrade at the home and granule 6 S with nothing
  // in the way, and neither message has been issued. SnpUnique of 4 and SnpShared of 6 are
  // forwarded, the first marking the upgrade lost. The SnpUnique's outcome ends 4 in the recall
  // entry, and 6 stays S, so its snoop waits once the message is issued.
  task automatic test_snoop_meets_unsent_recall();
    int unsigned set;
    region_t     old;
    int          entry;
    granule_t    upgraded;
    phase = "snoop meets unsent recall";
    quiet_config();
    set = 97;
    slot_always = 1;

    for (int tag = 0; tag < NUM_WAYS; tag++) begin
      region_t filler;
      filler = make_region(640 + tag, set);
      push(complete_op(filler, 4, GS_S), 0);
      push(complete_op(filler, 6, GS_S), 0);
    end
    drain(300);
    old = make_region(m_tag[set][choose_victim(set)], set);
    push(complete_op(make_region(650, set), 3, GS_U), 0);
    drain(100);
    entry = find_recall(old);
    check(entry >= 0, "victim not recalled");

    if (entry >= 0) begin
      upgraded = granule_join(old, 5'd4);
      m_trk[upgraded] = '{
          wb_claimed: 0,
          wb_entry: '0,
          wb_line: '0,
          wb_unacked: 0,
          up_unsent: 0,
          up_home: 1,
          up_entry: trk_id_t'(23),
          rsp_held: 0
      };
      push(lookup_op(old, 4, FSNP_UNIQUE), 0);
      drain(100);
      expect_last(DRES_FORWARD, "SnpUnique of a victim granule held by an upgrade");
      check(last_trk_cmd_valid && last_trk_cmd.cmd == TCMD_MARK_LOST
            && last_trk_cmd.entry == trk_id_t'(23), "forwarded SnpUnique marks the upgrade lost");
      push(outcome_op(old, 4, GS_I), 0);
      drain(100);
      check(last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_GONE_CLEAN
            && last_rcl_cmd.entry == rcl_id_t'(entry), "SnpUnique outcome ends the recall's granule");
      check(m_rcl_gs[entry][4] == GS_I, "recall entry still holds the snooped granule");
      m_trk.delete(upgraded);
      push(lookup_op(old, 4, FSNP_SHARED), 0);
      drain(100);
      expect_last(DRES_ANSWER_DIR, "snoop after the recall's granule ended");

      push(lookup_op(old, 6, FSNP_SHARED), 0);
      drain(100);
      expect_last(DRES_FORWARD, "SnpShared of a victim granule before its message");
      push(outcome_op(old, 6, GS_S), 0);
      drain(100);
      check(m_rcl_gs[entry][6] == GS_S, "SnpShared outcome changed the recall's granule");
      m_rcl_msg[entry][6] = 1;
      push(lookup_op(old, 6, FSNP_UNIQUE), 0);
      drain(100);
      expect_last(DRES_WAIT, "snoop with the recall message issued");

      recall_active = 1;
      for (int spin = 0; spin < 2000 && find_recall(old) >= 0; spin++) step();
      recall_active = 0;
      drain(100);
      check(find_recall(old) < 0, "recall of the victim did not end");
    end
    m_trk.delete(granule_join(old, 5'd4));
    slot_always = 0;
  endtask

  // Outcomes for every granule an entry still holds, then its release, each op at the given
  // distance behind the last and followed by a lookup of the given granule.
  task automatic finish_entry(int entry, region_t region, int unsigned probe, int unsigned distance);
    dir_res_t got;
    dir_op_t  release_op;
    for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      if (m_rcl_used[entry] && m_rcl_gs[entry][granule] != GS_I) begin
        issue_pair(recall_outcome_op(region, granule, entry, m_rcl_gs[entry][granule] == GS_U),
                   lookup_op(region, probe, FSNP_SHARED), distance, got);
      end
    end
    drain(100);
    release_op = make_op(DOP_RCL_RELEASE, region, 0);
    release_op.tag = 8'(entry);
    m_rcl_release[entry] = 1;
    issue_pair(release_op, lookup_op(region, probe, FSNP_SHARED), distance, got);
    drain(100);
    check(!m_rcl_used[entry], "recall entry not released");
  endtask

  // A snoop outcome (I) one to three ops behind the allocation of a recall entry that covers its
  // granule, a victim's region entry or an atomic's granule entry. Right behind the allocation
  // the entry cannot be named yet, so the outcome is replayed, and the snoop engine issues it
  // again. Once applied, the entry holds the granule I, and a writeback checked next finds its
  // data gone instead of claiming it.
  task automatic test_outcome_meets_fresh_recall();
    int unsigned set;
    int unsigned replays;
    dir_res_t got;
    phase = "outcome behind a recall allocation";
    quiet_config();
    set = 83;
    slot_always = 1;
    replays = 0;
    for (int round = 0; round < 12; round++) begin
      region_t region;
      int entry;
      int unsigned distance;
      bit replayed;
      distance = 1 + round % 3;
      region = make_region(1200 + round, set);
      push(complete_op(region, 4, GS_U), 0);
      drain(100);
      last_res.delete();

      if (round < 6) begin
        issue_pair(check_op(region, 4, (round % 2) ? DREQ_ATOMIC_FAR : DREQ_ATOMIC_ACQ),
                   outcome_op(region, 4, GS_I), distance, got);
        entry = find_single(granule_join(region, 5'd4));
      end else begin
        for (int tag = 1; tag < NUM_WAYS; tag++) begin
          for (int granule = 0; granule < 3; granule++) begin
            push(complete_op(make_region(1300 + 16 * tag + round, set), granule, GS_S), 0);
          end
        end
        drain(300);
        check(choose_victim(set) == way_of(region), "the snooped region is not the victim");
        issue_pair(complete_op(make_region(1500 + round, set), 1, GS_U),
                   outcome_op(region, 4, GS_I), distance, got);
        entry = find_recall(region);
      end
      drain(100);

      replayed = 0;
      foreach (last_res[index]) begin
        if (last_res[index].opc == DOP_SNP_OUTCOME && last_res[index].res == DRES_REPLAY) begin
          replayed = 1;
        end
      end
      replays += replayed;
      check(replayed == (distance == 1), $sformatf(
            "outcome at distance %0d behind the allocation, replayed %0d", distance, replayed));
      if (replayed) begin
        push(outcome_op(region, 4, GS_I), 0);
        drain(100);
        expect_last(DRES_DONE, "replayed outcome");
      end
      check(entry >= 0, "no recall entry for the snooped granule");
      if (entry < 0) continue;
      check(m_rcl_gs[entry][4] == GS_I, "the recall entry holds the granule after the outcome");
      push(check_op(region, 4, DREQ_WRITEBACK), 0);
      drain(100);
      expect_last(DRES_WB_TAKEN, "writeback checked after the snoop took its data");

      empty_set(set, 1);
    end
    check(replays == 4, $sformatf("%0d outcomes replayed, want 4", replays));
    slot_always = 0;
    quiet_config();
  endtask

  // An atomic recalls its granule alone and the rest of the region stays in service. A victim
  // recall of the same region then runs beside the granule entry, and the two are released in
  // either order with lookups of both entries' granules right behind each release.
  task automatic test_granule_recall();
    int unsigned set;
    dir_res_t got;
    phase = "granule recall";
    quiet_config();
    set = 77;
    slot_always = 1;
    for (int round = 0; round < 9; round++) begin
      region_t region;
      int single;
      int wide;
      int unsigned distance;
      distance = 1 + round % 3;
      region = make_region(900 + round, set);
      push(complete_op(region, 4, GS_U), 0);
      push(complete_op(region, 9, GS_S), 0);
      drain(100);
      push(check_op(region, 4, (round % 2) ? DREQ_ATOMIC_FAR : DREQ_ATOMIC_ACQ), 0);
      drain(100);
      expect_last(DRES_WAIT, "atomic check of a granule the slice holds");
      single = find_single(granule_join(region, 5'd4));
      check(single >= 0, "no granule entry for the atomic");
      check(find_recall(region) < 0, "the atomic recalled the whole region");
      check(way_of(region) >= 0, "the region left the directory");
      if (single < 0) continue;

      // the rest of the region stays in service, the granule waits
      issue_pair(check_op(region, 4, DREQ_ATOMIC_ACQ), complete_op(region, 12, GS_S), distance, got);
      check(way_of(region) >= 0 && m_gs[set][way_of(region)][12] == GS_S,
            "completion beside a granule recall not applied");
      push(check_op(region, 4, DREQ_READ_SHARED), 0);
      drain(100);

      if (round < 3) begin
        // alone: the answer is claimed, the release leaves the claim for a snoop
        finish_entry(single, region, 4, distance);
        push(lookup_op(region, 4, FSNP_UNIQUE), 0);
        drain(100);
      end else begin
        // beside a victim recall: fill the set with fuller regions, then allocate past it
        for (int tag = 1; tag < NUM_WAYS; tag++) begin
          for (int granule = 0; granule < 4; granule++) begin
            push(complete_op(make_region(900 + 16 * tag + round, set), granule, GS_S), 0);
          end
        end
        drain(300);
        check(choose_victim(set) == way_of(region), "the granule recall's region is not the victim");
        issue_pair(complete_op(make_region(1100 + round, set), 1, GS_U),
                   lookup_op(region, 4, FSNP_UNIQUE), distance, got);
        wide = find_recall(region);
        check(wide >= 0, "no victim recall beside the granule recall");
        check(find_single(granule_join(region, 5'd4)) == single, "granule entry lost to the victim");
        if (wide < 0) continue;
        check(m_rcl_gs[wide][4] == GS_I, "the victim recall holds the atomic's granule");
        if (round % 2) begin
          finish_entry(single, region, 9, distance);
          finish_entry(wide, region, 4, distance);
        end else begin
          finish_entry(wide, region, 4, distance);
          finish_entry(single, region, 9, distance);
        end
      end

      empty_set(set, 1);
    end
    check(singles_allocated >= 9, $sformatf("only %0d granule recalls", singles_allocated));
    slot_always = 0;
  endtask

  // A region under uncorrectable-error recovery, not in the directory. The recall engine shows a
  // granule's message as sent from its commit until the outcome is applied, the slice's answer
  // included. A snoop and a read then wait, and a snoop right behind a dirty outcome takes the
  // data from the recall line. A granule whose message is not yet issued forwards its snoop and
  // lets its read go to the home.
  task automatic test_recall_answer_window();
    region_t    region;
    rcl_alloc_t alloc;
    int         entry;
    phase = "recall answer window";
    quiet_config();
    region = make_region(950, 118);
    entry  = -1;
    for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
      if (!m_rcl_used[candidate]) entry = candidate;
    end
    check(entry >= 0, "no free recall entry");
    if (entry >= 0) begin
      alloc = '0;
      alloc.region = region;
      alloc.ue = 1;
      for (int granule = 0; granule < GRANULES_PER_REGION; granule++) begin
        alloc.gstates[2*granule+:2] = GS_U;
      end
      recall_alloc(rcl_id_t'(entry), alloc, cycle);
      run(2);

      for (int distance = 1; distance <= 3; distance++) begin
        int unsigned granule;
        line_id_t    line;
        dir_op_t     answer;
        dir_res_t    got;
        string       what;
        granule = 2 * distance;
        line = line_id_t'(60 + distance);
        what = $sformatf("granule %0d, distance %0d", granule, distance);
        m_rcl_msg[entry][granule] = 1;
        push(lookup_op(region, granule, FSNP_SHARED), 0);
        drain(100);
        expect_last(DRES_WAIT, {"snoop with the recall outcome not applied: ", what});
        push(check_op(region, granule, DREQ_READ_UNIQUE), 0);
        drain(100);
        expect_last(DRES_WAIT, {"read with the recall outcome not applied: ", what});
        answer = recall_outcome_op(region, granule, entry, 1);
        answer.line = line;
        issue_pair(answer, lookup_op(region, granule, FSNP_UNIQUE), distance, got);
        check(got.res == DRES_TAKE_DATA && got.line == line && last_rcl_cmd_valid
              && last_rcl_cmd.cmd == RCMD_TAKEN, {"snoop behind the dirty outcome: ", what});
      end

      push(lookup_op(region, 9, FSNP_UNIQUE), 0);
      drain(100);
      expect_last(DRES_FORWARD, "snoop before the recall message is issued");
      push(check_op(region, 11, DREQ_READ_SHARED), 0);
      drain(100);
      expect_last(DRES_DONE, "read before the recall message is issued");

      recall_active = 1;
      for (int spin = 0; spin < 4000 && find_recall(region) >= 0; spin++) step();
      recall_active = 0;
      drain(100);
      check(find_recall(region) < 0, "recall of the region did not end");
    end
  endtask

  // A slice writeback of a granule whose claimed writeback is past its DBIDResp waits for the
  // Comp, then is performed with no claim left to inherit its stamp. The region is missing from
  // the directory in round 0 and held again without the granule in round 1.
  task automatic test_writeback_unacked();
    int unsigned waits_before;
    phase = "writeback unacked";
    quiet_config();
    waits_before = wb_unacked_waits;
    for (int round = 0; round < 2; round++) begin
      region_t    region;
      granule_t   granule;
      line_id_t   line;
      rcl_alloc_t alloc;
      int         entry;
      dir_op_t    release_op;
      string      what;
      trk_row_t   row;
      region = make_region(970 + round, 100);
      granule = granule_join(region, 5'd7);
      line = line_id_t'(70 + round);
      what = $sformatf("round %0d", round);

      // recall claim, released and handed to the tracker
      entry = -1;
      for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
        if (!m_rcl_used[candidate]) entry = candidate;
      end
      check(entry >= 0, "no free recall entry");
      if (entry < 0) continue;
      alloc = '0;
      alloc.region = region;
      alloc.gstates[2*7+:2] = GS_U;
      recall_alloc(rcl_id_t'(entry), alloc, cycle);
      m_rcl_msg[entry][7] = 1;
      begin
        dir_op_t answer;
        answer = recall_outcome_op(region, 7, entry, 1);
        answer.line = line;
        push(answer, 0);
      end
      drain(100);
      check(last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_CLAIM, {"dirty answer not claimed: ", what
            });
      release_op = make_op(DOP_RCL_RELEASE, region, 0);
      release_op.tag = 8'(entry);
      m_rcl_release[entry] = 1;
      push(release_op, 0);
      drain(100);
      run(12);
      row = m_trk.exists(granule) ? m_trk[granule] : '0;
      check(row.wb_claimed && row.wb_line == line, {"tracker holds no claim: ", what});

      if (round == 1) begin
        push(complete_op(region, 3, GS_U), 0);
        drain(100);
        check(way_of(region) >= 0, {"region not allocated again: ", what});
      end

      // DBIDResp of the claimed writeback
      m_trk[granule].wb_claimed = 0;
      m_trk[granule].wb_unacked = 1;
      for (int attempt = 0; attempt < 2; attempt++) begin
        push(check_op(region, 7, DREQ_WRITEBACK), 0);
        drain(100);
        expect_last(DRES_WAIT, $sformatf("writeback before the Comp, attempt %0d: %s", attempt, what
                    ));
        check(!last_trk_cmd_valid, {"tracker command from a waiting writeback: ", what});
      end

      // Comp of the claimed writeback
      m_trk[granule].wb_unacked = 0;
      push(check_op(region, 7, DREQ_WRITEBACK), 0);
      drain(100);
      expect_last(DRES_WB_TAKEN, {"writeback after the Comp: ", what});
      check(!last_trk_cmd_valid, {"stamp passed on after the Comp: ", what});
      m_trk.delete(granule);
    end
    check(wb_unacked_waits == waits_before + 4, $sformatf(
          "model counted %0d writeback waits for a claim past DBIDResp, want 4",
          wb_unacked_waits - waits_before));
  endtask

  // A claim outlives the release of its recall entry. Each follower meets the release at P3.
  // The region was a victim, so the directory no longer holds it and only the claim keeps the
  // snoop and the read off the stale state.
  task automatic test_orphan_claim();
    phase = "orphan claim";
    quiet_config();
    for (int distance = 1; distance <= 3; distance++) begin
      for (int follower = 0; follower < 5; follower++) begin
        region_t    region;
        granule_t   granule;
        line_id_t   line;
        rcl_alloc_t alloc;
        int         entry;
        dir_op_t    release_op;
        dir_op_t    second;
        dir_res_t   got;
        string      what;
        region = make_region(860 + 5 * distance + follower, 123);
        granule = granule_join(region, 5'd7);
        line = line_id_t'(50 + 5 * distance + follower);

        // recall entry of the victim, its answer claimed
        entry = -1;
        for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
          if (!m_rcl_used[candidate]) entry = candidate;
        end
        check(entry >= 0, "no free recall entry");
        if (entry < 0) continue;
        alloc = '0;
        alloc.region = region;
        alloc.gstates[2*7+:2] = GS_U;
        recall_alloc(rcl_id_t'(entry), alloc, cycle);
        m_rcl_msg[entry][7] = 1;
        begin
          dir_op_t answer;
          answer = recall_outcome_op(region, 7, entry, 1);
          answer.line = line;
          push(answer, 0);
        end
        drain(100);
        check(last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_CLAIM, "dirty answer not claimed");

        // release and the follower at the given distance
        release_op = make_op(DOP_RCL_RELEASE, region, 0);
        release_op.tag = 8'(entry);
        case (follower)
          0: second = lookup_op(region, 7, FSNP_UNIQUE);
          1: second = check_op(region, 7, DREQ_READ_SHARED);
          2: second = check_op(region, 7, DREQ_WRITEBACK);
          3: second = complete_op(region, 7, GS_U);
          default: begin
            second = complete_op(region, 7, GS_U);
            second.req = DREQ_CLEAN_UNIQUE;
          end
        endcase
        pair_seen[5][kind_of(second.opc)][distance-1] = 0;
        issue_pair(release_op, second, distance, got);
        what = $sformatf("follower %0d at distance %0d", follower, distance);
        check(pair_seen[5][kind_of(second.opc)][distance-1], {"release pair not met: ", what});
        case (follower)
          0: begin
            bit taken;
            taken = last_rcl_cmd_valid && last_rcl_cmd.cmd == RCMD_TAKEN
                && last_rcl_cmd.granule == granule;
            check(got.res == DRES_TAKE_DATA && got.line == line && taken, {
                  "snoop did not take the released claim: ", what});
            check(!m_orphan_line.exists(granule), {"claim kept after the snoop took it: ", what});
          end
          1: check(got.res == DRES_WAIT, {"read did not wait for the released claim: ", what});
          2: check(got.res == DRES_WB_TAKEN, {"writeback of a claimed granule: ", what});
          3: check(got.res == DRES_REPLAY, {"completion over the released claim: ", what});
          default: begin
            // The claim has no entry left, so nothing may name one.
            check(got.res == DRES_REPLAY && !last_rcl_cmd_valid, {
                  "upgrade completion over the released claim: ", what});
          end
        endcase

        // the tracker takes a claim left behind, and its writeback then leaves
        run(12);
        check(!m_orphan_line.exists(granule), {"claim never handed to the tracker: ", what});
        if (follower != 0) begin
          trk_row_t row;
          row = m_trk.exists(granule) ? m_trk[granule] : '0;
          check(row.wb_claimed && row.wb_line == line, {"tracker holds no claim: ", what});
        end
        if (m_trk.exists(granule)) m_trk[granule].wb_claimed = 0;
        push(lookup_op(region, 7, FSNP_SHARED), 0);
        drain(100);
        expect_last(DRES_ANSWER_DIR, {"snoop after the claimed writeback left: ", what});
      end
    end
    orphan_meets_victim();
    orphan_meets_live_entry();
    orphan_taken_then_writeback();
  endtask

  // A snoop takes a recall claim, of a live entry or one that outlived its entry, and the slice's
  // own writeback of the granule is checked 1 to 3 cycles behind it. The SnpRespData carries the
  // data, so the check must find it gone and hand its fence stamp to no claim.
  task automatic orphan_taken_then_writeback();
    slot_always = 1;
    for (int round = 0; round < 6; round++) begin
      int distance;
      bit released;
      int unsigned set;
      region_t     region;
      granule_t    granule;
      line_id_t    line;
      rcl_alloc_t  alloc;
      int          entry;
      dir_op_t     answer;
      dir_op_t     release_op;
      dir_op_t     writeback;
      dir_res_t    got;
      string       what;
      distance = 1 + round % 3;
      released = round >= 3;
      set = 110 + round;
      region = make_region(870 + round, set);
      granule = granule_join(region, 5'd11);
      line = line_id_t'(84 + round);
      what = $sformatf("%s claim, distance %0d", released ? "orphan" : "live", distance);

      // orphan claim on granule 11, held while the tracker is full
      entry = -1;
      for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
        if (!m_rcl_used[candidate]) entry = candidate;
      end
      check(entry >= 0, "no free recall entry");
      if (entry < 0) continue;
      alloc = '0;
      alloc.region = region;
      alloc.gstates[2*11+:2] = GS_U;
      recall_alloc(rcl_id_t'(entry), alloc, cycle);
      m_rcl_msg[entry][11] = 1;
      answer = recall_outcome_op(region, 11, entry, 1);
      answer.line = line;
      push(answer, 0);
      drain(100);
      if (released) begin
        handoff_hold = 1;
        release_op = make_op(DOP_RCL_RELEASE, region, 0);
        release_op.tag = 8'(entry);
        push(release_op, 0);
        drain(100);
        check(m_orphan_line.exists(granule), {"no orphan claim: ", what});
      end

      pair_seen[0][2][distance-1] = 0;
      writeback = check_op(region, 11, DREQ_WRITEBACK);
      issue_pair(lookup_op(region, 11, FSNP_UNIQUE), writeback, distance, got);
      check(pair_seen[0][2][distance-1], {"snoop and writeback pair not met: ", what});
      check(!m_orphan_line.exists(granule), {"claim kept after the snoop took it: ", what});
      check(got.res == DRES_WB_TAKEN && !last_trk_cmd_valid, {
            "writeback behind the snoop that took the claim passed its stamp on: ", what});
      handoff_hold = 0;
      if (!released) begin
        release_op = make_op(DOP_RCL_RELEASE, region, 0);
        release_op.tag = 8'(entry);
        push(release_op, 0);
      end
      drain(100);
    end
    slot_always = 0;
  endtask

  // The region of a claim still waiting for the tracker is allocated again and becomes the
  // victim of the next allocation. A snoop right behind that allocation must still take the data.
  task automatic orphan_meets_victim();
    slot_always = 1;
    for (int distance = 1; distance <= 3; distance++) begin
      int unsigned set;
      region_t     region;
      granule_t    granule;
      line_id_t    line;
      rcl_alloc_t  alloc;
      int          entry;
      dir_op_t     answer;
      dir_op_t     release_op;
      dir_op_t     allocation;
      dir_res_t    got;
      string       what;
      set = 124 + distance;
      region = make_region(880 + distance, set);
      granule = granule_join(region, 5'd9);
      line = line_id_t'(80 + distance);
      what = $sformatf("distance %0d", distance);

      // orphan claim on granule 9, held while the tracker is full
      entry = -1;
      for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
        if (!m_rcl_used[candidate]) entry = candidate;
      end
      check(entry >= 0, "no free recall entry");
      if (entry < 0) continue;
      alloc = '0;
      alloc.region = region;
      alloc.gstates[2*9+:2] = GS_U;
      recall_alloc(rcl_id_t'(entry), alloc, cycle);
      m_rcl_msg[entry][9] = 1;
      answer = recall_outcome_op(region, 9, entry, 1);
      answer.line = line;
      push(answer, 0);
      drain(100);
      handoff_hold = 1;
      release_op = make_op(DOP_RCL_RELEASE, region, 0);
      release_op.tag = 8'(entry);
      push(release_op, 0);
      drain(100);
      check(m_orphan_line.exists(granule), {"no orphan claim: ", what});

      // the region comes back with one granule, the rest of the set with two each
      push(complete_op(region, 4, GS_S), 0);
      for (int tag = 1; tag < NUM_WAYS; tag++) begin
        push(complete_op(make_region(880 + 10 * tag + distance, set), 1, GS_S), 0);
        push(complete_op(make_region(880 + 10 * tag + distance, set), 2, GS_S), 0);
      end
      drain(300);
      check(choose_victim(set) == way_of(region), {"region is not the victim: ", what});

      pair_seen[3][0][distance-1] = 0;
      allocation = complete_op(make_region(990 + distance, set), 3, GS_U);
      issue_pair(allocation, lookup_op(region, 9, FSNP_UNIQUE), distance, got);
      check(pair_seen[3][0][distance-1], {"victim pair not met: ", what});
      check(find_recall(region) >= 0, {"region not recalled: ", what});
      check(got.res == DRES_TAKE_DATA && got.line == line, {
            "snoop behind the victim allocation missed the orphan claim: ", what});

      // the new recall ends
      handoff_hold  = 0;
      recall_active = 1;
      for (int spin = 0; spin < 2000 && find_recall(region) >= 0; spin++) step();
      recall_active = 0;
      drain(100);
      check(find_recall(region) < 0, {"recall of the region did not end: ", what});
    end
    slot_always = 0;
  endtask

  // A claim still waiting for the tracker when its region is recalled again belongs to no live
  // entry. An upgrade completion on that granule must replay, because a completion into the new
  // entry would name an entry that does not hold the granule's message. The lookup tells the two
  // kinds of claim apart only by its orphan flag.
  task automatic orphan_meets_live_entry();
    int unsigned set;
    region_t     region;
    granule_t    granule;
    line_id_t    line;
    rcl_alloc_t  alloc;
    int          entry;
    dir_op_t     answer;
    dir_op_t     release_op;
    dir_op_t     upgrade;
    string       what;
    slot_always = 1;
    set = 120;
    region = make_region(876, set);
    granule = granule_join(region, 5'd9);
    line = line_id_t'(90);
    what = "upgrade completion";

    // orphan claim on granule 9, held while the tracker is full
    entry = -1;
    for (int candidate = NUM_RECALL - 1; candidate >= 0; candidate--) begin
      if (!m_rcl_used[candidate]) entry = candidate;
    end
    check(entry >= 0, "no free recall entry");
    if (entry >= 0) begin
      alloc = '0;
      alloc.region = region;
      alloc.gstates[2*9+:2] = GS_U;
      recall_alloc(rcl_id_t'(entry), alloc, cycle);
      m_rcl_msg[entry][9] = 1;
      answer = recall_outcome_op(region, 9, entry, 1);
      answer.line = line;
      push(answer, 0);
      drain(100);
      handoff_hold = 1;
      release_op = make_op(DOP_RCL_RELEASE, region, 0);
      release_op.tag = 8'(entry);
      push(release_op, 0);
      drain(100);
      check(m_orphan_line.exists(granule), {"no orphan claim: ", what});

      // the region comes back with one granule and is recalled again as the victim
      push(complete_op(region, 4, GS_S), 0);
      for (int tag = 1; tag < NUM_WAYS; tag++) begin
        push(complete_op(make_region(876 + 10 * tag, set), 1, GS_S), 0);
        push(complete_op(make_region(876 + 10 * tag, set), 2, GS_S), 0);
      end
      drain(300);
      check(choose_victim(set) == way_of(region), {"region is not the victim: ", what});
      push(complete_op(make_region(996, set), 3, GS_U), 0);
      drain(100);
      check(find_recall(region) >= 0, {"region not recalled again: ", what});
      check(m_orphan_line.exists(granule), {"orphan claim gone before the upgrade: ", what});

      // the upgrade completion meets the orphan claim beside the live entry
      upgrade = complete_op(region, 9, GS_U);
      upgrade.req = DREQ_CLEAN_UNIQUE;
      push(upgrade, 0);
      drain(100);
      expect_last(DRES_REPLAY, {"completion into the live entry over an orphan claim: ", what});
      check(!last_rcl_cmd_valid, {"command for the live entry over an orphan claim: ", what});

      // the new recall ends and the claim goes to the tracker
      handoff_hold  = 0;
      recall_active = 1;
      for (int spin = 0; spin < 2000 && find_recall(region) >= 0; spin++) step();
      recall_active = 0;
      drain(100);
      check(find_recall(region) < 0, {"recall of the region did not end: ", what});
    end
    slot_always = 0;
  endtask

  // Times one op against the paced scrub walk, which reads one set a cycle at interval 1 while
  // no other source is valid. The walk pointer is read only to time the stimulus.
  task automatic scrub_pair(dir_op_t op, bit scrub_first, int unsigned distance);
    int unsigned set;
    int unsigned target;
    int unsigned spin;
    int          older;
    int          younger;
    set = set_of_region(region_of_granule(op.granule));
    older = scrub_first ? KIND_SCRUB : kind_of(op.opc);
    younger = scrub_first ? kind_of(op.opc) : KIND_SCRUB;
    target = scrub_first ? (set + 127) % 128 : (set + 128 - distance) % 128;
    pair_seen[older][younger][distance-1] = 0;
    spin = 0;
    while (int'(u_scrub.pointer_r) != target && spin < 400) begin
      step();
      spin++;
    end
    push(op, scrub_first ? distance + 1 : 1);
    drain(100);
    check(pair_seen[older][younger][distance-1], $sformatf(
          "scrub pair not met: kind %0d then kind %0d at distance %0d", older, younger, distance));
  endtask

  // Every op kind before and after a scrub read of its set at distances 1 to 3
  task automatic test_scrub_meets_ops();
    int unsigned set;
    region_t     held;
    int          entries[$];
    phase = "scrub meets ops";
    quiet_config();
    set  = 122;
    held = make_region(820, set);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (m_valid[set][way] && m_gs[set][way][19] == GS_S) held = make_region(m_tag[set][way], set);
    end

    // six recall entries of one-granule regions, each the victim of the next allocation
    slot_always = 1;
    for (int index = 0; index < 6; index++) begin
      region_t victim;
      int entry;
      victim = make_region(m_tag[set][choose_victim(set)], set);
      push(complete_op(make_region(840 + index, set), 3, GS_U), 0);
      drain(100);
      entry = find_recall(victim);
      check(entry >= 0 && m_rcl_gs[entry][3] == GS_U, "one-granule victim not recalled");
      if (entry >= 0) entries.push_back(entry);
    end
    slot_always = 0;

    cfg.scrub_enable = 1;
    cfg.scrub_interval = 16'd1;
    run(4);
    for (int order = 0; order < 2; order++) begin
      for (int distance = 1; distance <= 3; distance++) begin
        int slot;
        slot = 3 * order + distance - 1;
        scrub_pair(lookup_op(held, 2, FSNP_SHARED), order == 1, distance);
        scrub_pair(outcome_op(held, 19, GS_S), order == 1, distance);
        scrub_pair(check_op(held, 5, DREQ_READ_SHARED), order == 1, distance);
        scrub_pair(complete_op(held, 5, GS_S), order == 1, distance);
        if (slot < entries.size()) begin
          m_rcl_msg[entries[slot]][3] = 1;
          scrub_pair(recall_outcome_op(m_rcl_region[entries[slot]], 3, entries[slot], 0),
                     order == 1, distance);
        end
      end
    end
    for (int order = 0; order < 2; order++) begin
      for (int distance = 1; distance <= 3; distance++) begin
        int slot;
        slot = 3 * order + distance - 1;
        if (slot < entries.size()) begin
          dir_op_t release_op;
          release_op = make_op(DOP_RCL_RELEASE, m_rcl_region[entries[slot]], 0);
          release_op.tag = 8'(entries[slot]);
          scrub_pair(release_op, order == 1, distance);
        end
      end
    end
    cfg.scrub_enable = 0;
    run(4);
    check(entries.size() == 6 && free_recalls() == NUM_RECALL, "recall entries left behind");
  endtask

  // The scrub that follows an injection meets the paced walk in the same set. The walk pointer
  // is read only to time the stimulus.
  task automatic test_scrub_pairs();
    int unsigned set;
    region_t region;
    int way;
    phase = "scrub pairs";
    quiet_config();
    set = 60;
    region = make_region(77, set);
    push(complete_op(region, 0, GS_U), 0);
    drain(100);
    way = -1;
    for (int candidate = 0; candidate < NUM_WAYS; candidate++) begin
      if (m_valid[set][candidate] && m_tag[set][candidate] == tag_of_region(region)) begin
        way = candidate;
      end
    end
    cfg.scrub_enable   = 1;
    cfg.scrub_interval = 16'd1;
    for (int lead = 0; lead < 8; lead++) begin
      int unsigned spin;
      arm_injection(set, way, CW_STATE, 1);
      spin = 0;
      while (int'(u_scrub.pointer_r) != (set + 128 - lead) % 128 && spin < 400) begin
        step();
        spin++;
      end
      push(complete_op(region, 1 + lead, GS_U), 0);
      drain(100);
      check(!m_inj_armed, "injection did not land");
      run(6);
    end
    cfg.scrub_enable = 0;
    run(4);
  endtask

  // Injections timed against the scrub walk, so that the injection's reads and the walk's read of
  // the same set meet at each distance whatever the random runs left uncovered.
  task automatic test_scrub_cadence();
    int unsigned set;
    phase = "scrub cadence";
    quiet_config();
    drain(100);
    set = 90;
    cfg.scrub_enable   = 1;
    cfg.scrub_interval = 16'd1;
    for (int lead = 0; lead < 8; lead++) begin
      int unsigned spin;
      spin = 0;
      while (int'(u_scrub.pointer_r) != (set + 128 - lead) % 128 && spin < 400) begin
        step();
        spin++;
      end
      arm_injection(set, lead, CW_STATE, 1);
      run(20);
      check(!m_inj_armed, "injection did not land");
    end
    cfg.scrub_enable = 0;
    run(4);
  endtask

  task automatic test_random(int unsigned seed, int unsigned cycles, bit with_reset);
    phase = $sformatf("random %0d", seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    quiet_config();
    retry_waits = 1;
    cfg.scrub_enable = chance(50);
    cfg.scrub_interval = 16'(1 + rnd(30));
    cfg.starve_limit = 8'(4 + rnd(20));
    pool_sets = 1 + rnd(3);
    pool_tags = 6 + rnd(10);
    pool_granules = 2 + rnd(6);
    traffic_rate = 40 + rnd(50);
    inject_rate = 1;
    ue_inject_rate = seed % 2;
    recall_active = 1;
    tracker_active = 1;
    for (int index = 0; index < cycles; index++) begin
      if (chance(traffic_rate) && queued() < 12) begin
        push(random_op(), rnd(3));
      end
      if (!m_inj_armed && chance(inject_rate)) begin
        int unsigned set;
        set = 7 + 40 * rnd(pool_sets);
        arm_injection(set, rnd(8), rnd(3), (chance(ue_inject_rate * 20)) ? 2 : 1);
      end
      if (with_reset && index == cycles / 2) begin
        do_reset(3);
        push(random_op(), 0);
        wait_init();
        check(accepted.valid, "no op in the first cycle after a reset in traffic");
      end
      step();
    end
    retry_waits = 0;
    drain(3000);
    recall_active  = 0;
    tracker_active = 0;
  endtask

`ifndef RPF_NETLIST
  // The ways of a set that P3 last decoded with both tag copies uncorrectable
  logic [NUM_WAYS-1:0] p3_fatal_seen[NUM_SETS];

  always @(posedge clk) begin
    if (rst_n && dut.p3_r.valid) begin
      p3_fatal_seen[set_of_region(region_of_granule(dut.p3_r.op.granule))] <= dut.p3_fatal_r;
    end
  end
`endif

  // Counts every error report.
  always @(posedge clk) begin
    if (rst_n && err.valid) error_reports <= error_reports + 1;
    if (rst_n && err.valid && err.err == ERR_DIR_FATAL) fatal_reports <= fatal_reports + 1;
    if (rst_n && evt_ce) ce_events <= ce_events + 1;
    if (rst_n && evt_ue) ue_events <= ue_events + 1;
  end

  // MAIN
  initial begin
    int unsigned seeds;
    int unsigned first_seed;
    int unsigned random_waits;
    failures = 0;
    checks = 0;
    cycle = 0;
    rng_state = 64'h1234_5678_9abc_def1;
    inj = '0;
    inj_read_now = 0;
    inj_read_set = '0;
    inj_next = '0;
    slot_next = 1;
    slot_block = 0;
    slot_always = 0;
    poke_now = 0;
    handoff_hold = 0;
    recall_active = 0;
    tracker_active = 0;
    in_reset = 1;
    rst_n = 0;
    quiet_config();
    for (int src = 0; src < NUM_SRC; src++) begin
      src_valid[src] = 0;
      src_op[src] = '0;
    end
    trk_cam = '0;
    rcl_cam = '0;
    rcl_slot_avail = 1;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 6;
    if (!$value$plusargs("first=%d", first_seed)) first_seed = 1;

    test_init_first_op();
    test_basic();
    test_victim();
    test_errors();
    test_starve();
    test_scrub_walk();
    test_bypass();
    test_pairs();
    test_scrub_pairs();
    test_upgrade_lost();
    test_read_waits_recall();
    test_snoop_meets_unsent_recall();
    test_retry_yield();
    test_orphan_claim();
    test_granule_recall();
    test_outcome_meets_fresh_recall();
    test_scrub_meets_ops();
    for (int seed = first_seed; seed < first_seed + seeds; seed++) begin
      test_random(seed, 6000, seed % 3 == 0);
    end
    random_waits = wb_unacked_waits;
    // Placed after the random runs, whose pair coverage depends on the cycle they start in.
    test_recall_answer_window();
    test_writeback_unacked();
    test_scrub_cadence();

    phase = "coverage";
    for (int older = 0; older < NUM_KINDS; older++) begin
      for (int younger = 0; younger < NUM_KINDS; younger++) begin
        for (int distance = 0; distance < 3; distance++) begin
          check(pair_seen[older][younger][distance], $sformatf(
                "pair not covered: kind %0d then kind %0d at distance %0d",
                older,
                younger,
                distance + 1
                ));
        end
      end
    end

    $display(
        "dir_slice: %0d checks, %0d operations, %0d victims, %0d uncorrectable hand-offs, %0d injections landed, %0d error reports, %0d cycles",
        checks, ops_done, recalls_allocated, ue_handoffs, injections_landed, error_reports, cycle);
    $display("dir_slice: %0d orphan claims handed to the tracker, %0d granule recalls", claims_handed,
             singles_allocated);
    $display("dir_slice: %0d writeback checks waited for a claimed writeback's Comp, %0d of them in random traffic",
             wb_unacked_waits, random_waits);
    check(wb_unacked_waits != 0, "no writeback check met a claim past DBIDResp");
    foreach (failure_kinds[kind]) begin
      $display("  %0d x %s", failure_kinds[kind], kind);
    end
    if (failures == 0) begin
      $display("dir_slice: 1 passed, 0 failed");
    end else begin
      $display("dir_slice: 0 passed, 1 failed (%0d failing checks)", failures);
      $fatal(1, "dir_slice unit test failed");
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endmodule
