// Request tracker testbench with a reference model and models of the neighbouring units
module tb_req_tracker;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int MAX_TXN = 1024;
  localparam int DIR_LATENCY = 3;  // P0 acceptance to the P3 result
  localparam int REPORT_SLACK = 96;  // error reports queue one per cycle behind each other
  localparam int WATCHDOG = 3000;
  localparam int LINE_FREE = -1;
  localparam int LINE_SNOOP = -2;
  localparam int LINE_OFFERED = -3;
  localparam int LINE_CLAIM = -4;
  localparam int LINE_SLICE = -5;
  localparam int LINE_OWED = -6;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  cfg_t                              cfg;
  logic                              adm_valid;
  logic                              adm_ready_read;
  logic                              adm_ready_wb;
  trk_adm_t                          adm;
  logic                              rsp_valid;
  logic                              rsp_ready;
  trk_rsp_t                          rsp;
  granule_t                          rsp_granule;
  logic                              rsp_done_valid;
  trk_id_t                           rsp_done_entry;
  logic                              lb_alloc_ready;
  line_id_t                          lb_alloc_line;
  logic                              lb_alloc;
  logic                              lb_free_valid;
  line_id_t                          lb_free_line;
  logic                              txreq_valid;
  logic                              txreq_ready;
  trk_txreq_t                        txreq;
  logic                              reissue_valid;
  trk_id_t                           reissue_entry;
  logic                              ack_valid;
  logic                              ack_ready;
  fab_txn_t                          ack_dbid;
  trk_id_t                           ack_entry;
  logic                              acked_valid;
  trk_id_t                           acked_entry;
  logic                              wdata_valid;
  logic                              wdata_ready;
  fab_wdata_t                        wdata;
  logic                              rxrsp_valid;
  trk_rxrsp_t                        rxrsp;
  logic                              rxdat_valid;
  trk_rxdat_t                        rxdat;
  trk_id_t                           lookup_entry;
  line_id_t                          lookup_line;
  granule_t                          lookup_granule;
  logic                              lookup_ok;
  logic         [             D-1:0] check_valid;
  logic         [             D-1:0] check_ready;
  logic         [             D-1:0] check_allow;
  dir_op_t      [             D-1:0] check_op;
  logic         [             D-1:0] update_valid;
  logic         [             D-1:0] update_ready;
  logic         [             D-1:0] update_allow;
  dir_op_t      [             D-1:0] update_op;
  logic         [             D-1:0] res_valid;
  dir_res_t     [             D-1:0] res;
  logic         [             D-1:0] snp_res_valid;  // no snoop lookups in this bench
  logic         [             D-1:0] cmd_valid;
  trk_cmd_t     [             D-1:0] cmd;
  granule_t     [             D-1:0] cam_granule;
  trk_cam_t     [             D-1:0] cam;
  granule_t                          rcl_cam_granule;
  trk_cam_t                          rcl_cam;
  logic                              rcl_lost_valid;
  trk_id_t                           rcl_lost_entry;
  logic                              rcl_wb_valid;
  logic                              rcl_wb_ready;
  rcl_wb_t                           rcl_wb;
  err_event_t                        err;
  logic                              evt_read;
  logic                              evt_writeback;
  atm_line_t                         atm_far_lookup_line;
  logic                              atm_far_comp_valid;
  atm_far_comp_t                     atm_far_comp;
  logic                              atm_tmo_valid;
  atm_line_t                         atm_tmo_line;
  logic                              evt_atomic_far;
  logic         [NUM_DIR_SLICES-1:0] fence_take_valid;
  fence_stamp_t [NUM_DIR_SLICES-1:0] fence_take_stamp;
  logic                              fence_perf_valid;
  fence_stamp_t                      fence_perf;
  fence_stamp_t                      adm_stamp;

  assign snp_res_valid = '0;

  // A directory slice takes one operation a cycle, completion updates first.
  assign update_ready = update_allow;
  assign check_ready  = check_allow & ~(update_valid & update_allow);

  rpf_req_tracker u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_adm_valid       (adm_valid),
      .o_adm_ready_read  (adm_ready_read),
      .o_adm_ready_wb    (adm_ready_wb),
      .i_adm             (adm),
      .i_adm_stamp       (adm_stamp),
      .i_adm_far         (1'b0),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .o_rsp             (rsp),
      .o_rsp_granule     (rsp_granule),
      .i_rsp_done_valid  (rsp_done_valid),
      .i_rsp_done_entry  (rsp_done_entry),
      .i_rsp_cleared     (rsp_cleared),
      .i_lb_alloc_ready  (lb_alloc_ready),
      .i_lb_alloc_line   (lb_alloc_line),
      .o_lb_alloc        (lb_alloc),
      .o_lb_free_valid   (lb_free_valid),
      .o_lb_free_line    (lb_free_line),
      .o_txreq_valid     (txreq_valid),
      .i_txreq_ready     (txreq_ready),
      .o_txreq           (txreq),
      .i_reissue_valid   (reissue_valid),
      .i_reissue_entry   (reissue_entry),
      .o_ack_valid       (ack_valid),
      .i_ack_ready       (ack_ready),
      .o_ack_dbid        (ack_dbid),
      .o_ack_entry       (ack_entry),
      .i_acked_valid     (acked_valid),
      .i_acked_entry     (acked_entry),
      .o_wdata_valid     (wdata_valid),
      .i_wdata_ready     (wdata_ready),
      .o_wdata           (wdata),
      .i_rxrsp_valid     (rxrsp_valid),
      .i_rxrsp           (rxrsp),
      .i_rxdat_valid     (rxdat_valid),
      .i_rxdat           (rxdat),
      .i_lookup_entry    (lookup_entry),
      .o_lookup_line     (lookup_line),
      .o_lookup_ok       (lookup_ok),
      .o_lookup_granule  (lookup_granule),
      // The fill model reports whole fills only, so the read timer runs to the fill report here.
      .i_first_beat_valid(1'b0),
      .i_first_beat_entry('0),
      .o_dir_check_valid (check_valid),
      .i_dir_check_ready (check_ready),
      .o_dir_check       (check_op),
      .o_dir_update_valid(update_valid),
      .i_dir_update_ready(update_ready),
      .o_dir_update      (update_op),
      .i_dir_res_valid   (res_valid),
      .i_dir_res         (res),
      .i_snp_res_valid   (snp_res_valid),
      .i_dir_cmd_valid   (cmd_valid),
      .i_dir_cmd         (cmd),
      .i_cam_granule     (cam_granule),
      .o_cam             (cam),
      .i_rcl_cam_valid   (1'b1),
      .i_rcl_cam_granule (rcl_cam_granule),
      .o_rcl_cam         (rcl_cam),
      .i_rcl_lost_valid  (rcl_lost_valid),
      .i_rcl_lost_entry  (rcl_lost_entry),
      .i_rcl_wb_valid    (rcl_wb_valid),
      .o_rcl_wb_ready    (rcl_wb_ready),
      .i_rcl_wb          (rcl_wb),
      .i_atm_exec_valid  (1'b0),
      .i_atm_exec_line   ('0),
      .o_atm_far_lookup_line(atm_far_lookup_line),
      .i_atm_far_lookup  ('0),
      .o_atm_far_comp_valid(atm_far_comp_valid),
      .o_atm_far_comp    (atm_far_comp),
      .o_atm_tmo_valid   (atm_tmo_valid),
      .o_atm_tmo_line    (atm_tmo_line),
      .o_evt_atomic_far  (evt_atomic_far),
      .o_err             (err),
      .o_evt_read        (evt_read),
      .o_evt_writeback   (evt_writeback),
      .o_fence_take_valid(fence_take_valid),
      .o_fence_take_stamp(fence_take_stamp),
      .o_fence_perf_valid(fence_perf_valid),
      .o_fence_perf      (fence_perf)
  );

  // RANDOM NUMBERS
  int unsigned prng_state;

  function automatic int unsigned rnd();
    prng_state = prng_state ^ (prng_state << 13);
    prng_state = prng_state ^ (prng_state >> 17);
    prng_state = prng_state ^ (prng_state << 5);
    return prng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    int unsigned span;
    if (high <= low) return low;
    span = high - low + 1;
    return low + int'(rnd() % span);
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // TEST KNOBS
  typedef struct {
    string name;
    int    cycles;            // cycles of new traffic before the drain
    int    granules;          // pool size, 0 for a fresh granule every time
    int    p_gen;             // slice requests offered per 100 cycles
    bit    stream;            // reads and Evicts on fresh granules
    int    home_min;
    int    home_max;
    int    p_late;            // transactions answered after their timeout
    int    timeout;           // CONFIG trk_timeout, 16-cycle units
    bit    evict_to_home;
    int    p_retry;
    int    hold_min;
    int    hold_max;
    int    p_wait;
    int    p_convert;
    int    p_wb_taken;
    int    p_superseded;      // snoops on a checked writeback that send the slice's own copy
    int    p_wait_wb;
    int    p_replay;
    int    p_claim_on_wait;
    int    p_claim;
    int    p_claim_checking;
    int    p_claim_wb_checking;  // claims ahead of a slice writeback being checked
    int    dir_delay;            // extra cycles of every directory result
    int    p_snoop;
    int    p_recall;
    int    p_unknown;
    int    p_rsp_ready;
    int    p_tx_ready;
    int    p_ack_ready;
    int    ack_delay_max;     // cycles from CompAck acceptance to its departure
    int    p_wdata_ready;
    int    p_dir_ready;
    int    p_lb_ready;
    int    done_max;          // cycles from response acceptance to rsp_done
    int    p_ru;              // ReadUnique share of reads
    int    p_grant_u;         // ReadShared answered U
    bit    measure;
    bit    reset_midway;
  } knobs_t;

  knobs_t k;

  function automatic knobs_t quiet_knobs(string name);
    knobs_t q;
    q.name = name;
    q.cycles = 3000;
    q.granules = 24;
    q.p_gen = 30;
    q.stream = 1'b0;
    q.home_min = 10;
    q.home_max = 40;
    q.p_late = 0;
    q.timeout = 0;
    q.evict_to_home = 1'b0;
    q.p_retry = 0;
    q.hold_min = 4;
    q.hold_max = 30;
    q.p_wait = 0;
    q.p_convert = 0;
    q.p_wb_taken = 0;
    q.p_superseded = 0;
    q.p_wait_wb = 0;
    q.p_replay = 0;
    q.p_claim_on_wait = 0;
    q.p_claim = 0;
    q.p_claim_checking = 0;
    q.p_claim_wb_checking = 0;
    q.dir_delay = 0;
    q.p_snoop = 0;
    q.p_recall = 0;
    q.p_unknown = 0;
    q.p_rsp_ready = 100;
    q.p_tx_ready = 100;
    q.p_ack_ready = 100;
    q.ack_delay_max = 2;
    q.p_wdata_ready = 100;
    q.p_dir_ready = 100;
    q.p_lb_ready = 100;
    q.done_max = 3;
    q.p_ru = 30;
    q.p_grant_u = 10;
    q.measure = 1'b0;
    q.reset_midway = 1'b0;
    return q;
  endfunction

  // REFERENCE MODEL
  typedef enum int {
    K_RS,
    K_RU,
    K_CU,
    K_WB,
    K_EV,
    K_CWB
  } kind_t;

  typedef enum int {
    M_CHAIN,     // waits to be checked at the head of its chain
    M_CHECKING,
    M_SEND,      // may go on TXREQ once at the head
    M_HOME,      // waits for the first answer of the home
    M_RETRY,
    M_WDATA,
    M_WCOMP,
    M_UPDATE,
    M_UPDATING,
    M_RESPOND,   // read or upgrade waits for the slice to accept its response
    M_ACK,
    M_ACK_OUT,   // CompAck taken by the fabric port, not yet on the pins
    M_FIN
  } mstate_t;

  typedef enum int {
    R_NONE,
    R_DUE,
    R_OUT,
    R_DONE
  } mrsp_t;

  typedef struct {
    kind_t    kind;
    int       port;
    int       stxn;
    granule_t g;
    int       line;
    longint   seq;
    int       entry;
    mstate_t  st;
    mrsp_t    rs;
    bit       lost;
    bit       lost_by_recall;
    int       lost_cycle;
    mstate_t  lost_state;
    bit       as_ru;
    bit       sent;
    bit       wb_taken;
    bit       wb_keep;         // the snoop sent the slice's copy, so the line is still the entry's
    bit       timed_out;
    bit       giveback;
    bit       gb_evict;
    bit       reissue_due;
    bit       bumped;
    bit       got_wait;
    bit       late;
    bit       txq_seen;
    int       txq_cycle;
    bit       check_seen;      // check sits in the output register
    bit       check_head;      // and was loaded at the head of the chain
    int       claim_cycle;     // last cycle a claimed writeback went ahead
    gstate_e  granted;
    int       dbid;
    int       waited;
    int       held;
    int       result_due;
    int       key;             // fence stamp, -1 when the entry holds none
  } mtxn_t;

  mtxn_t  txns                 [     MAX_TXN];
  bit     answered_now         [     MAX_TXN];
  bit     counting_pre         [     MAX_TXN];
  int     free_tids            [           $];
  int     live_tids            [           $];
  int     entry_tid            [NUM_TRACKERS];
  longint next_seq;
  int     removed_at           [   granule_t];
  bit     claim_pending        [   granule_t];
  int     snoop_busy           [   granule_t];

  int     cycle;
  int     errors;
  int     last_progress;

  // COVERAGE OF THE DIRECTED CASES
  int     cov_cu_lost_unsent;
  int     cov_cu_lost_retry;
  int     cov_cu_failed;
  int     cov_cu_convert;
  int     cov_cu_comp;
  int     cov_wb_taken_check;
  int     cov_wb_data_invalid;
  int     cov_wb_superseded;
  int     cov_ack_delayed;
  int     cov_late_writeback;
  int     cov_late_evict;
  int     cov_late_failed;
  int     cov_late_dbid;
  int     cov_timeout;
  int     cov_retry_long;
  int     cov_retry;
  int     cov_claim_wait;
  int     cov_claim_bumped;
  int     cov_wb_unacked_seen;
  int     cov_wb_wait_claim;
  int     cov_claim_same_cycle;
  int     cov_claim;
  int     cov_unknown;
  int     cov_replay;
  int     cov_evict_home;
  int     cov_reads;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, k.name, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit read_kind(kind_t kind);
    return (kind == K_RS) || (kind == K_RU) || (kind == K_CU);
  endfunction

  function automatic bit write_op(int tid);
    if (txns[tid].giveback) return !txns[tid].gb_evict;
    return (txns[tid].kind == K_WB) || (txns[tid].kind == K_CWB);
  endfunction

  function automatic bit evict_op(int tid);
    if (txns[tid].giveback) return txns[tid].gb_evict;
    return txns[tid].kind == K_EV;
  endfunction

  function automatic bit upgrade_sent(int tid);
    return !txns[tid].giveback && (txns[tid].kind == K_CU) && !txns[tid].as_ru;
  endfunction

  function automatic int head_of(granule_t g);
    int best;
    best = -1;
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].g == g) && ((best < 0) || (txns[tid].seq < txns[best].seq))) best = tid;
    end
    return best;
  endfunction

  // The unbound request right behind a claimed writeback that has not shown its entry yet
  function automatic int second_of(granule_t g);
    int best;
    best = -1;
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].g == g) && (txns[tid].kind != K_CWB)
          && ((best < 0) || (txns[tid].seq < txns[best].seq))) begin
        best = tid;
      end
    end
    return best;
  endfunction

  function automatic bit claim_live(granule_t g);
    foreach (live_tids[index]) begin
      if ((txns[live_tids[index]].g == g) && (txns[live_tids[index]].kind == K_CWB)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // claimed writeback past DBIDResp whose Comp has not arrived
  function automatic bit claim_unacked(granule_t g);
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].g == g) && (txns[tid].kind == K_CWB) && !txns[tid].wb_taken
          && !txns[tid].timed_out && (txns[tid].st inside {M_WDATA, M_WCOMP})) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int new_txn(kind_t kind, granule_t g);
    int tid;
    mtxn_t blank;
    tid = free_tids.pop_front();
    txns[tid] = blank;
    txns[tid].kind = kind;
    txns[tid].g = g;
    txns[tid].entry = -1;
    txns[tid].line = -1;
    txns[tid].st = M_CHAIN;
    txns[tid].rs = R_NONE;
    txns[tid].granted = GS_I;
    txns[tid].claim_cycle = -10;
    txns[tid].key = -1;
    live_tids.push_back(tid);
    return tid;
  endfunction

  task automatic bind_entry(int tid, int entry);
    if (entry_tid[entry] >= 0) begin
      fail($sformatf("entry %0d reused while its transaction is live", entry));
    end
    if (txns[tid].entry >= 0) begin
      fail($sformatf("transaction already on entry %0d, now %0d", txns[tid].entry, entry));
    end
    entry_tid[entry] = tid;
    txns[tid].entry  = entry;
  endtask

  function automatic int count_live(bit reads_only, bit skip_claimed);
    int count;
    count = 0;
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if (reads_only && !read_kind(txns[tid].kind)) continue;
      if (skip_claimed && (txns[tid].kind == K_CWB)) continue;
      count++;
    end
    return count;
  endfunction

  function automatic dir_req_e expected_req(int tid);
    case (txns[tid].kind)
      K_RS: return DREQ_READ_SHARED;
      K_RU: return DREQ_READ_UNIQUE;
      K_CU: return txns[tid].as_ru ? DREQ_READ_UNIQUE : DREQ_CLEAN_UNIQUE;
      K_EV: return DREQ_EVICT;
      default: return DREQ_WRITEBACK;
    endcase
  endfunction

  function automatic bit presented(int tid);
    return txreq_valid && (txns[tid].entry >= 0) && (int'(txreq.entry) == txns[tid].entry);
  endfunction

  // LINE BUFFER MODEL
  int line_owner[NUM_LINES];
  int line_pool[$];
  int offer_line;

  function automatic int take_line(int owner);
    int pick;
    int line;
    if (line_pool.size() == 0) return -1;
    pick = rand_range(0, line_pool.size() - 1);
    line = line_pool[pick];
    line_pool.delete(pick);
    line_owner[line] = owner;
    return line;
  endfunction

  task automatic release_line(int line, int owner, string who);
    if ((line < 0) || (line >= NUM_LINES)) begin
      fail($sformatf("%s frees line %0d out of range", who, line));
      return;
    end
    if (line_owner[line] != owner) begin
      fail($sformatf(
           "%s frees line %0d held by %0d, expected %0d", who, line, line_owner[line], owner));
      return;
    end
    line_owner[line] = LINE_FREE;
    line_pool.push_back(line);
  endtask

  // SLICE MODEL
  gstate_e  shadow        [ granule_t];
  bit       outstanding   [ granule_t];
  int       slice_txn     [NUM_SLICES];
  granule_t pool          [         $];
  longint   fresh_granule;

  typedef struct {
    sreq_op_e op;
    int       port;
    int       stxn;
    granule_t g;
    int       line;
    int       seen;  // responses of the port handed off before the request
  } slice_req_t;

  slice_req_t adm_queue[$];
  bit         adm_drv;
  slice_req_t adm_cur;
  // The slice model accepts each response at its hand-off, and requests no granule again before
  // the done report, so every response handed off counts as accepted.
  int         handoffs     [NUM_SLICES];
  rsp_seq_t   [NUM_SLICES-1:0] rsp_cleared;

  // XBAR MODEL
  typedef struct {
    int due;
    int entry;
  } done_ev_t;

  done_ev_t done_queue[$];

  // Responses handed to the crossbar and not yet accepted by their slice, by response slot
  typedef struct {
    bit       busy;
    granule_t g;
    gstate_e  shadow;
  } slot_rec_t;

  slot_rec_t slots[rpf_trk_pkg::NUM_RSP_SLOTS];

  // FABRIC MODEL
  typedef enum int {
    F_DATA,
    F_CU,
    F_DBID,
    F_EVCOMP,
    F_WBCOMP,
    F_RETRY
  } fab_kind_t;

  typedef struct {
    int        due;
    int        tid;
    fab_kind_t what;
  } fab_ev_t;

  typedef struct {
    int due;
    int tid;
  } ack_ev_t;

  fab_ev_t fab_queue     [  $];
  ack_ev_t ack_queue     [  $];
  bit      drv_acked;
  int      drv_acked_tid;
  int      grant_queue   [  $];
  int      grant_due     [  $];
  bit      dbid_used     [256];
  int      last_rxdat;
  int      rxdat_count;

  function automatic int alloc_dbid();
    int dbid;
    for (int tries = 0; tries < 1024; tries++) begin
      dbid = rand_range(0, 255);
      if (!dbid_used[dbid]) begin
        dbid_used[dbid] = 1'b1;
        return dbid;
      end
    end
    return -1;
  endfunction

  // DIRECTORY MODEL
  typedef struct {
    int       due;
    int       tid;
    dir_opc_e opc;
    dir_res_e res;
    gstate_e  state;
    bit       inherit;  // a recall claim holds the data and takes the writeback's stamp
    int       line;
  } dir_ev_t;

  dir_ev_t dir_pipe    [D] [$];
  bit      snoop_intent[D];

  // RECALL MODEL
  typedef struct {
    granule_t g;
    int       line;
  } claim_t;

  claim_t claim_queue      [$];
  bit     rcl_drv;
  claim_t rcl_cur;
  bit     rcl_query_intent;
  int     unknown_expected [$];

  // Timeouts seen first on the slice response still owe their report, which may come after the
  // entry has left.
  typedef struct {
    int       entry;
    granule_t g;
  } report_t;

  report_t timeout_reports [$];

  // DRIVEN INPUTS OF THE CURRENT CYCLE
  bit      drv_rxrsp;
  int      drv_rxrsp_tid;
  bit      drv_rxrsp_bogus;
  bit      drv_rxdat;
  int      drv_rxdat_tid;
  bit      drv_rxdat_bogus;
  bit      drv_reissue;
  int      drv_reissue_tid;
  bit      drv_done;
  dir_ev_t drv_res         [D];
  bit      last_adm_read;
  bit      last_wb_sent;

  // CAM AND LOOKUP CHECKS
  task automatic check_cam(trk_cam_t got, granule_t g, string port);
    int members;
    bit wb_expected;
    int wb_tid;
    bit unsent_expected;
    bit home_expected;
    int upgrade_tid;
    bit rsp_expected;
    bit rsp_maybe;
    bit unacked_expected;
    bit unacked_maybe;
    members = 0;
    wb_expected = 1'b0;
    unacked_expected = 1'b0;
    unacked_maybe = 1'b0;
    wb_tid = -1;
    unsent_expected = 1'b0;
    home_expected = 1'b0;
    upgrade_tid = -1;
    rsp_expected = 1'b0;
    rsp_maybe = 1'b0;
    foreach (live_tids[index]) begin
      int tid;
      bit upgrade;
      tid = live_tids[index];
      if (txns[tid].g != g) continue;
      members++;
      if (write_op(
              tid
          ) && !txns[tid].wb_taken && (txns[tid].st inside {M_SEND, M_HOME, M_RETRY})) begin
        wb_expected = 1'b1;
        wb_tid = tid;
      end
      if ((txns[tid].kind == K_CWB) && !txns[tid].wb_taken && !txns[tid].timed_out
          && (txns[tid].st inside {M_WDATA, M_WCOMP})) begin
        unacked_expected = 1'b1;
        // A timeout the model has not learned yet hides the claim.
        if ((k.timeout != 0) && (txns[tid].waited >= 16 * k.timeout - 16)) unacked_maybe = 1'b1;
      end
      if ((txns[tid].kind == K_CU) && !txns[tid].giveback) begin
        upgrade = ((txns[tid].st == M_SEND) && presented(tid)) ? (txreq.op == FREQ_CLEAN_UNIQUE) :
            !txns[tid].as_ru;
        if (upgrade && !txns[tid].lost && (((txns[tid].st == M_SEND) && !presented(
                tid
            )) || (txns[tid].st == M_RETRY))) begin
          unsent_expected = 1'b1;
          upgrade_tid = tid;
        end
        if (upgrade && (((((txns[tid].st == M_SEND) && presented(
                tid
            )) || (txns[tid].st == M_HOME)) && !txns[tid].lost) ||
                (txns[tid].st inside {M_UPDATE, M_UPDATING}))) begin
          home_expected = 1'b1;
          upgrade_tid   = tid;
        end
      end
      if ((txns[tid].rs inside {R_DUE, R_OUT}) || (txns[tid].st inside {M_ACK, M_ACK_OUT})) begin
        rsp_expected = 1'b1;
      end
      if ((k.timeout != 0) && !txns[tid].timed_out
          && (txns[tid].waited >= 16 * k.timeout - 16)) begin
        rsp_maybe = 1'b1;
      end
    end
    foreach (slots[slot]) begin
      if (slots[slot].busy && (slots[slot].g == g)) rsp_expected = 1'b1;
    end
    if ((members > 0) && !got.any) fail($sformatf("%s lookup misses granule %h", port, g));
    if ((members == 0) && got.any && !(removed_at.exists(g) && (cycle - removed_at[g] <= 2))) begin
      fail($sformatf("%s lookup hits granule %h with no request", port, g));
    end
    if (got.wb_claimed != wb_expected) begin
      fail(
          $sformatf(
          "%s lookup wb_claimed %0d, expected %0d, granule %h", port, got.wb_claimed, wb_expected, g
          ));
    end else if (wb_expected) begin
      if (txns[wb_tid].entry < 0) bind_entry(wb_tid, int'(got.wb_entry));
      if (int'(got.wb_entry) != txns[wb_tid].entry) fail($sformatf("%s wb_entry wrong", port));
      if (int'(got.wb_line) != txns[wb_tid].line) fail($sformatf("%s wb_line wrong", port));
    end
    if ((got.wb_unacked != unacked_expected) && !(unacked_maybe && !got.wb_unacked)) begin
      fail($sformatf("%s lookup wb_unacked %0d, expected %0d, granule %h", port, got.wb_unacked,
                     unacked_expected, g));
    end else if (unacked_expected) begin
      cov_wb_unacked_seen++;
    end
    if ((got.upgrade_unsent != unsent_expected) || (got.upgrade_at_home != home_expected)) begin
      fail($sformatf(
           "%s lookup upgrade unsent %0d at home %0d, expected %0d %0d, granule %h",
           port,
           got.upgrade_unsent,
           got.upgrade_at_home,
           unsent_expected,
           home_expected,
           g
           ));
    end else if ((unsent_expected || home_expected)
                 && (int'(got.upgrade_entry) != txns[upgrade_tid].entry)) begin
      fail($sformatf("%s upgrade_entry wrong", port));
    end
    if ((got.rsp_unaccepted != rsp_expected) && !(rsp_maybe && got.rsp_unaccepted)) begin
      fail($sformatf(
           "%s lookup rsp_unaccepted %0d, expected %0d, granule %h",
           port,
           got.rsp_unaccepted,
           rsp_expected,
           g
           ));
    end
  endtask

  task automatic check_lookup();
    int tid;
    bit expected;
    tid = entry_tid[lookup_entry];
    expected = 1'b0;
    if ((tid >= 0) && !txns[tid].giveback && read_kind(txns[tid].kind)) begin
      if ((txns[tid].st == M_HOME) && ((txns[tid].kind != K_CU) || txns[tid].as_ru)) begin
        expected = 1'b1;
      end
      if ((txns[tid].st == M_SEND) && presented(
              tid
          ) && (txreq.op inside {FREQ_READ_SHARED, FREQ_READ_UNIQUE})) begin
        expected = 1'b1;
      end
    end
    if (lookup_ok != expected) begin
      fail($sformatf(
           "fill lookup of entry %0d gives ok %0d, expected %0d", lookup_entry, lookup_ok, expected
           ));
    end else if (expected && (int'(lookup_line) != txns[tid].line)) begin
      fail($sformatf("fill lookup of entry %0d gives line %0d", lookup_entry, lookup_line));
    end else if (expected && (lookup_granule != txns[tid].g)) begin
      fail($sformatf("fill lookup of entry %0d gives granule %h", lookup_entry, lookup_granule));
    end
  endtask

  // TIMEOUTS
  task automatic learn_timeout(int tid, bit by_report);
    int low;
    int high;
    low  = 16 * k.timeout - 16;
    high = 16 * k.timeout + 16 + REPORT_SLACK;
    if (k.timeout == 0) fail("timeout while disabled");
    if ((txns[tid].waited < low) || (txns[tid].waited > high)) begin
      fail($sformatf(
           "timeout of entry %0d after %0d cycles of waiting", txns[tid].entry, txns[tid].waited));
    end
    txns[tid].timed_out = 1'b1;
    fence_due(tid, 1'b1);
    if (!by_report) timeout_reports.push_back('{entry: txns[tid].entry, g: txns[tid].g});
    if (read_kind(txns[tid].kind) && !txns[tid].giveback && (txns[tid].rs == R_NONE)) begin
      txns[tid].rs = R_DUE;
    end
    cov_timeout++;
  endtask

  // FENCE STAMPS
  // Every writeback is admitted with a stamp that no other live one has, so each performed
  // report names exactly one write. A stamp is due when the model sees its write performed: the
  // Comp of the writeback that carries its data, a check that finds the data gone, or a timeout.
  // A stamp handed to a snoop must show on the take port of that slice in the next cycle, and one
  // whose check finds a recall claim follows the claim into its claimed writeback.
  localparam int STAMP_KEYS = NUM_STREAMS << FENCE_EPOCH_W;
  localparam int DUE_LIMIT = NUM_TRACKERS + 8;  // reports drain one a cycle
  localparam int EARLY_SLACK = 16 + REPORT_SLACK;  // a timeout is learned from its report

  typedef enum int {
    KEY_FREE,
    KEY_LIVE,
    KEY_DUE,
    KEY_EARLY
  } key_state_t;

  key_state_t key_state    [STAMP_KEYS];
  int         key_cycle    [STAMP_KEYS];
  int         next_key;
  int         adm_key;
  int         claim_key    [int];  // stamps waiting under the line of a claim not yet taken
  int         take_key     [D];    // stamp owed on the take port in this cycle
  int         take_tid     [D];
  int         cov_fence_perf;
  int         cov_fence_take;
  int         cov_fence_inherit;
  int         cov_fence_to_entry;  // stamps moved straight into a claimed writeback

  function automatic fence_stamp_t stamp_of_key(int key);
    return '{stream: STREAM_W'(key >> FENCE_EPOCH_W), epoch: FENCE_EPOCH_W'(key)};
  endfunction

  function automatic int key_of_stamp(fence_stamp_t stamp);
    return (int'(stamp.stream) << FENCE_EPOCH_W) | int'(stamp.epoch);
  endfunction

  function automatic int new_key();
    for (int step = 0; step < STAMP_KEYS; step++) begin
      int key;
      key = (next_key + step) % STAMP_KEYS;
      if (key_state[key] == KEY_FREE) begin
        next_key = key + 1;
        key_state[key] = KEY_LIVE;
        return key;
      end
    end
    return -1;
  endfunction

  task automatic fence_due(int tid, bit by_timeout);
    int key;
    key = txns[tid].key;
    if (key < 0) return;
    txns[tid].key = -1;
    if (key_state[key] == KEY_EARLY) begin
      if (!by_timeout || (cycle - key_cycle[key] > EARLY_SLACK)) begin
        fail($sformatf("stamp of entry %0d performed %0d cycles before its event", txns[tid].entry,
                       cycle - key_cycle[key]));
      end
      key_state[key] = KEY_FREE;
    end else begin
      key_state[key] = KEY_DUE;
      key_cycle[key] = cycle;
    end
  endtask

  function automatic int claim_line_of(granule_t g);
    foreach (claim_queue[index]) begin
      if (claim_queue[index].g == g) return claim_queue[index].line;
    end
    if (rcl_drv && (rcl_cur.g == g)) return rcl_cur.line;
    foreach (live_tids[index]) begin
      if ((txns[live_tids[index]].g == g) && (txns[live_tids[index]].kind == K_CWB)) begin
        return txns[live_tids[index]].line;
      end
    end
    return -1;
  endfunction

  task automatic fence_inherit(int tid, int line);
    int key;
    key = txns[tid].key;
    if (key < 0) return;
    cov_fence_inherit++;
    foreach (claim_queue[index]) begin
      if (claim_queue[index].line == line) begin
        txns[tid].key = -1;
        if (claim_key.exists(line)) fail("two stamps waiting under one claim");
        claim_key[line] = key;
        return;
      end
    end
    if (rcl_drv && (rcl_cur.line == line)) begin
      txns[tid].key = -1;
      if (claim_key.exists(line)) fail("two stamps waiting under one claim");
      claim_key[line] = key;
      return;
    end
    foreach (live_tids[index]) begin
      int other;
      other = live_tids[index];
      if ((txns[other].kind == K_CWB) && (txns[other].line == line) && (txns[other].st != M_FIN))
      begin
        txns[tid].key = -1;
        if (txns[other].key >= 0) fail("two stamps handed to one claimed writeback");
        txns[other].key = key;
        cov_fence_to_entry++;
        return;
      end
    end
    // The claimed writeback has completed, so its data is at the home already.
    fence_due(tid, 1'b0);
  endtask

  task automatic fence_check_outputs();
    for (int slice = 0; slice < D; slice++) begin
      if (take_key[slice] >= 0) begin
        int tid;
        tid = take_tid[slice];
        if (fence_take_valid[slice] && (key_of_stamp(fence_take_stamp[slice]) == take_key[slice]))
        begin
          key_state[take_key[slice]] = KEY_FREE;
          cov_fence_take++;
        end else if ((k.timeout != 0) && (txns[tid].waited >= 16 * k.timeout - 16)) begin
          // The entry may have timed out before the snoop, which performs the stamp instead.
          txns[tid].key = take_key[slice];
          fence_due(tid, 1'b1);
        end else begin
          fail($sformatf("stamp of entry %0d not handed to the snoop on slice %0d",
                         txns[tid].entry, slice));
          key_state[take_key[slice]] = KEY_FREE;
        end
      end else if (fence_take_valid[slice]) begin
        fail($sformatf("stamp handed to a snoop on slice %0d without a take", slice));
      end
      take_key[slice] = -1;
    end
    if (fence_perf_valid) begin
      int key;
      key = key_of_stamp(fence_perf);
      case (key_state[key])
        KEY_DUE: begin
          key_state[key] = KEY_FREE;
          cov_fence_perf++;
        end
        KEY_LIVE: begin
          key_state[key] = KEY_EARLY;
          key_cycle[key] = cycle;
        end
        default: fail($sformatf("stamp %0d performed twice or never given", key));
      endcase
    end
    for (int key = 0; key < STAMP_KEYS; key++) begin
      if ((key_state[key] == KEY_DUE) && (cycle - key_cycle[key] > DUE_LIMIT)) begin
        fail($sformatf("stamp %0d never reported performed", key));
        key_state[key] = KEY_FREE;
      end
      if ((key_state[key] == KEY_EARLY) && (cycle - key_cycle[key] > EARLY_SLACK)) begin
        fail($sformatf("stamp %0d performed before its write", key));
        key_state[key] = KEY_FREE;
      end
    end
  endtask

  task automatic fence_reset();
    for (int key = 0; key < STAMP_KEYS; key++) key_state[key] = KEY_FREE;
    next_key = 0;
    adm_key = -1;
    claim_key.delete();
    for (int slice = 0; slice < D; slice++) take_key[slice] = -1;
  endtask

  task automatic fence_check_drained();
    for (int key = 0; key < STAMP_KEYS; key++) begin
      if (key_state[key] != KEY_FREE) fail($sformatf("stamp %0d left %s", key, key_state[key].name()));
    end
    if (claim_key.size() != 0) fail("stamps left under claims");
  endtask

  // DUT OUTPUT HANDSHAKES
  task automatic on_check(int slice, dir_op_t op);
    int entry;
    int tid;
    dir_ev_t event_rec;
    entry = int'(op.tag[TRK_ID_W-1:0]);
    if ((op.opc != DOP_CHECK) || (op.tag[7:TRK_ID_W] != '0)) fail("malformed check");
    if (dslice_of_granule(op.granule) != dslice_id_t'(slice)) fail("check on the wrong slice");
    tid = entry_tid[entry];
    if (tid < 0) begin
      tid = head_of(op.granule);
      if ((tid >= 0) && (txns[tid].kind == K_CWB)) tid = second_of(op.granule);
      if ((tid < 0) || (txns[tid].entry >= 0) || (txns[tid].kind == K_CWB)) begin
        fail($sformatf(
             "check from entry %0d for granule %h has no waiting request", entry, op.granule));
        return;
      end
      bind_entry(tid, entry);
    end
    if (txns[tid].g != op.granule) fail("check granule differs from its request");
    if (!txns[tid].check_seen || !txns[tid].check_head) begin
      fail($sformatf("entry %0d checked behind another", entry));
    end
    txns[tid].check_seen = 1'b0;
    if (txns[tid].st != M_CHAIN)
      fail($sformatf("entry %0d checked in state %s", entry, txns[tid].st.name()));
    if (op.req != expected_req(tid))
      fail($sformatf("check of entry %0d has kind %s", entry, op.req.name()));
    txns[tid].st = M_CHECKING;

    event_rec.due = cycle + DIR_LATENCY + k.dir_delay;
    event_rec.tid = tid;
    event_rec.opc = DOP_CHECK;
    event_rec.state = GS_I;
    event_rec.inherit = 1'b0;
    event_rec.line = 0;
    case (txns[tid].kind)
      K_RS, K_RU: begin
        event_rec.res = (claim_pending.exists(op.granule) || chance(k.p_wait)) ? DRES_WAIT :
            DRES_DONE;
      end
      K_CU: begin
        event_rec.res = (claim_pending.exists(op.granule) || chance(k.p_convert)) ? DRES_CONVERT :
            DRES_DONE;
      end
      K_WB: begin
        // The data of a granule under a claim is gone from the slice.
        if (claim_pending.exists(
                op.granule
            ) || claim_live(
                op.granule
            ) || chance(
                k.p_wb_taken
            )) begin
          event_rec.res = DRES_WB_TAKEN;
          event_rec.line = claim_line_of(op.granule);
          event_rec.inherit = event_rec.line >= 0;
        end else if (chance(k.p_wait_wb)) event_rec.res = DRES_WAIT;
        else event_rec.res = DRES_DONE;
      end
      default: begin
        event_rec.res = (claim_pending.exists(op.granule) || chance(k.p_wait_wb)) ? DRES_WAIT :
            DRES_EVICT_DONE;
        event_rec.state = chance(20) ? GS_I : (chance(50) ? GS_S : GS_U);
      end
    endcase
    txns[tid].result_due = event_rec.due;
    dir_pipe[slice].push_back(event_rec);
  endtask

  task automatic on_update(int slice, dir_op_t op);
    int entry;
    int tid;
    dir_ev_t event_rec;
    entry = int'(op.tag[TRK_ID_W-1:0]);
    tid   = entry_tid[entry];
    if ((tid < 0) || (op.opc != DOP_COMPLETE)) begin
      fail($sformatf("completion update from unknown entry %0d", entry));
      return;
    end
    if (dslice_of_granule(op.granule) != dslice_id_t'(slice)) fail("update on the wrong slice");
    if (txns[tid].st != M_UPDATE)
      fail($sformatf("entry %0d updates in state %s", entry, txns[tid].st.name()));
    if ((op.granule != txns[tid].g) || (op.state != txns[tid].granted) || (op.req != expected_req(
            tid
        ))) begin
      fail($sformatf("update of entry %0d: state %s kind %s", entry, op.state.name(), op.req.name()
           ));
    end
    txns[tid].st = M_UPDATING;
    event_rec.due = cycle + DIR_LATENCY + k.dir_delay;
    event_rec.tid = tid;
    event_rec.opc = DOP_COMPLETE;
    event_rec.res = chance(k.p_replay) ? DRES_REPLAY : DRES_DONE;
    event_rec.state = GS_I;
    dir_pipe[slice].push_back(event_rec);
  endtask

  task automatic schedule_home(int tid, fab_kind_t what, int latency);
    fab_ev_t event_rec;
    event_rec.due  = cycle + latency;
    event_rec.tid  = tid;
    event_rec.what = what;
    fab_queue.push_back(event_rec);
  endtask

  function automatic int home_latency(int tid);
    if (txns[tid].late) return 16 * k.timeout + rand_range(40, 200);
    return rand_range(k.home_min, k.home_max);
  endfunction

  task automatic on_txreq(trk_txreq_t flit);
    int entry;
    int tid;
    granule_t g;
    freq_op_e expected;
    entry = int'(flit.entry);
    g = flit.addr[ADDR_W-1:GRANULE_OFFSET];
    tid = entry_tid[entry];
    if (tid < 0) begin
      tid = head_of(g);
      if ((tid < 0) || (txns[tid].kind != K_CWB) || (txns[tid].entry >= 0)) begin
        fail($sformatf("TXREQ from unknown entry %0d", entry));
        return;
      end
      bind_entry(tid, entry);
    end
    if (txns[tid].st != M_SEND)
      fail($sformatf("entry %0d sent in state %s", entry, txns[tid].st.name()));
    if (head_of(g) != tid) fail($sformatf("entry %0d sent behind another", entry));
    if ((txns[tid].g != g) || (flit.addr[GRANULE_OFFSET-1:0] != '0)) fail("TXREQ address");
    if (flit.reissue != txns[tid].reissue_due) begin
      fail($sformatf("entry %0d sent with reissue %0d", entry, flit.reissue));
    end
    if (txns[tid].giveback) begin
      expected = txns[tid].gb_evict ? FREQ_EVICT : FREQ_WRITEBACK;
    end else begin
      case (txns[tid].kind)
        K_RS: expected = FREQ_READ_SHARED;
        K_RU: expected = FREQ_READ_UNIQUE;
        K_CU: begin
          // A loss seen before the flit was loaded makes it a ReadUnique.
          if (!txns[tid].txq_seen) fail("TXREQ without a valid cycle seen");
          if (txns[tid].as_ru
              || (txns[tid].lost && (txns[tid].lost_cycle < txns[tid].txq_cycle))) begin
            expected = FREQ_READ_UNIQUE;
          end else begin
            expected = FREQ_CLEAN_UNIQUE;
          end
        end
        K_EV: expected = FREQ_EVICT;
        default: expected = FREQ_WRITEBACK;
      endcase
    end
    if (flit.op != expected) begin
      fail($sformatf("entry %0d sent %s, expected %s", entry, flit.op.name(), expected.name()));
    end
    if ((txns[tid].kind == K_CU) && !txns[tid].giveback && (flit.op == FREQ_READ_UNIQUE)) begin
      if (!txns[tid].as_ru && txns[tid].lost) begin
        if (txns[tid].lost_state == M_RETRY) cov_cu_lost_retry++;
        else if (txns[tid].lost_state inside {M_SEND, M_CHAIN}) cov_cu_lost_unsent++;
      end
      txns[tid].as_ru = 1'b1;
    end
    txns[tid].st = M_HOME;
    txns[tid].sent = 1'b1;
    txns[tid].txq_seen = 1'b0;
    txns[tid].late = (k.timeout != 0) && !txns[tid].timed_out && chance(k.p_late);
    if (txns[tid].kind inside {K_RS, K_RU}) cov_reads++;
    if (!flit.reissue && chance(k.p_retry)) begin
      schedule_home(tid, F_RETRY, rand_range(2, 8));
    end else begin
      case (flit.op)
        FREQ_READ_SHARED, FREQ_READ_UNIQUE: schedule_home(tid, F_DATA, home_latency(tid));
        FREQ_CLEAN_UNIQUE: schedule_home(tid, F_CU, home_latency(tid));
        FREQ_WRITEBACK: schedule_home(tid, F_DBID, home_latency(tid));
        default: begin
          schedule_home(tid, F_EVCOMP, home_latency(tid));
          if (!txns[tid].giveback) cov_evict_home++;
        end
      endcase
    end
  endtask

  task automatic on_rsp(trk_rsp_t flit);
    int tid;
    int slot;
    srsp_op_e op;
    gstate_e state;
    bit has_data;
    bit poison_all;
    bit free_line;
    // The response names its slot, so its request is found by port and slice transaction.
    tid = -1;
    foreach (live_tids[index]) begin
      int other;
      other = live_tids[index];
      if ((txns[other].rs inside {R_NONE, R_DUE}) && (txns[other].port == int'(flit.port))
          && (txns[other].stxn == int'(flit.txn)) && (txns[other].kind != K_CWB)) begin
        if (tid >= 0) fail($sformatf("two requests match the response in slot %0d", flit.entry));
        tid = other;
      end
    end
    if (tid < 0) begin
      fail($sformatf("slice response in slot %0d matches no request", flit.entry));
      return;
    end
    if (rsp_granule != txns[tid].g) begin
      fail($sformatf("slice response in slot %0d names granule %0h, its request %0h", flit.entry,
                     rsp_granule, txns[tid].g));
    end
    slot = int'(flit.entry);
    handoffs[flit.port]++;
    if ((slot >= rpf_trk_pkg::NUM_RSP_SLOTS) || slots[slot].busy) begin
      fail($sformatf("slice response names slot %0d, which is busy or out of range", flit.entry));
      return;
    end
    if (flit.poison_all && read_kind(txns[tid].kind) && !txns[tid].timed_out) learn_timeout(tid, 0);
    if (txns[tid].rs != R_DUE)
      fail($sformatf("entry %0d responds with no response due", flit.entry));
    has_data = 1'b0;
    poison_all = 1'b0;
    free_line = 1'b0;
    state = GS_I;
    case (txns[tid].kind)
      K_WB: op = SRSP_WB_COMP;
      K_EV: op = SRSP_COMP;
      default: begin
        if (txns[tid].timed_out) begin
          op = SRSP_DATA;
          poison_all = 1'b1;
        end else if (upgrade_sent(tid)) begin
          op = SRSP_COMP;
          state = GS_U;
        end else begin
          op = SRSP_DATA;
          state = txns[tid].granted;
          has_data = 1'b1;
          free_line = 1'b1;
        end
      end
    endcase
    if ((flit.op != op) || (flit.state != state) || (flit.has_data != has_data)
        || (flit.poison_all != poison_all) || (flit.free_line != free_line)
        || (int'(flit.port) != txns[tid].port) || (int'(flit.txn) != txns[tid].stxn)
        || (has_data && (int'(flit.line) != txns[tid].line))) begin
      fail($sformatf(
           "entry %0d response %s state %s data %0d poison %0d free %0d, expected %s %s",
           flit.entry,
           flit.op.name(),
           flit.state.name(),
           flit.has_data,
           flit.poison_all,
           flit.free_line,
           op.name(),
           state.name()
           ));
    end
    // The entry is done with its response at the hand-off, and the slot holds the granule.
    txns[tid].rs = R_DONE;
    if (txns[tid].st == M_RESPOND) txns[tid].st = M_ACK;
    slots[slot].busy = 1'b1;
    slots[slot].g = txns[tid].g;
    if (txns[tid].timed_out || (txns[tid].kind inside {K_WB, K_EV})) begin
      slots[slot].shadow = GS_I;
    end else if (upgrade_sent(tid)) begin
      slots[slot].shadow = GS_U;
    end else begin
      slots[slot].shadow = txns[tid].granted;
    end
    if (flit.free_line) release_line(int'(flit.line), tid, "slice response");
    done_queue.push_back('{due: cycle + rand_range(op == SRSP_DATA ? 2 : 1, k.done_max),
                         entry: int'(flit.entry)});
    if (op == SRSP_COMP && state == GS_U) cov_cu_comp++;
  endtask

  task automatic on_ack(fab_txn_t dbid, trk_id_t entry);
    int found;
    int due;
    found = -1;
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].st == M_ACK) && (txns[tid].dbid == int'(dbid))) begin
        if (found >= 0) fail("two entries wait to acknowledge one dbid");
        found = tid;
      end
    end
    if (found < 0) begin
      fail($sformatf("CompAck %0d with no grant owed", dbid));
      return;
    end
    if (!txns[found].timed_out && (txns[found].rs != R_DONE)) begin
      fail("CompAck before its response was handed to the crossbar");
    end
    if (int'(entry) != txns[found].entry) begin
      fail($sformatf("CompAck %0d names entry %0d, expected %0d", dbid, entry, txns[found].entry));
    end
    txns[found].st = M_ACK_OUT;

    // The fabric port sends its CompAcks in order, at most one a cycle, two or more cycles after
    // taking them.
    due = cycle + rand_range(2, k.ack_delay_max);
    if ((ack_queue.size() != 0) && (ack_queue[$].due >= due)) due = ack_queue[$].due + 1;
    if (due > cycle + 2) cov_ack_delayed++;
    ack_queue.push_back('{due: due, tid: found});
  endtask

  // The CompAck has left on TXRSP, which ends the transaction at the home.
  task automatic on_acked(int found);
    if (txns[found].st != M_ACK_OUT) begin
      fail($sformatf(
           "CompAck departure for entry %0d in state %s", txns[found].entry, txns[found].st.name()
           ));
      return;
    end
    dbid_used[txns[found].dbid] = 1'b0;
    if (txns[found].timed_out) begin
      txns[found].gb_evict = (txns[found].granted != GS_U) || upgrade_sent(found);
      txns[found].giveback = 1'b1;
      txns[found].wb_taken = 1'b0;
      txns[found].wb_keep = 1'b0;
      txns[found].reissue_due = 1'b0;
      txns[found].st = M_SEND;
      if (txns[found].gb_evict) cov_late_evict++;
      else cov_late_writeback++;
    end else begin
      txns[found].st = M_FIN;
    end
  endtask

  task automatic on_wdata(fab_wdata_t flit);
    int found;
    found = -1;
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].st == M_WDATA) && (txns[tid].dbid == int'(flit.dbid))) found = tid;
    end
    if (found < 0) begin
      fail($sformatf("write data for dbid %0d that no writeback holds", flit.dbid));
      return;
    end
    if ((int'(flit.line) != txns[found].line) || (flit.data_valid != !txns[found].wb_taken)
        || (flit.free_line != (!txns[found].wb_taken || txns[found].wb_keep))) begin
      fail($sformatf(
           "write data line %0d valid %0d free %0d", flit.line, flit.data_valid, flit.free_line));
    end
    if (!flit.data_valid && flit.free_line) cov_wb_superseded++;
    else if (!flit.data_valid) cov_wb_data_invalid++;
    if (flit.free_line) release_line(int'(flit.line), found, "write data");
    dbid_used[flit.dbid] = 1'b0;
    txns[found].st = M_WCOMP;
    schedule_home(found, F_WBCOMP, rand_range(2, 10));
  endtask

  // A line the tracker must return on its own free port, which may happen after the entry left
  task automatic owe_line_free(int tid);
    if (line_owner[txns[tid].line] != tid) fail("line owed by an entry that does not hold it");
    line_owner[txns[tid].line] = LINE_OWED;
  endtask

  task automatic on_line_free(int line);
    if (line_owner[line] != LINE_OWED) begin
      fail($sformatf("tracker frees line %0d that it does not owe", line));
      return;
    end
    release_line(line, LINE_OWED, "tracker");
  endtask

  task automatic on_err(err_event_t event_rec);
    int tid;
    if (event_rec.err == ERR_TRK_TIMEOUT) begin
      int where[$];
      if (event_rec.unit != UNIT_TRACKER) fail("timeout reported by another unit");
      where = timeout_reports.find_first_index(item) with (
          (item.entry == int'(event_rec.syndrome))
          && ({item.g, GRANULE_OFFSET'(0)} == event_rec.addr));
      if (where.size() != 0) begin
        timeout_reports.delete(where[0]);
        return;
      end
      tid = entry_tid[event_rec.syndrome[TRK_ID_W-1:0]];
      if ((tid < 0) || (event_rec.addr != {txns[tid].g, GRANULE_OFFSET'(0)})
          || txns[tid].timed_out) begin
        fail("timeout report for no timed-out entry");
        return;
      end
      learn_timeout(tid, 1'b1);
    end else if (event_rec.err == ERR_UNKNOWN_ID) begin
      int where[$];
      where = unknown_expected.find_first_index(item) with (item == int'(event_rec.syndrome));
      if ((where.size() == 0) || (event_rec.unit != UNIT_FABRIC)) begin
        fail($sformatf("unexpected unknown-id report, syndrome %h", event_rec.syndrome));
      end else begin
        unknown_expected.delete(where[0]);
        cov_unknown++;
      end
    end else begin
      fail($sformatf("error %s reported", event_rec.err.name()));
    end
  endtask

  // DRIVEN INPUTS
  task automatic on_claim_taken();
    int tid;
    int head;
    head = head_of(rcl_cur.g);
    tid = new_txn(K_CWB, rcl_cur.g);
    txns[tid].line = rcl_cur.line;
    txns[tid].st = M_SEND;
    if (claim_key.exists(rcl_cur.line)) begin
      txns[tid].key = claim_key[rcl_cur.line];
      claim_key.delete(rcl_cur.line);
    end
    line_owner[rcl_cur.line] = tid;
    if (head >= 0) begin
      txns[tid].seq = txns[head].seq - 1;
      txns[head].claim_cycle = cycle;
      if (txns[head].sent || !(txns[head].st inside {M_CHAIN, M_CHECKING, M_FIN})) begin
        fail("test bench put a claim ahead of a request past its check");
      end
      if ((txns[head].st == M_CHECKING)
          || ((txns[head].st == M_CHAIN) && txns[head].check_seen)) begin
        txns[head].bumped = 1'b1;
        cov_claim_bumped++;
      end
      if (txns[head].got_wait) cov_claim_wait++;
    end else begin
      txns[tid].seq = next_seq++;
    end
    claim_pending.delete(rcl_cur.g);
    cov_claim++;
  endtask

  task automatic on_admit();
    int tid;
    kind_t kind;
    case (adm_cur.op)
      SREQ_READ_SHARED: kind = K_RS;
      SREQ_READ_UNIQUE: kind = K_RU;
      SREQ_CLEAN_UNIQUE: kind = K_CU;
      SREQ_WRITEBACK: kind = K_WB;
      default: kind = K_EV;
    endcase
    tid = new_txn(kind, adm_cur.g);
    txns[tid].key = adm_key;
    adm_key = -1;
    txns[tid].port = adm_cur.port;
    txns[tid].stxn = adm_cur.stxn;
    txns[tid].seq = next_seq++;
    if (read_kind(kind)) begin
      if (!lb_alloc) fail("read admitted without taking its fill line");
      txns[tid].line = int'(lb_alloc_line);
      line_owner[lb_alloc_line] = tid;
      offer_line = -1;
      if (count_live(1'b1, 1'b0) > 60) fail("more than 60 read-class entries");
    end else begin
      if (lb_alloc) fail("fill line taken by a writeback or Evict");
      txns[tid].line = adm_cur.line;
      if (adm_cur.line >= 0) line_owner[adm_cur.line] = tid;
    end
    if (count_live(1'b0, 1'b1) > 63) fail("more than 63 entries outside the claimed reserve");
  endtask

  task automatic on_result(dir_ev_t event_rec);
    int tid;
    tid = event_rec.tid;
    if (event_rec.opc == DOP_CHECK) begin
      if (txns[tid].st != M_CHECKING) fail("check result for an entry not checking");
      if (read_kind(txns[tid].kind) && txns[tid].bumped) begin
        if ((event_rec.res == DRES_CONVERT) && !txns[tid].lost) begin
          txns[tid].lost = 1'b1;
          txns[tid].lost_cycle = cycle;
          txns[tid].lost_state = M_CHECKING;
        end
        txns[tid].st = M_CHAIN;
        return;
      end
      case (event_rec.res)
        DRES_DONE: begin
          txns[tid].st = M_SEND;
          if (txns[tid].kind == K_WB) txns[tid].rs = R_DUE;
        end
        DRES_CONVERT: begin
          if (!txns[tid].lost) begin
            txns[tid].lost_cycle = cycle;
            txns[tid].lost_state = M_CHECKING;
          end
          txns[tid].lost = 1'b1;
          txns[tid].st   = M_SEND;
          cov_cu_convert++;
        end
        DRES_WAIT: begin
          txns[tid].st = M_CHAIN;
          txns[tid].got_wait = 1'b1;
          if (read_kind(
                  txns[tid].kind
              ) && !claim_pending.exists(
                  txns[tid].g
              ) && chance(
                  k.p_claim_on_wait
              )) begin
            start_claim(txns[tid].g);
          end
        end
        DRES_WB_TAKEN: begin
          if (event_rec.inherit) fence_inherit(tid, event_rec.line);
          else fence_due(tid, 1'b0);
          txns[tid].rs = R_DUE;
          owe_line_free(tid);
          txns[tid].st = M_FIN;
          cov_wb_taken_check++;
        end
        default: begin
          txns[tid].rs = R_DUE;
          txns[tid].st = (k.evict_to_home && (event_rec.state != GS_I)) ? M_SEND : M_FIN;
        end
      endcase
    end else begin
      if (txns[tid].st != M_UPDATING) fail("update result for an entry not updating");
      if (event_rec.res == DRES_DONE) begin
        txns[tid].rs = R_DUE;
        txns[tid].st = M_RESPOND;
        if (upgrade_sent(tid)) owe_line_free(tid);
      end else begin
        txns[tid].st = M_UPDATE;
        cov_replay++;
      end
    end
  endtask

  task automatic start_claim(granule_t g);
    claim_t claim;
    int line;
    // A granule with an upgrade is held S by its slice, so no dirty data can be claimed.
    foreach (live_tids[index]) begin
      if ((txns[live_tids[index]].g == g) && (txns[live_tids[index]].kind == K_CU)) return;
    end
    line = take_line(LINE_CLAIM);
    if (line < 0) return;
    claim.g = g;
    claim.line = line;
    claim_queue.push_back(claim);
    claim_pending[g] = 1'b1;
  endtask

  task automatic on_lost(int entry, bit by_recall);
    int tid;
    tid = entry_tid[entry];
    if (tid < 0) begin
      fail("loss for an unknown entry");
      return;
    end
    if (!txns[tid].lost) begin
      txns[tid].lost_cycle = cycle;
      txns[tid].lost_state = txns[tid].st;
    end
    txns[tid].lost = 1'b1;
    txns[tid].lost_by_recall = txns[tid].lost_by_recall || by_recall;
  endtask

  task automatic on_home_rsp(int tid);
    case (rxrsp.op)
      FRXRSP_RETRY_ACK: begin
        txns[tid].st = M_RETRY;
        txns[tid].held = 0;
        txns[tid].reissue_due = 1'b0;
        grant_queue.push_back(tid);
        grant_due.push_back(cycle + rand_range(k.hold_min, k.hold_max));
        cov_retry++;
      end
      FRXRSP_DBID_RESP: begin
        txns[tid].dbid = int'(rxrsp.dbid);
        txns[tid].st   = M_WDATA;
        if (txns[tid].timed_out) cov_late_dbid++;
      end
      FRXRSP_COMP_FAILED: begin
        txns[tid].reissue_due = 1'b0;
        cov_cu_failed++;
        if (txns[tid].timed_out) begin
          owe_line_free(tid);
          txns[tid].st = M_FIN;
          cov_late_failed++;
        end else begin
          if (!txns[tid].lost) begin
            txns[tid].lost_cycle = cycle;
            txns[tid].lost_state = M_HOME;
          end
          txns[tid].lost = 1'b1;
          txns[tid].st   = M_SEND;
        end
      end
      default: begin
        txns[tid].reissue_due = 1'b0;
        if (txns[tid].st == M_WCOMP) begin
          fence_due(tid, 1'b0);
          txns[tid].st = M_FIN;
        end else if (evict_op(tid)) begin
          if (txns[tid].giveback) owe_line_free(tid);
          txns[tid].st = M_FIN;
        end else begin
          txns[tid].granted = GS_U;
          txns[tid].dbid = int'(rxrsp.dbid);
          txns[tid].st = txns[tid].timed_out ? M_ACK : M_UPDATE;
        end
      end
    endcase
  endtask

  task automatic on_rsp_done(int slot);
    if (!slots[slot].busy) begin
      fail($sformatf("rsp_done for slot %0d without a response out", slot));
      return;
    end
    slots[slot].busy = 1'b0;
    outstanding.delete(slots[slot].g);
    shadow[slots[slot].g] = slots[slot].shadow;
  endtask

  // REMOVAL OF FINISHED HEADS
  task automatic retire();
    bit changed;
    do begin
      changed = 1'b0;
      foreach (live_tids[index]) begin
        int tid;
        tid = live_tids[index];
        if ((txns[tid].st == M_FIN) && (txns[tid].rs inside {R_NONE, R_DONE}) && (head_of(
                txns[tid].g
            ) == tid)) begin
          if (txns[tid].entry >= 0) entry_tid[txns[tid].entry] = -1;
          else fail("transaction finished without ever naming its entry");
          removed_at[txns[tid].g] = cycle;
          live_tids.delete(index);
          free_tids.push_back(tid);
          changed = 1'b1;
          last_progress = cycle;
          break;
        end
      end
    end while (changed);
  endtask

  // STEP
  // Runs at each rising edge. Outputs and the inputs driven for the ending cycle are read first,
  // then the model moves, and the inputs of the next cycle are driven with nonblocking writes.
  task automatic step(bit generate_traffic);
    int tid;

    // A check is issued when it is loaded, which shows as valid in the next cycle.
    for (int slice = 0; slice < D; slice++) begin
      if (check_valid[slice]) begin
        tid = entry_tid[check_op[slice].tag[TRK_ID_W-1:0]];
        if (tid < 0) tid = second_of(check_op[slice].granule);
        if ((tid >= 0) && (txns[tid].st == M_CHAIN) && !txns[tid].check_seen) begin
          // A claim taken at the loading edge goes ahead of a check already issued.
          txns[tid].check_seen = 1'b1;
          txns[tid].check_head = (head_of(txns[tid].g) == tid) ||
              (txns[tid].claim_cycle == cycle - 1);
          txns[tid].bumped = txns[tid].claim_cycle == cycle - 1;
          if (txns[tid].bumped) cov_claim_bumped++;
        end
      end
    end

    foreach (live_tids[index]) begin
      tid = live_tids[index];
      answered_now[tid] = 1'b0;
      counting_pre[tid] = (k.timeout != 0) && !txns[tid].timed_out
          && (txns[tid].st inside {M_HOME, M_WDATA, M_WCOMP});
      if (txq_track(tid)) begin
        txns[tid].txq_seen  = 1'b1;
        txns[tid].txq_cycle = cycle;
      end
    end

    // combinational lookups
    for (int slice = 0; slice < D; slice++) begin
      check_cam(cam[slice], cam_granule[slice], $sformatf("slice %0d", slice));
    end
    check_cam(rcl_cam, rcl_cam_granule, "recall");
    check_lookup();
    fence_check_outputs();

    // events
    if (evt_read != last_adm_read) fail("read event pulse");
    if (evt_writeback != last_wb_sent) fail("writeback event pulse");
    if (atm_far_comp_valid || atm_tmo_valid || evt_atomic_far) fail("atomic output without atomics");
    last_adm_read = 1'b0;
    last_wb_sent  = 1'b0;

    // outputs
    for (int slice = 0; slice < D; slice++) begin
      if (check_valid[slice] && check_ready[slice]) begin
        on_check(slice, check_op[slice]);
        last_progress = cycle;
      end
      if (update_valid[slice] && update_ready[slice]) begin
        on_update(slice, update_op[slice]);
        last_progress = cycle;
      end
    end
    if (txreq_valid && txreq_ready) begin
      on_txreq(txreq);
      // PERF_WRITEBACK counts the first send of each WriteBackFull flit
      last_wb_sent = (txreq.op == FREQ_WRITEBACK) && !txreq.reissue;
      last_progress = cycle;
    end
    if (err.valid) on_err(err);
    if (rsp_valid && rsp_ready) begin
      on_rsp(rsp);
      last_progress = cycle;
    end
    if (ack_valid && ack_ready) begin
      on_ack(ack_dbid, ack_entry);
      last_progress = cycle;
    end
    if (wdata_valid && wdata_ready) begin
      on_wdata(wdata);
      last_progress = cycle;
    end
    if (lb_free_valid) on_line_free(int'(lb_free_line));

    // inputs of the ending cycle
    if (rcl_drv && rcl_wb_ready && adm_drv && (rcl_cur.g == adm_cur.g) && (sreq_is_read(
            adm_cur.op
        ) ? adm_ready_read : adm_ready_wb)) begin
      cov_claim_same_cycle++;
    end
    if (rcl_drv && rcl_wb_ready) begin
      on_claim_taken();
      rcl_drv = 1'b0;
      last_progress = cycle;
    end
    if (adm_drv && (sreq_is_read(adm_cur.op) ? adm_ready_read : adm_ready_wb)) begin
      on_admit();
      // PERF_READ counts ReadShared and ReadUnique only, not CleanUnique.
      last_adm_read = adm_cur.op inside {SREQ_READ_SHARED, SREQ_READ_UNIQUE};
      adm_drv = 1'b0;
      last_progress = cycle;
    end else if (lb_alloc) begin
      fail("fill line taken without an admission");
    end
    for (int slice = 0; slice < D; slice++) begin
      if (res_valid[slice]) on_result(drv_res[slice]);
      if (cmd_valid[slice]) begin
        if (cmd[slice].cmd == TCMD_MARK_LOST) begin
          on_lost(int'(cmd[slice].entry), 1'b0);
        end else if (cmd[slice].cmd != TCMD_WB_INHERITED) begin
          tid = entry_tid[cmd[slice].entry];
          if ((tid >= 0) && (txns[tid].key >= 0)) begin
            take_key[slice] = txns[tid].key;
            take_tid[slice] = tid;
            txns[tid].key = -1;
          end
          tid = entry_tid[cmd[slice].entry];
          if ((tid >= 0) && (cmd[slice].cmd == TCMD_WB_SUPERSEDED)) begin
            txns[tid].wb_taken = 1'b1;
            txns[tid].wb_keep  = 1'b1;
          end else if (tid >= 0) begin
            txns[tid].wb_taken = 1'b1;
            line_owner[txns[tid].line] = LINE_SNOOP;
            release_line(txns[tid].line, LINE_SNOOP, "snoop engine");
          end
        end
      end
    end
    if (rcl_lost_valid) on_lost(int'(rcl_lost_entry), 1'b1);
    if (drv_rxrsp && !drv_rxrsp_bogus) begin
      answered_now[drv_rxrsp_tid] = 1'b1;
      on_home_rsp(drv_rxrsp_tid);
    end
    if (drv_rxdat && !drv_rxdat_bogus) begin
      tid = drv_rxdat_tid;
      answered_now[tid] = 1'b1;
      txns[tid].granted = rxdat.state;
      txns[tid].dbid = int'(rxdat.dbid);
      txns[tid].st = txns[tid].timed_out ? M_ACK : M_UPDATE;
    end
    if (drv_reissue) begin
      txns[drv_reissue_tid].st = M_SEND;
      txns[drv_reissue_tid].reissue_due = 1'b1;
    end
    if (drv_done) on_rsp_done(int'(rsp_done_entry));
    if (drv_acked) begin
      on_acked(drv_acked_tid);
      last_progress = cycle;
    end

    // waiting time and timeouts
    foreach (live_tids[index]) begin
      tid = live_tids[index];
      if (counting_pre[tid] && !answered_now[tid]) txns[tid].waited++;
      if (txns[tid].st == M_RETRY) begin
        txns[tid].held++;
        if ((k.timeout != 0) && (txns[tid].held == 16 * k.timeout + 32)) cov_retry_long++;
      end
      if ((k.timeout != 0) && !txns[tid].timed_out
          && (txns[tid].waited > 16 * k.timeout + 16 + REPORT_SLACK)) begin
        fail($sformatf(
             "entry %0d waited %0d cycles without a timeout", txns[tid].entry, txns[tid].waited));
        txns[tid].timed_out = 1'b1;
      end
    end
    retire();

    if ((live_tids.size() != 0) && (cycle - last_progress > WATCHDOG)) begin
      dump_model();
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG);
    end

    drive_next(generate_traffic);
    cycle++;
  endtask

  function automatic bit txq_track(int tid);
    return presented(tid) && !txns[tid].txq_seen && (txns[tid].st == M_SEND);
  endfunction

  function automatic bit sreq_is_read(sreq_op_e op);
    return (op == SREQ_READ_SHARED) || (op == SREQ_READ_UNIQUE) || (op == SREQ_CLEAN_UNIQUE);
  endfunction

  task automatic dump_model();
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      $display("  txn %0d entry %0d kind %s granule %h state %s rsp %s waited %0d timed out %0d",
               tid, txns[tid].entry, txns[tid].kind.name(), txns[tid].g, txns[tid].st.name(),
               txns[tid].rs.name(), txns[tid].waited, txns[tid].timed_out);
    end
  endtask

  // NEXT-CYCLE STIMULUS
  function automatic bit deliverable(fab_ev_t event_rec, int next_cycle);
    int tid;
    tid = event_rec.tid;
    if (event_rec.due > next_cycle) return 1'b0;
    if (snoop_busy.exists(txns[tid].g) && (snoop_busy[txns[tid].g] >= next_cycle)) return 1'b0;
    // Nothing reaches an entry near its timeout until the model has seen whether it fired.
    if ((k.timeout != 0) && !txns[tid].timed_out && (txns[tid].waited >= 16 * k.timeout - 24)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drive_next(bit generate_traffic);
    int next_cycle;
    int pick;
    int tid;
    trk_rxrsp_t rsp_flit;
    trk_rxdat_t dat_flit;
    dir_res_t res_flit;
    logic [D-1:0] cmd_on;
    trk_cmd_t [D-1:0] cmds;
    granule_t [D-1:0] queries;
    granule_t rcl_query;
    bit lost_on;
    trk_id_t lost_entry;

    next_cycle = cycle + 1;

    // directory: commands decided from this cycle's lookups, then new lookups
    cmd_on = '0;
    cmds = '0;
    for (int slice = 0; slice < D; slice++) begin
      if (snoop_intent[slice]) begin
        if (cam[slice].wb_claimed) begin
          cmd_on[slice] = 1'b1;
          cmds[slice] = '{
              cmd: chance(k.p_superseded) ? TCMD_WB_SUPERSEDED : TCMD_WB_TAKEN,
              entry: cam[slice].wb_entry
          };
        end else if (cam[slice].upgrade_unsent || cam[slice].upgrade_at_home) begin
          tid = entry_tid[cam[slice].upgrade_entry];
          if ((tid >= 0) && (txns[tid].st inside {M_SEND, M_HOME, M_RETRY})) begin
            cmd_on[slice] = 1'b1;
            cmds[slice]   = '{cmd: TCMD_MARK_LOST, entry: cam[slice].upgrade_entry};
          end
        end
      end
      snoop_intent[slice] = 1'b0;
      queries[slice] = pick_query(slice);
      // The home has one snoop per granule in flight at a time.
      if ((live_tids.size() != 0) && chance(
              k.p_snoop
          ) && !(snoop_busy.exists(
              queries[slice]
          ) && (snoop_busy[queries[slice]] >= cycle))) begin
        snoop_intent[slice] = 1'b1;
        snoop_busy[queries[slice]] = next_cycle + 2;
      end
    end

    // recall: a CleanUnique seen unsent is marked lost in the next cycle
    lost_on = 1'b0;
    lost_entry = '0;
    if (rcl_query_intent && rcl_cam.upgrade_unsent) begin
      lost_on = 1'b1;
      lost_entry = rcl_cam.upgrade_entry;
    end
    rcl_query_intent = 1'b0;
    rcl_query = pick_query(-1);
    if (chance(k.p_recall)) begin
      rcl_query_intent = 1'b1;
      rcl_query = pick_upgrade_granule(rcl_query);
    end

    // claimed writebacks
    if (generate_traffic && (live_tids.size() != 0) && chance(k.p_claim)) begin
      int head;
      granule_t g;
      g = pool_granule();
      head = head_of(g);
      if (!claim_pending.exists(
              g
          ) && ((head < 0) ||
                ((txns[head].st == M_CHAIN) && !txns[head].sent && (txns[head].entry < 0)))) begin
        start_claim(g);
      end
    end
    if (generate_traffic && !rcl_drv && (claim_queue.size() == 0) && rcl_wb_ready && chance(
            k.p_claim_checking
        )) begin
      foreach (live_tids[index]) begin
        tid = live_tids[index];
        if ((txns[tid].st == M_CHECKING) && (txns[tid].result_due >= cycle + 3)
            && (txns[tid].kind inside {K_RS, K_RU}) && (head_of(
                txns[tid].g
            ) == tid) && !claim_pending.exists(
                txns[tid].g
            )) begin
          start_claim(txns[tid].g);
          break;
        end
      end
    end
    // The draw is skipped when the knob is off, which keeps the other tests' streams.
    if (generate_traffic && (k.p_claim_wb_checking != 0) && !rcl_drv && (claim_queue.size() == 0)
        && rcl_wb_ready && chance(k.p_claim_wb_checking)) begin
      foreach (live_tids[index]) begin
        tid = live_tids[index];
        if ((txns[tid].st == M_CHECKING) && (txns[tid].result_due >= cycle + 3)
            && (txns[tid].kind == K_WB) && (head_of(txns[tid].g) == tid)
            && !claim_pending.exists(txns[tid].g)) begin
          start_claim(txns[tid].g);
          break;
        end
      end
    end
    if (!rcl_drv && (claim_queue.size() != 0) && rcl_wb_ready) begin
      rcl_cur = claim_queue.pop_front();
      rcl_drv = 1'b1;
    end

    // slice requests and admission
    if (generate_traffic) generate_requests();
    if (!adm_drv && (adm_queue.size() != 0)) begin
      adm_cur = adm_queue.pop_front();
      adm_drv = 1'b1;
      adm_key = (adm_cur.op == SREQ_WRITEBACK) ? new_key() : -1;
      if ((adm_cur.op == SREQ_WRITEBACK) && (adm_key < 0)) fail("test bench ran out of stamps");
    end

    // fill line offer
    if (offer_line < 0) begin
      offer_line = take_line(LINE_OFFERED);
    end

    // home responses
    drv_rxrsp = 1'b0;
    drv_rxrsp_bogus = 1'b0;
    rsp_flit = '0;
    pick = -1;
    foreach (fab_queue[index]) begin
      if ((fab_queue[index].what != F_DATA) && deliverable(
              fab_queue[index], next_cycle
          ) && ((pick < 0) || (fab_queue[index].due < fab_queue[pick].due))) begin
        pick = index;
      end
    end
    if (pick >= 0) begin
      fab_ev_t event_rec;
      event_rec = fab_queue[pick];
      fab_queue.delete(pick);
      tid = event_rec.tid;
      drv_rxrsp = 1'b1;
      drv_rxrsp_tid = tid;
      rsp_flit.entry = trk_id_t'(txns[tid].entry);
      case (event_rec.what)
        F_RETRY: begin
          rsp_flit.op = FRXRSP_RETRY_ACK;
          rsp_flit.pcrd_type = write_op(tid) || evict_op(tid) ? PCRD_WRITE : PCRD_READ;
        end
        F_CU: begin
          if (txns[tid].lost || cmd_lost_pending(cmd_on, cmds, tid)) begin
            rsp_flit.op = FRXRSP_COMP_FAILED;
          end else begin
            rsp_flit.op   = FRXRSP_COMP;
            rsp_flit.dbid = fab_txn_t'(alloc_dbid());
          end
        end
        F_DBID: begin
          rsp_flit.op   = FRXRSP_DBID_RESP;
          rsp_flit.dbid = fab_txn_t'(alloc_dbid());
        end
        default: rsp_flit.op = FRXRSP_COMP;
      endcase
    end else if (generate_traffic && chance(k.p_unknown) && (unknown_expected.size() == 0)) begin
      int entry;
      entry = rand_range(0, NUM_TRACKERS - 1);
      tid = entry_tid[entry];
      drv_rxrsp = 1'b1;
      drv_rxrsp_bogus = 1'b1;
      rsp_flit.entry = trk_id_t'(entry);
      if ((tid >= 0) && upgrade_sent(tid) && (txns[tid].st == M_HOME)) begin
        rsp_flit.op = FRXRSP_PCRD_GRANT;
      end else begin
        rsp_flit.op = chance(50) ? FRXRSP_COMP_FAILED : FRXRSP_PCRD_GRANT;
      end
      unknown_expected.push_back(entry | (int'(rsp_flit.op) << 8) | (1 << 12));
    end

    drv_rxdat = 1'b0;
    drv_rxdat_bogus = 1'b0;
    dat_flit = '0;
    pick = -1;
    if (next_cycle - last_rxdat >= 2) begin
      foreach (fab_queue[index]) begin
        if ((fab_queue[index].what == F_DATA) && deliverable(
                fab_queue[index], next_cycle
            ) && ((pick < 0) || (fab_queue[index].due < fab_queue[pick].due))) begin
          pick = index;
        end
      end
    end
    if (pick >= 0) begin
      tid = fab_queue[pick].tid;
      fab_queue.delete(pick);
      drv_rxdat = 1'b1;
      drv_rxdat_tid = tid;
      last_rxdat = next_cycle;
      if (k.measure) rxdat_count++;
      dat_flit.entry = trk_id_t'(txns[tid].entry);
      dat_flit.dbid  = fab_txn_t'(alloc_dbid());
      if ((txns[tid].kind == K_RS) && !chance(100 - k.p_grant_u)) dat_flit.state = GS_U;
      else if (txns[tid].kind == K_RS) dat_flit.state = GS_S;
      else dat_flit.state = GS_U;
    end else if (generate_traffic && !drv_rxrsp && chance(
            k.p_unknown
        ) && (unknown_expected.size() == 0)) begin
      int entry;
      entry = rand_range(0, NUM_TRACKERS - 1);
      tid   = entry_tid[entry];
      if (!((tid >= 0) && read_kind(
              txns[tid].kind
          ) && (txns[tid].st inside {M_SEND, M_HOME}))) begin
        drv_rxdat = 1'b1;
        drv_rxdat_bogus = 1'b1;
        dat_flit.entry = trk_id_t'(entry);
        dat_flit.state = GS_S;
        unknown_expected.push_back(entry | (int'(FDAT_COMP_DATA) << 8) | (2 << 12));
      end
    end

    // credit grants
    drv_reissue = 1'b0;
    foreach (grant_queue[index]) begin
      if ((grant_due[index] <= next_cycle) && !drv_reissue) begin
        drv_reissue = 1'b1;
        drv_reissue_tid = grant_queue[index];
        grant_queue.delete(index);
        grant_due.delete(index);
        break;
      end
    end

    // CompAck departures
    drv_acked = 1'b0;
    if ((ack_queue.size() != 0) && (ack_queue[0].due <= next_cycle)) begin
      drv_acked = 1'b1;
      drv_acked_tid = ack_queue.pop_front().tid;
    end

    // slice acceptances
    drv_done = 1'b0;
    pick = -1;
    foreach (done_queue[index]) begin
      if ((done_queue[index].due <= next_cycle)
          && ((pick < 0) || (done_queue[index].due < done_queue[pick].due))) begin
        pick = index;
      end
    end

    // directory results
    for (int slice = 0; slice < D; slice++) begin
      res_flit = '0;
      drv_res[slice].tid = -1;
      if ((dir_pipe[slice].size() != 0) && (dir_pipe[slice][0].due == next_cycle)) begin
        drv_res[slice] = dir_pipe[slice].pop_front();
        // A writeback whose check a claim overtook finds the data in that claim. The directory
        // waits for the claim's Comp once the claim is past DBIDResp, and hands over the stamp
        // before that.
        if ((drv_res[slice].opc == DOP_CHECK) && (txns[drv_res[slice].tid].kind == K_WB)
            && txns[drv_res[slice].tid].bumped && claim_live(txns[drv_res[slice].tid].g)) begin
          if (claim_unacked(txns[drv_res[slice].tid].g)) begin
            drv_res[slice].res = DRES_WAIT;
            drv_res[slice].inherit = 1'b0;
            cov_wb_wait_claim++;
          end else begin
            drv_res[slice].res = DRES_WB_TAKEN;
            drv_res[slice].line = claim_line_of(txns[drv_res[slice].tid].g);
            drv_res[slice].inherit = drv_res[slice].line >= 0;
          end
        end
        res_flit.opc   = drv_res[slice].opc;
        res_flit.tag   = 8'(txns[drv_res[slice].tid].entry);
        res_flit.res   = drv_res[slice].res;
        res_flit.state = drv_res[slice].state;
        // A snoop command of the same slice and cycle leaves the writeback performed at its check.
        if (drv_res[slice].inherit && cmd_on[slice]) drv_res[slice].inherit = 1'b0;
        if (drv_res[slice].inherit) begin
          res_flit.line = line_id_t'(drv_res[slice].line);
          cmd_on[slice] = 1'b1;
          cmds[slice] = '{cmd: TCMD_WB_INHERITED, entry: trk_id_t'(txns[drv_res[slice].tid].entry)};
        end
      end
      res_valid[slice] <= (drv_res[slice].tid >= 0);
      res[slice] <= res_flit;
    end

    // drive
    cfg <= make_cfg();
    adm_valid <= adm_drv;
    adm_stamp <= (adm_key >= 0) ? stamp_of_key(adm_key) : '0;
    adm <= '{
        port: slice_id_t'(adm_cur.port),
        op: adm_cur.op,
        txn: 8'(adm_cur.stxn),
        granule: adm_cur.g,
        wb_line: line_id_t'((adm_cur.line < 0) ? 0 : adm_cur.line),
        rsp_seen: rsp_seq_t'(adm_cur.seen)
    };
    // Every request still waiting bounds the slots the tracker may free.
    for (int port = 0; port < NUM_SLICES; port++) begin
      int oldest;
      oldest = handoffs[port];
      if (adm_drv && (adm_cur.port == port)) oldest = adm_cur.seen;
      foreach (adm_queue[index]) begin
        if ((adm_queue[index].port == port) && (adm_queue[index].seen < oldest)) begin
          oldest = adm_queue[index].seen;
        end
      end
      rsp_cleared[port] <= rsp_seq_t'(oldest);
    end
    lb_alloc_ready <= (offer_line >= 0) && chance(k.p_lb_ready);
    lb_alloc_line <= line_id_t'((offer_line < 0) ? 0 : offer_line);
    rsp_ready <= chance(k.p_rsp_ready);
    rsp_done_valid <= (pick >= 0);
    rsp_done_entry <= (pick >= 0) ? trk_id_t'(done_queue[pick].entry) : '0;
    if (pick >= 0) begin
      drv_done = 1'b1;
      done_queue.delete(pick);
    end
    txreq_ready <= chance(k.p_tx_ready);
    ack_ready <= chance(k.p_ack_ready);
    acked_valid <= drv_acked;
    acked_entry <= drv_acked ? trk_id_t'(txns[drv_acked_tid].entry) : '0;
    wdata_ready <= chance(k.p_wdata_ready);
    reissue_valid <= drv_reissue;
    reissue_entry <= drv_reissue ? trk_id_t'(txns[drv_reissue_tid].entry) : '0;
    rxrsp_valid <= drv_rxrsp;
    rxrsp <= rsp_flit;
    rxdat_valid <= drv_rxdat;
    rxdat <= dat_flit;
    lookup_entry <= drv_rxdat ? dat_flit.entry : trk_id_t'(rand_range(0, NUM_TRACKERS - 1));
    for (int slice = 0; slice < D; slice++) begin
      check_allow[slice]  <= chance(k.p_dir_ready);
      update_allow[slice] <= chance(k.p_dir_ready);
    end
    cmd_valid <= cmd_on;
    cmd <= cmds;
    cam_granule <= queries;
    rcl_cam_granule <= rcl_query;
    rcl_lost_valid <= lost_on;
    rcl_lost_entry <= lost_entry;
    rcl_wb_valid <= rcl_drv;
    rcl_wb <= '{granule: rcl_cur.g, line: line_id_t'(rcl_cur.line)};
  endtask

  function automatic bit cmd_lost_pending(logic [D-1:0] cmd_on, trk_cmd_t [D-1:0] cmds, int tid);
    for (int slice = 0; slice < D; slice++) begin
      if (cmd_on[slice] && (cmds[slice].cmd == TCMD_MARK_LOST)
          && (int'(cmds[slice].entry) == txns[tid].entry)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic cfg_t make_cfg();
    cfg_t value;
    value = '0;
    value.evict_to_home = k.evict_to_home;
    value.trk_timeout = 16'(k.timeout);
    value.starve_limit = 8'd16;
    return value;
  endfunction

  function automatic granule_t pool_granule();
    if (pool.size() == 0) return granule_t'(rnd());
    return pool[rand_range(0, pool.size()-1)];
  endfunction

  // A slice looks up only granules of its own regions.
  function automatic granule_t pick_query(int slice);
    granule_t g;
    for (int tries = 0; tries < 8; tries++) begin
      if ((live_tids.size() != 0) && chance(85)) begin
        g = txns[live_tids[rand_range(0, live_tids.size()-1)]].g;
      end else begin
        g = pool_granule();
      end
      if ((slice < 0) || (dslice_of_granule(g) == dslice_id_t'(slice))) return g;
    end
    do begin
      g = granule_t'({rnd(), rnd()});
    end while (dslice_of_granule(
        g
    ) != dslice_id_t'(slice));
    return g;
  endfunction

  function automatic granule_t pick_upgrade_granule(granule_t fallback);
    foreach (live_tids[index]) begin
      int tid;
      tid = live_tids[index];
      if ((txns[tid].kind == K_CU) && !txns[tid].lost && chance(50)) return txns[tid].g;
    end
    return fallback;
  endfunction

  task automatic generate_requests();
    slice_req_t request;
    granule_t g;
    gstate_e state;
    int choice;
    if ((adm_queue.size() >= 4) || !chance(k.p_gen)) return;
    if (k.stream) begin
      // Each fill brings a clean eviction of another granule.
      request.g = granule_t'(fresh_granule++);
      request.op = chance(k.p_ru) ? SREQ_READ_UNIQUE : SREQ_READ_SHARED;
      request.port = int'(l2_slice_of_granule(request.g));
      request.stxn = slice_txn[request.port]++ % 256;
      request.line = -1;
      adm_queue.push_back(request);
      request.g = granule_t'(fresh_granule++);
      request.op = SREQ_EVICT;
      request.port = int'(l2_slice_of_granule(request.g));
      request.stxn = slice_txn[request.port]++ % 256;
      request.seen = handoffs[request.port];
      adm_queue.push_back(request);
      return;
    end
    g = pool_granule();
    if (outstanding.exists(g)) return;
    state = shadow.exists(g) ? shadow[g] : GS_I;
    choice = rand_range(0, 99);
    request.line = -1;
    case (state)
      GS_I: request.op = (choice < k.p_ru) ? SREQ_READ_UNIQUE : SREQ_READ_SHARED;
      GS_S: begin
        if (choice < 45) request.op = SREQ_CLEAN_UNIQUE;
        else if (choice < 80) request.op = SREQ_EVICT;
        else request.op = SREQ_READ_UNIQUE;
      end
      default: request.op = (choice < 65) ? SREQ_WRITEBACK : SREQ_EVICT;
    endcase
    if (request.op == SREQ_WRITEBACK) begin
      request.line = take_line(LINE_SLICE);
      if (request.line < 0) return;
    end
    if (request.op inside {SREQ_WRITEBACK, SREQ_EVICT}) shadow[g] = GS_I;
    request.g = g;
    request.port = int'(l2_slice_of_granule(g));
    request.stxn = slice_txn[request.port]++ % 256;
    request.seen = handoffs[request.port];
    outstanding[g] = 1'b1;
    adm_queue.push_back(request);
  endtask

  // TEST CONTROL
  task automatic reset_models();
    free_tids.delete();
    live_tids.delete();
    for (int tid = 0; tid < MAX_TXN; tid++) begin
      free_tids.push_back(tid);
    end
    for (int entry = 0; entry < NUM_TRACKERS; entry++) entry_tid[entry] = -1;
    foreach (slots[slot]) slots[slot].busy = 1'b0;
    next_seq = 1000000;
    removed_at.delete();
    claim_pending.delete();
    snoop_busy.delete();
    line_pool.delete();
    for (int line = 0; line < NUM_LINES; line++) begin
      line_owner[line] = LINE_FREE;
      line_pool.push_back(line);
    end
    offer_line = -1;
    shadow.delete();
    outstanding.delete();
    for (int port = 0; port < NUM_SLICES; port++) begin
      slice_txn[port] = 0;
      handoffs[port]  = 0;
    end
    adm_queue.delete();
    fence_reset();
    adm_drv = 1'b0;
    adm_cur = '{op: SREQ_READ_SHARED, port: 0, stxn: 0, g: '0, line: -1, seen: 0};
    done_queue.delete();
    fab_queue.delete();
    ack_queue.delete();
    drv_acked = 1'b0;
    grant_queue.delete();
    grant_due.delete();
    for (int dbid = 0; dbid < 256; dbid++) dbid_used[dbid] = 1'b0;
    last_rxdat  = -10;
    rxdat_count = 0;
    for (int slice = 0; slice < D; slice++) begin
      dir_pipe[slice].delete();
      snoop_intent[slice] = 1'b0;
      drv_res[slice].tid  = -1;
    end
    claim_queue.delete();
    rcl_drv = 1'b0;
    rcl_cur = '{g: '0, line: 0};
    rcl_query_intent = 1'b0;
    unknown_expected.delete();
    timeout_reports.delete();
    drv_rxrsp = 1'b0;
    drv_rxdat = 1'b0;
    drv_reissue = 1'b0;
    drv_done = 1'b0;
    last_adm_read = 1'b0;
    last_wb_sent = 1'b0;
    pool.delete();
    for (int index = 0; index < k.granules; index++) pool.push_back(granule_t'({rnd(), rnd()}));
    fresh_granule = longint'({rnd() % 1024, 20'h0}) << 8;
  endtask

  task automatic drive_idle();
    cfg <= make_cfg();
    adm_valid <= 1'b0;
    adm <= '0;
    rsp_ready <= 1'b0;
    rsp_done_valid <= 1'b0;
    rsp_done_entry <= '0;
    rsp_cleared <= '0;
    lb_alloc_ready <= 1'b0;
    lb_alloc_line <= '0;
    txreq_ready <= 1'b0;
    reissue_valid <= 1'b0;
    reissue_entry <= '0;
    ack_ready <= 1'b0;
    acked_valid <= 1'b0;
    acked_entry <= '0;
    wdata_ready <= 1'b0;
    rxrsp_valid <= 1'b0;
    rxrsp <= '0;
    rxdat_valid <= 1'b0;
    rxdat <= '0;
    lookup_entry <= '0;
    check_allow <= '0;
    update_allow <= '0;
    res_valid <= '0;
    res <= '0;
    cmd_valid <= '0;
    cmd <= '0;
    cam_granule <= '0;
    rcl_cam_granule <= '0;
    rcl_lost_valid <= 1'b0;
    rcl_lost_entry <= '0;
    rcl_wb_valid <= 1'b0;
    rcl_wb <= '0;
  endtask

  task automatic check_idle_after_reset();
    if (adm_ready_read || adm_ready_wb || rcl_wb_ready) fail("ready while in reset");
    if (rsp_valid || txreq_valid || ack_valid || wdata_valid || (|check_valid)
        || (|update_valid) || lb_free_valid || err.valid) begin
      fail("valid while in reset");
    end
  endtask

  // The model steps from this one block, so the simulator builds its code once.
  bit running;
  bit generating;

  always @(posedge clk) begin
    if (running) step(generating);
    else drive_idle();
  end

  task automatic wait_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic apply_reset();
    running = 1'b0;
    rst_n <= 1'b0;
    wait_edge();
    repeat (3) begin
      wait_edge();
      check_idle_after_reset();
    end
    rst_n <= 1'b1;
    wait_edge();
    last_progress = cycle;
    running = 1'b1;
  endtask

  task automatic run_test(int seed);
    int measure_start;
    prng_state = 32'h9e3779b9 ^ (seed * 32'h85ebca6b) ^ 32'h1;
    if (prng_state == 0) prng_state = 1;
    cycle = 0;
    reset_models();
    apply_reset();
    cycle = 0;
    last_progress = 0;
    measure_start = -1;
    generating = 1'b1;
    while (cycle < k.cycles) begin
      wait_edge();
      if (k.measure && (cycle == 2000)) begin
        measure_start = cycle;
        rxdat_count   = 0;
      end
      if (k.reset_midway && (cycle == k.cycles / 2)) begin
        // Reset in mid-traffic: the models start again with the DUT.
        reset_models();
        apply_reset();
      end
    end
    generating = 1'b0;
    if (k.measure) begin
      real rate;
      rate = real'(rxdat_count) / real'(cycle - measure_start);
      $display("[%s] read throughput %0.3f granules per cycle (%0d fills in %0d cycles)", k.name,
               rate, rxdat_count, cycle - measure_start);
      if (rate < 0.45) fail($sformatf("read throughput %0.3f below 0.45", rate));
    end
    while ((live_tids.size() != 0) || (adm_queue.size() != 0) || adm_drv || rcl_drv
           || (claim_queue.size() != 0)) begin
      wait_edge();
      if (cycle > k.cycles + 20000) begin
        dump_model();
        $fatal(1, "[%s] drain did not finish", k.name);
      end
    end
    repeat (40) wait_edge();
    running = 1'b0;
    if (unknown_expected.size() != 0) fail("unknown-id responses never reported");
    if (timeout_reports.size() != 0) fail("timeouts never reported");
    if (offer_line >= 0) release_line(offer_line, LINE_OFFERED, "offer");
    offer_line = -1;
    if (line_pool.size() != NUM_LINES) begin
      fail($sformatf("%0d lines not returned", NUM_LINES - line_pool.size()));
    end
    if (!adm_ready_wb || !rcl_wb_ready) fail("tracker not empty after the drain");
    fence_check_drained();
    $display(
        "[%s] seed %0d: %0d cycles, reads %0d, retries %0d, timeouts %0d, claims %0d, errors %0d",
        k.name, seed, cycle, cov_reads, cov_retry, cov_timeout, cov_claim, errors);
    $display("[%s] fence stamps: %0d performed, %0d handed to snoops, %0d passed to claims",
             k.name, cov_fence_perf, cov_fence_take, cov_fence_inherit);
    $display("[%s] fence stamps moved into claimed writebacks: %0d", k.name, cov_fence_to_entry);
  endtask

  task automatic clear_coverage();
    cov_cu_lost_unsent = 0;
    cov_cu_lost_retry = 0;
    cov_cu_failed = 0;
    cov_cu_convert = 0;
    cov_cu_comp = 0;
    cov_wb_taken_check = 0;
    cov_wb_data_invalid = 0;
    cov_wb_superseded = 0;
    cov_ack_delayed = 0;
    cov_late_writeback = 0;
    cov_late_evict = 0;
    cov_late_failed = 0;
    cov_late_dbid = 0;
    cov_timeout = 0;
    cov_retry_long = 0;
    cov_retry = 0;
    cov_claim_wait = 0;
    cov_claim_bumped = 0;
    cov_wb_unacked_seen = 0;
    cov_wb_wait_claim = 0;
    cov_fence_to_entry = 0;
    cov_claim_same_cycle = 0;
    cov_claim = 0;
    cov_unknown = 0;
    cov_replay = 0;
    cov_evict_home = 0;
    cov_reads = 0;
  endtask

  task automatic require(int count, string what);
    if (count == 0) fail($sformatf("case not reached: %s", what));
  endtask

  // TESTS
  localparam int NUM_TESTS = 14;

  function automatic knobs_t test_knobs(int test);
    knobs_t knobs;
    case (test)
      0: begin
        // reads, chains and replayed completion updates
        knobs = quiet_knobs("reads");
        knobs.p_replay = 20;
        knobs.p_rsp_ready = 60;
        knobs.done_max = 12;
        knobs.ack_delay_max = 12;
      end
      1: begin
        // upgrades converted, lost before the send, under Retry and at the home
        knobs = quiet_knobs("upgrades");
        knobs.granules = 12;
        knobs.p_convert = 15;
        knobs.p_retry = 40;
        knobs.hold_min = 10;
        knobs.hold_max = 60;
        knobs.p_snoop = 15;
        knobs.p_recall = 12;
        knobs.p_tx_ready = 50;
        knobs.cycles = 6000;
      end
      2: begin
        // writebacks whose data goes before the check or before DBIDResp
        knobs = quiet_knobs("writebacks");
        knobs.granules = 12;
        knobs.p_wb_taken = 15;
        knobs.p_wait_wb = 10;
        knobs.p_snoop = 30;
        knobs.p_wdata_ready = 40;
        knobs.p_retry = 20;
        knobs.cycles = 6000;
      end
      3: begin
        knobs = quiet_knobs("evict-to-home");
        knobs.evict_to_home = 1'b1;
        knobs.p_retry = 20;
      end
      4: begin
        // late answers after timeouts, and Retry holds longer than the timeout
        knobs = quiet_knobs("timeouts");
        knobs.granules = 40;
        knobs.timeout = 6;
        knobs.p_late = 30;
        knobs.p_grant_u = 40;
        knobs.p_retry = 15;
        knobs.hold_min = 150;
        knobs.hold_max = 250;
        knobs.p_recall = 10;
        knobs.cycles = 8000;
      end
      5: begin
        knobs = quiet_knobs("retry-storm");
        knobs.p_retry = 85;
        knobs.hold_min = 1;
        knobs.hold_max = 80;
        knobs.p_gen = 60;
        knobs.p_tx_ready = 70;
      end
      6: begin
        // claimed writebacks ahead of waiting requests
        knobs = quiet_knobs("claims");
        knobs.granules = 10;
        knobs.p_wait = 25;
        knobs.p_claim_on_wait = 80;
        knobs.p_claim = 8;
        knobs.p_claim_checking = 20;
        knobs.p_gen = 50;
        knobs.cycles = 12000;
      end
      7: begin
        knobs = quiet_knobs("unknown-id");
        knobs.p_unknown = 4;
      end
      8, 9, 10: begin
        // everything at once with backpressure, one run reset in mid-traffic
        knobs = quiet_knobs($sformatf("random-%0d", test - 8));
        knobs.granules = 6 + 20 * (test - 8);
        knobs.p_gen = 70;
        knobs.cycles = 8000;
        knobs.p_wait = 8;
        knobs.p_convert = 8;
        knobs.p_wb_taken = 8;
        knobs.p_wait_wb = 5;
        knobs.p_replay = 8;
        knobs.p_claim_on_wait = 60;
        knobs.p_claim = 2;
        knobs.p_claim_checking = 10;
        knobs.p_snoop = 15;
        knobs.p_recall = 15;
        knobs.p_retry = 20;
        knobs.p_unknown = 1;
        knobs.p_rsp_ready = 70;
        knobs.p_tx_ready = 70;
        knobs.p_ack_ready = 70;
        knobs.ack_delay_max = 10;
        knobs.p_superseded = 30;
        knobs.p_wdata_ready = 70;
        knobs.p_dir_ready = 70;
        knobs.p_lb_ready = 80;
        knobs.done_max = 20;
        knobs.evict_to_home = (test == 9);
        knobs.timeout = (test == 10) ? 8 : 0;
        knobs.p_late = (test == 10) ? 10 : 0;
        knobs.reset_midway = (test == 8);
      end
      11: begin
        // snoops that send the slice's own copy of a checked writeback before DBIDResp
        knobs = quiet_knobs("superseded");
        knobs.granules = 12;
        knobs.p_snoop = 30;
        knobs.p_superseded = 100;
        knobs.p_wdata_ready = 50;
        knobs.p_retry = 20;
        knobs.cycles = 4000;
      end
      13: begin
        // claims that pass DBIDResp while a slice writeback of their granule is checked
        knobs = quiet_knobs("claim-past-dbid");
        knobs.granules = 8;
        knobs.p_claim_wb_checking = 60;
        knobs.dir_delay = 30;
        knobs.home_min = 4;
        knobs.home_max = 12;
        knobs.p_wdata_ready = 30;
        knobs.p_gen = 40;
        knobs.cycles = 6000;
      end
      default: begin
        // read stream at 96 cycles of home latency
        knobs = quiet_knobs("throughput");
        knobs.stream = 1'b1;
        knobs.granules = 0;
        knobs.p_gen = 100;
        knobs.home_min = 96;
        knobs.home_max = 96;
        knobs.done_max = 2;
        knobs.cycles = 12000;
        knobs.measure = 1'b1;
      end
    endcase
    return knobs;
  endfunction

  task automatic check_reached(int test);
    case (test)
      0: begin
        require(cov_reads, "reads");
        require(cov_replay, "completion replay");
        require(cov_ack_delayed, "CompAck held in the fabric port");
      end
      1: begin
        require(cov_cu_comp, "upgrade granted without data");
        require(cov_cu_convert, "upgrade converted at its check");
        require(cov_cu_lost_unsent, "upgrade lost before it was sent");
        require(cov_cu_lost_retry, "upgrade lost while held under Retry");
        require(cov_cu_failed, "upgrade lost at the home");
      end
      2: begin
        require(cov_wb_taken_check, "writeback whose data was taken before its check");
        require(cov_wb_data_invalid, "writeback whose data a snoop took before DBIDResp");
      end
      3:  require(cov_evict_home, "Evict sent to the home");
      4: begin
        require(cov_timeout, "tracker timeout");
        require(cov_late_writeback, "late CompData granted U written back");
        require(cov_late_evict, "late CompData granted S evicted");
        require(cov_late_dbid, "late DBIDResp answered with data");
        require(cov_retry_long, "Retry hold longer than the timeout");
      end
      5:  require(cov_retry, "RetryAck");
      6: begin
        require(cov_claim_wait, "claimed writeback ahead of a waiting read");
        require(cov_claim_bumped, "claimed writeback ahead of a request being checked");
        require(cov_fence_to_entry, "stamp moved into a claimed writeback at a check");
      end
      7:  require(cov_unknown, "unexpected home response");
      11: require(cov_wb_superseded, "writeback superseded by the slice's own copy");
      13: begin
        require(cov_wb_unacked_seen, "lookup showing a claimed writeback past DBIDResp");
        require(cov_wb_wait_claim, "writeback check waiting for a claimed writeback's Comp");
        require(cov_fence_to_entry, "stamp moved into a claimed writeback at a check");
      end
      default: begin
      end
    endcase
  endtask

  initial begin
    int seed;
    errors = 0;
    running = 1'b0;
    generating = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    for (int test = 0; test < NUM_TESTS; test++) begin
      clear_coverage();
      k = test_knobs(test);
      run_test(seed + test);
      check_reached(test);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
