// Snoop engine testbench with directory, crossbar, slice and line-buffer models
module tb_snoop_engine;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned P3_DELAY = 3;  // lookup accepted at P0, result at P3
  localparam int unsigned SNOOP_LINES = 40;  // lines 0 to 39 serve the snoop class
  localparam int unsigned CLAIM_LINE_BASE = 64;  // claim lines named by TAKE_DATA results
  localparam int unsigned WATCHDOG = 200000;  // cycles
  localparam int unsigned ERROR_LIMIT = 50;
  localparam int unsigned TXN_TRIES = 64;  // random picks before a txn scan

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  cfg_t                   cfg;
  logic                   req_valid;
  logic                   req_ready;
  snp_req_t               req;
  logic                   txrsp_valid;
  logic                   txrsp_ready;
  snp_txrsp_t             txrsp;
  logic                   txdat_valid;
  logic                   txdat_ready;
  snp_txdat_t             txdat;
  logic                   txdat_sent;
  logic           [D-1:0] lookup_valid;
  logic           [D-1:0] lookup_ready;
  dir_op_t        [D-1:0] lookup;
  logic           [D-1:0] update_valid;
  logic           [D-1:0] update_ready;
  dir_op_t        [D-1:0] update;
  logic           [D-1:0] res_valid;
  dir_res_t       [D-1:0] res;
  logic                   msg_valid;
  logic                   msg_ready;
  slice_snp_t             msg;
  snp_id_t                line_lookup_id;
  line_id_t               line_lookup_line;
  logic                   msg_rsp_valid;
  slice_snp_rsp_t         msg_rsp;
  granule_t               cam_granule;
  logic                   cam_hit;
  logic         [D-1:0]   dir_cam_fwd;
  logic                   lb_alloc_ready;
  line_id_t               lb_alloc_line;
  logic                   lb_alloc;
  logic                   lb_free_valid;
  line_id_t               lb_free_line;
  err_event_t             err;
  logic                   evt_dir;
  logic                   evt_fwd;
  logic                   fence_perf_valid;
  fence_stamp_t           fence_perf;
  logic         [D-1:0]   fence_take_valid;
  fence_stamp_t [D-1:0]   fence_take_stamp;
  logic                   txdat_stamp_valid;
  fence_stamp_t           txdat_stamp;

  rpf_snoop_engine u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req             (req),
      .o_txrsp_valid     (txrsp_valid),
      .i_txrsp_ready     (txrsp_ready),
      .o_txrsp           (txrsp),
      .o_txdat_valid     (txdat_valid),
      .i_txdat_ready     (txdat_ready),
      .o_txdat           (txdat),
      .i_txdat_sent      (txdat_sent),
      .o_dir_lookup_valid(lookup_valid),
      .i_dir_lookup_ready(lookup_ready),
      .o_dir_lookup      (lookup),
      .o_dir_update_valid(update_valid),
      .i_dir_update_ready(update_ready),
      .o_dir_update      (update),
      .i_dir_res_valid   (res_valid),
      .i_dir_res         (res),
      .o_msg_valid       (msg_valid),
      .i_msg_ready       (msg_ready),
      .o_msg             (msg),
      .i_line_lookup_id  (line_lookup_id),
      .o_line_lookup_line(line_lookup_line),
      .i_msg_rsp_valid   (msg_rsp_valid),
      .i_msg_rsp         (msg_rsp),
      .i_cam_granule     (cam_granule),
      .o_cam_hit         (cam_hit),
      .i_dir_cam_granule ({D{cam_granule}}),
      .o_dir_cam_fwd     (dir_cam_fwd),
      .i_lb_alloc_ready  (lb_alloc_ready),
      .i_lb_alloc_line   (lb_alloc_line),
      .o_lb_alloc        (lb_alloc),
      .o_lb_free_valid   (lb_free_valid),
      .o_lb_free_line    (lb_free_line),
      .o_err             (err),
      .o_evt_dir_answered(evt_dir),
      .o_evt_forwarded   (evt_fwd),
      .i_fence_take_valid(fence_take_valid),
      .i_fence_take_stamp(fence_take_stamp),
      .o_fence_perf_valid(fence_perf_valid),
      .o_fence_perf      (fence_perf),
      .o_txdat_stamp_valid(txdat_stamp_valid),
      .o_txdat_stamp      (txdat_stamp)
  );

  // KNOBS
  int unsigned lookup_ready_pct;
  int unsigned update_ready_pct;
  int unsigned txrsp_ready_pct;
  int unsigned txdat_ready_pct;
  int unsigned msg_ready_pct;
  int unsigned alloc_ready_pct;
  int unsigned slice_lat_max;
  int unsigned mix_pct[5];  // miss, take, forward S, forward U, forward under UE
  int unsigned wait_pct;
  int unsigned hold_pct;  // forwards held on an unaccepted slice response before they go
  int unsigned holds_given;
  int unsigned late_pct;  // forwards whose slice answers after the timeout
  int unsigned replay_pct;  // outcomes the directory replays once
  int unsigned dirty_pct;  // forwards under U whose slice answers dirty
  int unsigned link_pct;  // cycles in which the link sends a queued SnpRespData
  bit link_hold;  // the home gives no TXDAT credits
  bit directed_cam;  // the directory slices look up one granule chosen by a directed case
  granule_t directed_granule;
  bit check_miss_exact;  // a miss is answered exactly 5 cycles after acceptance
  bit check_miss_bound;  // a miss is answered at most 6 cycles after acceptance

  // Directory answers on TXRSP in the cycle after P3. The fabric port adds its own register
  // and the RX buffer sits ahead of acceptance, so 6 here is the 8-cycle requirement.
  localparam int unsigned MISS_EXACT = 5;
  localparam int unsigned MISS_BOUND = 6;

  // SCOREBOARD
  typedef enum int {
    SC_MISS,
    SC_TAKE,
    SC_FWD_S,
    SC_FWD_U,
    SC_FWD_UE
  } scen_e;

  typedef struct {
    scen_e    scen;
    granule_t granule;
    fsnp_op_e op;
    fab_txn_t txn;
    int       acc_cyc;
    int       waits_left;
    int       holds_left;
    bit       lk_open;  // lookup valid toward its directory slice or in the pipeline
    int       lookups;  // lookups taken by the directory
    int       lk_close_cyc;
    int       tag;
    bit       forwarded;
    int       fwd_cyc;
    bit       msg_seen;
    bit       answered;
    int       ans_cyc;
    bit       keep_s;
    bit       dirty;
    bit       late;
    bit       has_line;
    line_id_t data_line;
    bit       data_line_known;
    line_id_t take_line;
    bit       outcome_done;
    int       outcome_cyc;
    bit       replayed;     // the directory replayed its outcome once
    bit       responded;
    int       resp_cyc;
    bit       timed_out;
    bit       poison_seen;
    bit       stamped;      // a writeback's fence stamp was handed over with its data
    bit       stamp_seen;
    bit       dat_owed;     // a data answer is due: a take, or a dirty outcome applied
    int       dat_owed_cyc;
    bit       dat_left;     // its last beat is on the link
  } snoop_t;

  snoop_t   sn                [int];
  int       tag_owner         [int];  // tracker id to snoop index, from the lookup tags
  int       txn_owner         [int];
  int       gran_owner        [  granule_t];
  int       line_user         [int];  // snoop line to the snoop whose dirty data it holds
  int       next_id;
  int       answered_count;
  int       errors;
  int       cyc;
  int       evt_dir_count;
  int       evt_fwd_count;
  int       exp_dir_count;
  int       exp_fwd_count;
  int       replays_given;
  int       timeout_err_count;
  int       stamps_given;
  int       stamps_on_txdat;
  int       stamps_orphan;
  int       stamp_owner       [int];  // stamp key to the snoop it was handed to
  int       exp_timeouts;
  int       max_miss_latency;
  granule_t next_granule;
  bit       snoop_line_held   [SNOOP_LINES];
  int       snoop_lines_out;
  bit       claim_line_held   [int];

  // Result queues of the directory model, one per slice, ordered by due cycle
  typedef struct {
    int       due;
    dir_res_t res;
  } pending_res_t;
  pending_res_t res_q[D][$];

  // Slice answers waiting to be reported, one per cycle
  typedef struct {
    int due;
    int id;
  } pending_ans_t;
  pending_ans_t ans_q      [$];

  // Snoops whose SnpRespData waits for the link, in TXDAT order
  int           link_q     [$];

  // Generator queue
  int           gen_q      [$];
  int           gen_budget;

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cyc, text);
    errors++;
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL: stopped after %0d errors", errors);
      $fatal(1);
    end
  endfunction

  function automatic int pct(int unsigned percent);
    return (($urandom % 100) < percent) ? 1 : 0;
  endfunction

  function automatic scen_e pick_scen();
    int unsigned total;
    int unsigned roll;
    total = 0;
    for (int i = 0; i < 5; i++) total += mix_pct[i];
    roll = $urandom % total;
    for (int i = 0; i < 5; i++) begin
      if (roll < mix_pct[i]) return scen_e'(i);
      roll -= mix_pct[i];
    end
    return SC_MISS;
  endfunction

  function automatic ssnp_op_e fwd_op_of(fsnp_op_e op);
    case (op)
      FSNP_SHARED: return SSNP_SHARED;
      FSNP_UNIQUE: return SSNP_UNIQUE;
      default: return SSNP_CLEAN_INVALID;
    endcase
  endfunction

  function automatic gstate_e expected_kept(int id);
    if (sn[id].timed_out) return GS_I;
    return sn[id].keep_s ? GS_S : GS_I;
  endfunction

  function automatic bit txn_busy(fab_txn_t txn);
    int owner;
    if (!txn_owner.exists(int'(txn))) return 0;
    owner = txn_owner[int'(txn)];
    return !sn[owner].responded || cyc - sn[owner].resp_cyc < 8;
  endfunction

  // New snoop for the generator
  // A txn is reused only once its last snoop has been answered for a while. When every txn is
  // still in use the generator waits for a later cycle, so a run whose snoops are never
  // answered keeps its clock going until the watchdog ends it.
  function automatic bit new_snoop();
    int id;
    int tries;
    fab_txn_t txn;
    tries = 0;
    do begin
      txn = fab_txn_t'($urandom);
      tries++;
    end while (txn_busy(txn) && tries < TXN_TRIES);
    for (int step = 0; step < (1 << FAB_TXN_W) && txn_busy(txn); step++) begin
      txn = txn + fab_txn_t'(1);
    end
    if (txn_busy(txn)) return 0;

    id = next_id++;
    sn[id].acc_cyc = 0;
    sn[id].forwarded = 0;
    sn[id].lk_open = 0;
    sn[id].lookups = 0;
    sn[id].lk_close_cyc = -10;
    sn[id].fwd_cyc = 0;
    sn[id].msg_seen = 0;
    sn[id].answered = 0;
    sn[id].ans_cyc = 0;
    sn[id].data_line = '0;
    sn[id].data_line_known = 0;
    sn[id].take_line = '0;
    sn[id].outcome_done = 0;
    sn[id].outcome_cyc = 0;
    sn[id].replayed = 0;
    sn[id].responded = 0;
    sn[id].resp_cyc = 0;
    sn[id].timed_out = 0;
    sn[id].poison_seen = 0;
    sn[id].stamped = 0;
    sn[id].stamp_seen = 0;
    sn[id].dat_owed = 0;
    sn[id].dat_owed_cyc = 0;
    sn[id].dat_left = 0;
    sn[id].scen = pick_scen();
    sn[id].granule = next_granule;
    gran_owner[next_granule] = id;
    next_granule = next_granule + granule_t'(1 + ($urandom % 7) * 32);
    sn[id].op = fsnp_op_e'($urandom % 3);
    txn_owner[int'(txn)] = id;
    sn[id].txn = txn;
    sn[id].waits_left = pct(wait_pct) ? 1 + int'($urandom % 3) : 0;
    sn[id].keep_s = (sn[id].op == FSNP_SHARED) && pct(50);
    sn[id].dirty = (sn[id].scen == SC_FWD_U || sn[id].scen == SC_FWD_UE) && pct(dirty_pct);
    sn[id].late = (sn[id].scen != SC_MISS) && (sn[id].scen != SC_TAKE) && pct(late_pct);
    sn[id].has_line = (sn[id].scen == SC_FWD_U) || (sn[id].scen == SC_FWD_UE);
    // Holds last longer than the timeout in all, which the paused timer must not count.
    sn[id].holds_left = (!sn[id].late && (sn[id].scen != SC_MISS) && (sn[id].scen != SC_TAKE)
                         && pct(hold_pct)) ? 6 + int'($urandom % 3) : 0;
    sn[id].tag = -1;
    gen_q.push_back(id);
    return 1;
  endfunction

  function automatic dir_res_t lookup_result(int id, int tag);
    dir_res_t r;
    r = '0;
    r.opc = DOP_SNP_LOOKUP;
    r.tag = 8'(tag);
    if (sn[id].waits_left > 0) begin
      sn[id].waits_left--;
      r.res = DRES_WAIT;
      return r;
    end
    if (sn[id].holds_left > 0) begin
      sn[id].holds_left--;
      holds_given++;
      r.res = DRES_HOLD_RSP;
      return r;
    end
    case (sn[id].scen)
      SC_MISS: r.res = DRES_ANSWER_DIR;
      SC_TAKE: begin
        r.res = DRES_TAKE_DATA;
        r.line = line_id_t'(CLAIM_LINE_BASE + (id % 32));
        sn[id].take_line = r.line;
        claim_line_held[int'(r.line)] = 1;
      end
      default: begin
        r.res = DRES_FORWARD;
        r.fwd_op = fwd_op_of(sn[id].op);
        r.state = (sn[id].scen == SC_FWD_S) ? GS_S : GS_U;
        r.ue = (sn[id].scen == SC_FWD_UE);
        if (r.ue) r.state = GS_S;
      end
    endcase
    return r;
  endfunction

  // STIMULUS AND MODELS
  logic [D-1:0] update_ready_knob;
  assign update_ready = update_ready_knob & ~lookup_valid;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      req_valid <= 1'b0;
      res_valid <= '0;
      msg_rsp_valid <= 1'b0;
    end else begin
      // Fabric: snoops one per cycle while the generator has them
      if (req_valid && req_ready) begin
        int id;
        id = gen_q.pop_front();
        sn[id].acc_cyc = cyc;
      end
      if (gen_budget > 0 && gen_q.size() < 2 && new_snoop()) begin
        gen_budget--;
      end
      if (gen_q.size() > 0) begin
        req_valid <= 1'b1;
        req.op <= sn[gen_q[0]].op;
        req.txn <= sn[gen_q[0]].txn;
        req.granule <= sn[gen_q[0]].granule;
      end else begin
        req_valid <= 1'b0;
      end

      // Directory: lookups and outcomes, result at P3
      for (int d = 0; d < D; d++) begin
        if (lookup_valid[d] && gran_owner.exists(lookup[d].granule)) begin
          sn[gran_owner[lookup[d].granule]].lk_open = 1;
        end
        if (lookup_valid[d] && lookup_ready[d]) begin
          int id;
          int tag;
          pending_res_t p;
          tag = int'(lookup[d].tag);
          if (lookup[d].opc != DOP_SNP_LOOKUP) fail("lookup opcode");
          if (dslice_of_granule(lookup[d].granule) != dslice_id_t'(d)) fail("lookup routed wrong");
          id = gran_owner.exists(lookup[d].granule) ? gran_owner[lookup[d].granule] : -1;
          if (id < 0 || sn[id].acc_cyc == 0) begin
            fail($sformatf("lookup for unknown granule %h", lookup[d].granule));
          end else begin
            if (lookup[d].snp_op != sn[id].op) fail("lookup snoop op");
            // Only a lookup after WAIT or HOLD_RSP may yield its slot at the directory.
            if (lookup[d].retry != (sn[id].lookups > 0)) begin
              fail($sformatf("lookup retry mark %0d after %0d lookups", lookup[d].retry,
                             sn[id].lookups));
            end
            sn[id].lookups++;
            if (sn[id].tag >= 0 && sn[id].tag != tag) fail("lookup tag changed");
            // A tracker is free again once its answer sits in the output register.
            if (sn[id].tag < 0 && tag_owner.exists(
                    tag
                ) && !sn[tag_owner[tag]].responded &&
                    !(txrsp_valid && int'(txrsp.txn) == int'(sn[tag_owner[tag]].txn)) &&
                    !(txdat_valid && int'(txdat.txn) == int'(sn[tag_owner[tag]].txn)))
              fail("tracker id in use");
            sn[id].tag = tag;
            tag_owner[tag] = id;
            p.due = cyc + P3_DELAY;
            p.res = lookup_result(id, tag);
            res_q[d].push_back(p);
          end
        end
        if (update_valid[d] && update_ready[d]) begin
          int id;
          pending_res_t p;
          if (!tag_owner.exists(int'(update[d].tag))) begin
            fail("outcome for unknown tracker");
          end else begin
            id = tag_owner[int'(update[d].tag)];
            if (update[d].opc != DOP_SNP_OUTCOME) fail("outcome opcode");
            if (update[d].granule != sn[id].granule) fail("outcome granule");
            if (!sn[id].answered) fail("outcome before the slice answered");
            if (update[d].state != expected_kept(id))
              fail($sformatf("outcome state %0d, expected %0d", update[d].state, expected_kept(id)
                   ));
            p.due = cyc + P3_DELAY;
            p.res = '0;
            p.res.opc = DOP_SNP_OUTCOME;
            p.res.tag = update[d].tag;
            p.res.res = DRES_DONE;
            // A recall entry allocated just ahead of the outcome makes the directory replay it.
            if (!sn[id].replayed && pct(replay_pct) != 0) begin
              p.res.res = DRES_REPLAY;
              sn[id].replayed = 1;
              replays_given++;
            end
            res_q[d].push_back(p);
          end
        end
      end
      for (int d = 0; d < D; d++) begin
        if (res_valid[d] && res[d].opc == DOP_SNP_LOOKUP) begin
          sn[tag_owner[int'(res[d].tag)]].lk_open = 0;
          sn[tag_owner[int'(res[d].tag)]].lk_close_cyc = cyc;
        end
        if (res_valid[d] && res[d].opc == DOP_SNP_LOOKUP && res[d].res == DRES_FORWARD) begin
          int id;
          id = tag_owner[int'(res[d].tag)];
          sn[id].forwarded = 1;
          sn[id].fwd_cyc = cyc;
        end
        if (res_valid[d] && res[d].opc == DOP_SNP_OUTCOME && res[d].res != DRES_REPLAY) begin
          int id;
          id = tag_owner[int'(res[d].tag)];
          sn[id].outcome_done = 1;
          sn[id].outcome_cyc = cyc;
          if (sn[id].dirty && !sn[id].late) begin
            sn[id].dat_owed = 1;
            sn[id].dat_owed_cyc = cyc;
          end
        end
        if (res_valid[d] && res[d].opc == DOP_SNP_LOOKUP && res[d].res == DRES_TAKE_DATA) begin
          int id;
          id = tag_owner[int'(res[d].tag)];
          sn[id].dat_owed = 1;
          sn[id].dat_owed_cyc = cyc;
        end
        // A writeback's stamp follows a take of its data, or a dirty answer that supersedes it.
        fence_take_valid[d] <= 1'b0;
        if (res_valid[d] && ((res[d].opc == DOP_SNP_LOOKUP && res[d].res == DRES_TAKE_DATA) ||
                             (res[d].opc == DOP_SNP_OUTCOME && sn[tag_owner[int'(res[d].tag)]].dirty))
            && pct(70) != 0) begin
          int id;
          id = tag_owner[int'(res[d].tag)];
          if (!sn[id].stamped) begin
            sn[id].stamped = 1;
            stamp_owner[int'(stamp_of(id))] = id;
            stamps_given++;
            fence_take_valid[d] <= 1'b1;
            fence_take_stamp[d] <= stamp_of(id);
          end
        end
        res_valid[d] <= 1'b0;
        if (res_q[d].size() > 0 && res_q[d][0].due == cyc + 1) begin
          res_valid[d] <= 1'b1;
          res[d] <= res_q[d][0].res;
          void'(res_q[d].pop_front());
        end
        lookup_ready[d] <= pct(lookup_ready_pct) != 0;
        update_ready_knob[d] <= pct(update_ready_pct) != 0;
      end

      // Crossbar and slices: messages and answers
      if (msg_valid && msg_ready) begin
        int tag;
        int id;
        pending_ans_t a;
        tag = int'(msg.msg.id);
        if (msg_is_recall(msg.msg.id) || !tag_owner.exists(tag)) begin
          fail("message id");
        end else begin
          id = tag_owner[tag];
          if (msg.msg.id != msg_id_of_snoop(snp_id_t'(tag))) fail("message id form");
          if (!sn[id].forwarded) fail("message before the forward decision");
          if (sn[id].msg_seen) fail("second message for one snoop");
          if (msg.msg.granule != sn[id].granule) fail("message granule");
          if (msg.port != l2_slice_of_granule(sn[id].granule)) fail("message port");
          if (msg.msg.op != fwd_op_of(sn[id].op)) fail("message op");
          sn[id].msg_seen = 1;
          a.id = id;
          a.due = cyc + 1 + int'($urandom % slice_lat_max);
          if (sn[id].late) a.due = cyc + 16 * int'(cfg.snp_timeout) + 40;
          ans_q.push_back(a);
        end
      end
      if (msg_rsp_valid) begin
        int id;
        id = tag_owner[int'(msg_rsp.id)];
        sn[id].answered = 1;
        sn[id].ans_cyc = cyc;
        if (sn[id].dirty) begin
          int line;
          line = int'(line_lookup_line);
          if (line >= SNOOP_LINES || !snoop_line_held[line]) begin
            fail($sformatf("dirty answer line %0d not held by the snoop class", line));
          end
          if (line_user.exists(line)) fail("line shared by two snoops");
          line_user[line] = id;
          sn[id].data_line = line_id_t'(line);
          sn[id].data_line_known = 1;
        end
      end
      msg_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < ans_q.size(); i++) begin
          if (ans_q[i].due <= cyc + 1 && pick < 0) pick = i;
        end
        if (pick >= 0) begin
          int id;
          id = ans_q[pick].id;
          msg_rsp_valid <= 1'b1;
          msg_rsp.id <= msg_id_of_snoop(snp_id_t'(sn[id].tag));
          msg_rsp.state <= sn[id].keep_s ? GS_S : GS_I;
          msg_rsp.dirty <= sn[id].dirty;
          msg_rsp.poisoned <= 1'b0;
          line_lookup_id <= snp_id_t'(sn[id].tag);
          ans_q.delete(pick);
        end
      end
      msg_ready <= pct(msg_ready_pct) != 0;

      // Line buffer, snoop class
      if (lb_alloc) begin
        if (!lb_alloc_ready) fail("line taken without ready");
        if (snoop_line_held[int'(lb_alloc_line)]) fail("line allocated twice");
        snoop_line_held[int'(lb_alloc_line)] = 1;
        snoop_lines_out++;
      end
      if (lb_free_valid) begin
        if (int'(lb_free_line) >= SNOOP_LINES || !snoop_line_held[int'(lb_free_line)]) begin
          fail($sformatf("free of line %0d not held", lb_free_line));
        end else begin
          snoop_line_held[int'(lb_free_line)] = 0;
          snoop_lines_out--;
          line_user.delete(int'(lb_free_line));
        end
      end
      begin
        int candidate;
        candidate = -1;
        for (int l = 0; l < SNOOP_LINES; l++) begin
          if (!snoop_line_held[l] && candidate < 0 && !(lb_alloc && l == int'(lb_alloc_line)))
            candidate = l;
        end
        lb_alloc_ready <= (candidate >= 0) && (pct(alloc_ready_pct) != 0);
        lb_alloc_line  <= line_id_t'((candidate >= 0) ? candidate : 0);
      end

      // Home: answers
      if (txrsp_valid && txrsp.from_dir) begin
        int id;
        id = txn_owner.exists(int'(txrsp.txn)) ? txn_owner[int'(txrsp.txn)] : -1;
        if (id >= 0 && sn[id].scen == SC_MISS) begin
          int latency;
          latency = cyc - sn[id].acc_cyc;
          if (latency > max_miss_latency) max_miss_latency = latency;
          if (check_miss_exact && sn[id].waits_left == 0 && latency != MISS_EXACT &&
              !sn[id].responded)
            fail($sformatf("miss answered %0d cycles after acceptance", latency));
          if (check_miss_bound && latency > MISS_BOUND)
            fail($sformatf("miss answered %0d cycles after acceptance", latency));
        end
      end
      if (txrsp_valid && txrsp_ready) begin
        check_answer(int'(txrsp.txn), 1'b0, txrsp.state, txrsp.from_dir, '0, 1'b0, 1'b0);
      end
      if (fence_perf_valid) check_orphan_stamp();
      if (txdat_valid && txdat_ready) begin
        check_txdat_stamp(int'(txdat.txn));
        check_answer(int'(txdat.txn), 1'b1, txdat.state, 1'b0, txdat.line, txdat.poison_all,
                     txdat.free_line);
      end
      txrsp_ready <= pct(txrsp_ready_pct) != 0;
      txdat_ready <= pct(txdat_ready_pct) != 0;

      // Fabric port and link: SnpRespData leaves in order, and its last beat is reported
      if (txdat_valid && txdat_ready && txn_owner.exists(int'(txdat.txn))) begin
        link_q.push_back(txn_owner[int'(txdat.txn)]);
      end
      txdat_sent <= 1'b0;
      if (link_q.size() > 0 && !link_hold && pct(link_pct) != 0) begin
        sn[link_q[0]].dat_left = 1;
        void'(link_q.pop_front());
        txdat_sent <= 1'b1;
      end

      // Recall engine lookup: a forwarded snoop hits from the forward decision until its outcome
      // is applied, past the slice's answer, and a snoop being looked up counts too, give or take
      // a cycle at either end
      begin
        bit expect_hit;
        bit may_hit;
        expect_hit = 0;
        may_hit = 0;
        if (gran_owner.exists(cam_granule)) begin
          int k;
          k = gran_owner[cam_granule];
          expect_hit = sn[k].forwarded && (sn[k].fwd_cyc < cyc) &&
              (!sn[k].outcome_done || (sn[k].outcome_cyc == cyc));
          may_hit = sn[k].lk_open || (sn[k].acc_cyc != 0 && cyc <= sn[k].lk_close_cyc + 1)
              || (sn[k].acc_cyc >= cyc - 1);
        end
        if ((cam_hit != expect_hit) && !(cam_hit && may_hit))
          fail($sformatf(
               "cam hit %0d for granule %h, expected %0d", cam_hit, cam_granule, expect_hit));
        // The directory slices' lookup covers every snoop the recall engine's lookup sees, and
        // stays set until the outcome is applied.
        if (cam_hit && (dir_cam_fwd != '1))
          fail($sformatf("directory cam %b for granule %h missed a snoop at its slice",
                         dir_cam_fwd, cam_granule));
        if (gran_owner.exists(cam_granule)) begin
          int k;
          k = gran_owner[cam_granule];
          if (sn[k].forwarded && (sn[k].fwd_cyc < cyc) && !sn[k].answered && (dir_cam_fwd != '1))
            fail($sformatf("directory cam %b for granule %h missed a forwarded snoop",
                           dir_cam_fwd, cam_granule));
        end
        // A writeback check must not find the granule free while the snoop's data answer has not
        // reached the link, or the write would count as performed ahead of its data.
        if (gran_owner.exists(cam_granule)) begin
          int k;
          k = gran_owner[cam_granule];
          if (sn[k].dat_owed && (sn[k].dat_owed_cyc < cyc) && !sn[k].dat_left &&
              (dir_cam_fwd != '1)) begin
            fail($sformatf("directory cam %b for granule %h while its data is not on the link",
                           dir_cam_fwd, cam_granule));
          end
        end
        if (directed_cam) begin
          cam_granule <= directed_granule;
        end else if (next_id > 0 && pct(70) != 0) begin
          int k;
          k = (next_id > 40) ? next_id - 1 - int'($urandom % 40) : int'($urandom % next_id);
          cam_granule <= sn[k].granule;
        end else begin
          cam_granule <= granule_t'($urandom);
        end
      end

      // Errors and events
      if (err.valid) begin
        int id;
        if (err.err != ERR_SNP_TIMEOUT || err.unit != UNIT_SNOOP) begin
          fail($sformatf("unexpected error %0d", err.err));
        end else begin
          id = txn_owner.exists(int'(err.syndrome)) ? txn_owner[int'(err.syndrome)] : -1;
          if (id < 0 || !sn[id].timed_out) fail("timeout error for a snoop not timed out");
          else if (err.addr != {sn[id].granule, 6'b0}) fail("timeout error address");
          timeout_err_count++;
        end
      end
      if (evt_dir) evt_dir_count++;
      if (evt_fwd) evt_fwd_count++;
    end
  end

  // FENCE STAMPS
  // A stamp handed over with a snoop's data must leave exactly once: beside that snoop's
  // SnpRespData on TXDAT, or on the performed port when the snoop had already timed out.
  function automatic fence_stamp_t stamp_of(int id);
    return fence_stamp_t'(id % (NUM_STREAMS << FENCE_EPOCH_W));
  endfunction

  function automatic void check_txdat_stamp(int txn);
    int id;
    if (!txn_owner.exists(txn)) return;
    id = txn_owner[txn];
    if (txdat_stamp_valid) begin
      if (!sn[id].stamped || sn[id].stamp_seen || txdat_stamp != stamp_of(id))
        fail($sformatf("stamp %0d beside the answer of snoop %0d", txdat_stamp, id));
      sn[id].stamp_seen = 1;
      stamps_on_txdat++;
    end else if (sn[id].stamped && !sn[id].stamp_seen) begin
      fail($sformatf("answer of snoop %0d left without its stamp", id));
    end
  endfunction

  function automatic void check_orphan_stamp();
    int key;
    int id;
    key = int'(fence_perf);
    id = stamp_owner.exists(key) ? stamp_owner[key] : -1;
    if (id < 0 || !sn[id].stamped || sn[id].stamp_seen) begin
      fail($sformatf("stamp %0d performed twice or never handed over", fence_perf));
    end else if (!sn[id].late) begin
      fail($sformatf("stamp of snoop %0d performed without its answer", id));
    end else begin
      sn[id].stamp_seen = 1;
      stamps_orphan++;
    end
  endfunction

  // Answer check against the scenario
  function automatic void check_answer(int txn, bit with_data, gstate_e state, bit from_dir,
                                       line_id_t line, bit poison_all, bit free_line);
    int id;
    if (!txn_owner.exists(txn)) begin
      fail($sformatf("answer for unknown txn %0d", txn));
      return;
    end
    id = txn_owner[txn];
    if (sn[id].responded) begin
      fail("second answer for a snoop");
      return;
    end
    if (sn[id].late && !sn[id].timed_out) begin
      // The slice answers after the timeout, so this must be the poisoned answer.
      int age;
      age = cyc - sn[id].acc_cyc;
      if (!with_data || !poison_all || free_line || state != GS_I) fail("timeout answer form");
      if (age < 16 * int'(cfg.snp_timeout) - 16 || age > 16 * int'(cfg.snp_timeout) + 16)
        fail($sformatf("timeout answer %0d cycles after acceptance", age));
      sn[id].timed_out = 1;
      exp_timeouts++;
      if (sn[id].msg_seen) exp_fwd_count++;
      else exp_dir_count++;
      sn[id].responded = 1;
      sn[id].resp_cyc  = cyc;
      answered_count++;
      return;
    end
    case (sn[id].scen)
      SC_MISS: begin
        if (with_data || !from_dir || state != GS_I) fail("miss answer form");
        exp_dir_count++;
      end
      SC_TAKE: begin
        if (!with_data || poison_all || !free_line || state != GS_I || line != sn[id].take_line)
          fail("take-data answer form");
        claim_line_held.delete(int'(line));
        exp_dir_count++;
      end
      default: begin
        if (!sn[id].outcome_done || sn[id].outcome_cyc >= cyc)
          fail("answer before the outcome was applied");
        if (state != expected_kept(id)) fail("answer state");
        if (sn[id].dirty) begin
          if (!with_data || poison_all || !free_line || line != sn[id].data_line)
            fail("dirty forward answer form");
          if (int'(line) < SNOOP_LINES) begin
            snoop_line_held[int'(line)] = 0;
            snoop_lines_out--;
          end
          line_user.delete(int'(line));
        end else begin
          if (with_data || from_dir) fail("clean forward answer form");
        end
        exp_fwd_count++;
      end
    endcase
    sn[id].responded = 1;
    sn[id].resp_cyc  = cyc;
    answered_count++;
  endfunction

  // PHASES
  task automatic run_phase(string name, int count, int drain_limit);
    int start;
    int target;
    target = answered_count + count;
    start = cyc;
    gen_budget = count;
    while ((answered_count < target || ans_q.size() > 0) && cyc - start < drain_limit) begin
      @(posedge clk);
    end
    repeat (80) @(posedge clk);
    if (answered_count < target)
      fail($sformatf("%s: %0d snoops unanswered", name, target - answered_count));
    $display("%s: %0d snoops in %0d cycles, longest miss %0d cycles", name, count, cyc - start,
             max_miss_latency);
  endtask

  task automatic settle_lines();
    int late_unanswered;
    late_unanswered = 0;
    foreach (sn[k]) if (sn[k].msg_seen && !sn[k].answered) late_unanswered++;
    if (late_unanswered != 0) fail($sformatf("%0d messages never answered", late_unanswered));
    if (snoop_lines_out != 0) fail($sformatf("%0d snoop lines not returned", snoop_lines_out));
  endtask

  // Forwarded answers that become ready while misses arrive one per cycle. Every cycle of the
  // response register then carries a directory answer, so only the first forwarded answer to
  // starve may take one of them and the others wait for the end of the stream.
  task automatic run_forwards_in_miss_stream();
    int first_id;
    int stream_end;
    int escaped;
    first_id = next_id;
    set_mix(0, 0, 100, 0, 0);
    slice_lat_max = 4;
    gen_budget = 4;
    while (gen_budget > 0 || gen_q.size() > 0) @(posedge clk);
    set_mix(100, 0, 0, 0, 0);
    check_miss_bound = 1;
    max_miss_latency = 0;
    run_phase("forwards in a miss stream", 300, 4000);
    check_miss_bound = 0;
    stream_end = sn[first_id+4+299].acc_cyc;
    escaped = 0;
    for (int id = first_id; id < first_id + 4; id++) begin
      if (!sn[id].responded) fail($sformatf("forwarded snoop %0d never answered", id));
      else if (sn[id].resp_cyc < stream_end) escaped++;
    end
    if (escaped != 1)
      fail($sformatf("%0d forwarded answers went ahead of the miss stream, expected 1", escaped));
  endtask

  // The home gives no TXDAT credits while a forwarded snoop's dirty answer waits, first in the
  // engine's TXDAT register and then in the fabric port. A writeback check of the granule must
  // wait until the last beat is on the link, and may go on a few cycles later.
  function automatic void window_check(int id, string where);
    if (dir_cam_fwd != '1)
      fail($sformatf("fence window: check of granule %h passes while the answer of snoop %0d is %s",
                     sn[id].granule, id, where));
  endfunction

  task automatic run_fence_window();
    int id;
    int start;
    set_mix(0, 0, 0, 100, 0);
    dirty_pct = 100;
    txdat_ready_pct = 0;
    link_hold = 1;
    id = next_id;
    directed_granule = next_granule;
    directed_cam = 1;
    gen_budget = 1;
    start = cyc;
    while (!(sn.exists(id) && sn[id].outcome_done) && cyc - start < 2000) @(posedge clk);
    if (!sn.exists(id) || !sn[id].outcome_done) fail("fence window: outcome never applied");
    repeat (40) begin
      @(posedge clk);
      window_check(id, "in the TXDAT register");
    end
    txdat_ready_pct = 100;
    start = cyc;
    while (!sn[id].responded && cyc - start < 200) @(posedge clk);
    if (!sn[id].responded) fail("fence window: answer never left the engine");
    repeat (40) begin
      @(posedge clk);
      window_check(id, "in the fabric port");
    end
    link_hold = 0;
    while (!sn[id].dat_left && cyc - start < 400) @(posedge clk);
    start = cyc;
    while (dir_cam_fwd != '0 && cyc - start < 4) @(posedge clk);
    if (dir_cam_fwd != '0) fail("fence window: check still waits after the data left");
    directed_cam = 0;
    dirty_pct = 60;
    $display("fence window: check held until snoop %0d's data left", id);
  endtask

  // The directory takes no outcome for a while after the slice has answered. The recall
  // engine's lookup must keep hitting until the outcome is applied, or a recall message could
  // reach a slice that has just given the granule up.
  task automatic run_answer_window(int scen_pct_s);
    int id;
    int start;
    int hits;
    set_mix(0, 0, scen_pct_s, 100 - scen_pct_s, 0);
    update_ready_pct = 0;
    id = next_id;
    directed_granule = next_granule;
    directed_cam = 1;
    gen_budget = 1;
    start = cyc;
    while (!(sn.exists(id) && sn[id].answered) && cyc - start < 2000) @(posedge clk);
    if (!sn.exists(id) || !sn[id].answered) fail("answer window: the slice never answered");
    hits = 0;
    repeat (40) begin
      @(posedge clk);
      if (sn[id].outcome_done) fail("answer window: outcome applied while the directory held it");
      if (cam_hit) hits++;
      else fail($sformatf("answer window: recall lookup missed snoop %0d after its answer", id));
    end
    update_ready_pct = 100;
    start = cyc;
    while (!sn[id].outcome_done && cyc - start < 200) @(posedge clk);
    if (!sn[id].outcome_done) fail("answer window: outcome never applied");
    start = cyc;
    while (cam_hit && cyc - start < 4) @(posedge clk);
    if (cam_hit) fail("answer window: recall lookup still hits after the outcome");
    directed_cam = 0;
    while (!sn[id].responded && cyc - start < 400) @(posedge clk);
    $display("answer window: snoop %0d hit the recall lookup in %0d cycles between answer and outcome",
             id, hits);
  endtask

  function automatic void set_mix(int miss, int take, int fwd_s, int fwd_u, int fwd_ue);
    mix_pct[0] = miss;
    mix_pct[1] = take;
    mix_pct[2] = fwd_s;
    mix_pct[3] = fwd_u;
    mix_pct[4] = fwd_ue;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    errors = 0;
    next_id = 1;
    next_granule = granule_t'(64'h0000_1234_5000);
    cfg = '0;
    cfg.starve_limit = 8'd16;
    cfg.snp_timeout = 16'd0;
    lookup_ready_pct = 100;
    update_ready_pct = 100;
    txrsp_ready_pct = 100;
    txdat_ready_pct = 100;
    msg_ready_pct = 100;
    alloc_ready_pct = 100;
    slice_lat_max = 8;
    wait_pct = 0;
    hold_pct = 0;
    holds_given = 0;
    late_pct = 0;
    replay_pct = 0;
    replays_given = 0;
    dirty_pct = 60;
    link_pct = 100;
    link_hold = 0;
    directed_cam = 0;
    directed_granule = '0;
    txdat_sent = 1'b0;
    check_miss_exact = 0;
    check_miss_bound = 0;
    set_mix(100, 0, 0, 0, 0);
    gen_budget = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    msg_rsp_valid = 1'b0;
    res_valid = '0;
    fence_take_valid = '0;
    fence_take_stamp = '0;
    lookup_ready = '1;
    update_ready_knob = '1;
    msg_ready = 1'b1;
    txrsp_ready = 1'b1;
    txdat_ready = 1'b1;
    lb_alloc_ready = 1'b0;
    lb_alloc_line = '0;
    line_lookup_id = '0;
    cam_granule = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Misses one per cycle: each answered exactly in the cycle the budget gives
    check_miss_exact = 1;
    run_phase("miss stream", 300, 2000);
    check_miss_exact = 0;

    run_forwards_in_miss_stream();

    run_fence_window();

    run_answer_window(0);
    run_answer_window(100);

    // Every kind, waits on recalls, back-pressure everywhere
    set_mix(30, 10, 25, 25, 10);
    wait_pct = 20;
    lookup_ready_pct = 85;
    update_ready_pct = 60;
    txrsp_ready_pct = 70;
    txdat_ready_pct = 60;
    msg_ready_pct = 70;
    alloc_ready_pct = 50;
    slice_lat_max = 24;
    replay_pct = 20;
    link_pct = 40;
    run_phase("mixed with back-pressure", 1500, 40000);
    link_pct = 100;
    settle_lines();
    replay_pct = 0;
    if (replays_given < 50) fail($sformatf("only %0d outcomes replayed", replays_given));
    $display("outcomes replayed by the directory: %0d", replays_given);

    // Misses among forwards with the home keeping up: the bound still holds
    set_mix(70, 5, 10, 10, 5);
    wait_pct = 0;
    lookup_ready_pct = 100;
    update_ready_pct = 50;
    txrsp_ready_pct = 100;
    txdat_ready_pct = 100;
    msg_ready_pct = 100;
    alloc_ready_pct = 100;
    slice_lat_max = 12;
    check_miss_bound = 1;
    max_miss_latency = 0;
    run_phase("misses among forwards", 1500, 20000);
    check_miss_bound = 0;
    settle_lines();

    // Timeouts: some slices answer long after the timer, which must not change the home's answer
    cfg.snp_timeout = 16'd3;
    set_mix(20, 0, 40, 30, 10);
    late_pct = 30;
    update_ready_pct = 80;
    run_phase("timeouts with late answers", 300, 20000);
    repeat (16 * 3 + 200) @(posedge clk);
    settle_lines();
    if (exp_timeouts == 0) fail("no timeout was exercised");
    if (timeout_err_count != exp_timeouts)
      fail($sformatf("%0d timeout errors for %0d timeouts", timeout_err_count, exp_timeouts));

    // Forwards held on unaccepted responses for longer than the timeout in all, which the paused
    // timer must not count
    cfg.snp_timeout = 16'd6;
    late_pct = 0;
    hold_pct = 40;
    run_phase("held forwards", 200, 20000);
    repeat (200) @(posedge clk);
    settle_lines();
    hold_pct = 0;
    if (holds_given < 100) fail($sformatf("only %0d lookups held on a response", holds_given));
    if (timeout_err_count != exp_timeouts)
      fail($sformatf("%0d timeout errors for %0d timeouts", timeout_err_count, exp_timeouts));

    // Totals
    repeat (20) @(posedge clk);
    if (link_q.size() != 0) fail($sformatf("%0d SnpRespData never reached the link", link_q.size()));
    if (evt_dir_count != exp_dir_count || evt_fwd_count != exp_fwd_count)
      fail($sformatf(
           "events dir %0d fwd %0d, expected %0d and %0d",
           evt_dir_count,
           evt_fwd_count,
           exp_dir_count,
           exp_fwd_count
           ));
    if (claim_line_held.size() != 0) fail("claim lines not taken by an answer");
    foreach (sn[k]) if (!sn[k].responded) fail($sformatf("snoop %0d never answered", k));
    foreach (sn[k]) begin
      if (sn[k].stamped && !sn[k].stamp_seen) fail($sformatf("stamp of snoop %0d lost", k));
    end
    if (stamps_given == 0 || stamps_on_txdat == 0) fail("no fence stamp was exercised");
    $display("fence stamps: %0d handed over, %0d beside their answers, %0d after a timeout",
             stamps_given, stamps_on_txdat, stamps_orphan);

    if (errors != 0) begin
      $display("FAIL: %0d errors (seed %0d)", errors, seed);
      $fatal(1);
    end
    $display("PASS: %0d snoops, %0d timeouts (seed %0d)", answered_count, exp_timeouts, seed);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cyc >= WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

endmodule
