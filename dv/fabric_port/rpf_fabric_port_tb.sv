// Fabric port testbench with home, tracker, snoop engine and line buffer models
module rpf_fabric_port_tb;
  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // SETTINGS
  localparam int unsigned UNKNOWN_ENTRY = 63;  // never allocated, so its fill lookup fails
  localparam int unsigned NUM_USED_ENTRIES = 63;
  localparam int unsigned POOL_FIRST = 64;  // lines 64 to 95 carry write and snoop data
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned SETTLE = 30;

  int unsigned seed;
  int unsigned traffic_cycles;
  int unsigned retry_percent;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // DUT
  logic                            i_init_done;
  cfg_t                            i_cfg;
  logic                            o_txreq_valid;
  freq_t                           o_txreq;
  logic                            i_txreq_lcrd;
  logic                            o_txrsp_valid;
  ftxrsp_t                         o_txrsp;
  logic                            i_txrsp_lcrd;
  logic                            o_txdat_valid;
  fdat_t                           o_txdat;
  logic                            i_txdat_lcrd;
  logic                            i_rxsnp_valid;
  fsnp_t                           i_rxsnp;
  logic                            o_rxsnp_lcrd;
  logic                            i_rxrsp_valid;
  frxrsp_t                         i_rxrsp;
  logic                            o_rxrsp_lcrd;
  logic                            i_rxdat_valid;
  fdat_t                           i_rxdat;
  logic                            o_rxdat_lcrd;
  logic                            i_trk_txreq_valid;
  logic                            o_trk_txreq_ready;
  trk_txreq_t                      i_trk_txreq;
  logic                            o_trk_reissue_valid;
  trk_id_t                         o_trk_reissue_entry;
  logic                            i_trk_ack_valid;
  logic                            o_trk_ack_ready;
  fab_txn_t                        i_trk_ack_dbid;
  trk_id_t                         i_trk_ack_entry;
  logic                            o_trk_acked_valid;
  trk_id_t                         o_trk_acked_entry;
  logic                            i_trk_wdata_valid;
  logic                            o_trk_wdata_ready;
  fab_wdata_t                      i_trk_wdata;
  logic                            o_trk_rxrsp_valid;
  trk_rxrsp_t                      o_trk_rxrsp;
  logic                            o_trk_rxdat_valid;
  trk_rxdat_t                      o_trk_rxdat;
  logic                            o_trk_first_valid;
  trk_id_t                         o_trk_first_entry;
  trk_id_t                         o_trk_lookup_entry;
  line_id_t                        i_trk_lookup_line;
  logic                            i_trk_lookup_ok;
  granule_t                        i_trk_granule;
  logic                            o_snp_req_valid;
  logic                            i_snp_req_ready;
  snp_req_t                        o_snp_req;
  logic                            i_snp_rsp_valid;
  logic                            o_snp_rsp_ready;
  snp_txrsp_t                      i_snp_rsp;
  logic                            i_snp_dat_valid;
  logic                            o_snp_dat_ready;
  snp_txdat_t                      i_snp_dat;
  logic       [NUM_DIR_SLICES-1:0] i_dir_starve;
  logic                            o_lb_wr_valid;
  logic                            i_lb_wr_ready;
  lb_wr_t                          o_lb_wr;
  logic                            o_lb_rd_valid;
  logic                            i_lb_rd_ready;
  lb_rd_t                          o_lb_rd;
  logic                            i_lb_rdata_valid;
  lb_rdata_t                       i_lb_rdata;
  logic                            o_lb_free_valid;
  line_id_t                        o_lb_free_line;
  err_event_t                      o_err;
  err_event_t                      o_err_pair;
  logic                            o_evt_parity;
  logic                            o_evt_poison;
  logic                            o_fence_perf_valid;
  fence_stamp_t                    o_fence_perf;

  rpf_fabric_port u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_init_done        (i_init_done),
      .i_cfg              (i_cfg),
      .o_txreq_valid      (o_txreq_valid),
      .o_txreq            (o_txreq),
      .i_txreq_lcrd       (i_txreq_lcrd),
      .o_txrsp_valid      (o_txrsp_valid),
      .o_txrsp            (o_txrsp),
      .i_txrsp_lcrd       (i_txrsp_lcrd),
      .o_txdat_valid      (o_txdat_valid),
      .o_txdat            (o_txdat),
      .i_txdat_lcrd       (i_txdat_lcrd),
      .i_rxsnp_valid      (i_rxsnp_valid),
      .i_rxsnp            (i_rxsnp),
      .o_rxsnp_lcrd       (o_rxsnp_lcrd),
      .i_rxrsp_valid      (i_rxrsp_valid),
      .i_rxrsp            (i_rxrsp),
      .o_rxrsp_lcrd       (o_rxrsp_lcrd),
      .i_rxdat_valid      (i_rxdat_valid),
      .i_rxdat            (i_rxdat),
      .o_rxdat_lcrd       (o_rxdat_lcrd),
      .i_trk_txreq_valid  (i_trk_txreq_valid),
      .o_trk_txreq_ready  (o_trk_txreq_ready),
      .i_trk_txreq        (i_trk_txreq),
      .o_trk_reissue_valid(o_trk_reissue_valid),
      .o_trk_reissue_entry(o_trk_reissue_entry),
      .i_trk_ack_valid    (i_trk_ack_valid),
      .o_trk_ack_ready    (o_trk_ack_ready),
      .i_trk_ack_dbid     (i_trk_ack_dbid),
      .i_trk_ack_entry    (i_trk_ack_entry),
      .o_trk_acked_valid  (o_trk_acked_valid),
      .o_trk_acked_entry  (o_trk_acked_entry),
      .i_trk_wdata_valid  (i_trk_wdata_valid),
      .o_trk_wdata_ready  (o_trk_wdata_ready),
      .i_trk_wdata        (i_trk_wdata),
      .o_trk_rxrsp_valid  (o_trk_rxrsp_valid),
      .o_trk_rxrsp        (o_trk_rxrsp),
      .o_trk_rxdat_valid  (o_trk_rxdat_valid),
      .o_trk_rxdat        (o_trk_rxdat),
      .o_trk_lookup_entry (o_trk_lookup_entry),
      .i_trk_lookup_line  (i_trk_lookup_line),
      .i_trk_lookup_ok    (i_trk_lookup_ok),
      .i_trk_granule      (i_trk_granule),
      .o_trk_first_valid  (o_trk_first_valid),
      .o_trk_first_entry  (o_trk_first_entry),
      .o_snp_req_valid    (o_snp_req_valid),
      .i_snp_req_ready    (i_snp_req_ready),
      .o_snp_req          (o_snp_req),
      .i_snp_rsp_valid    (i_snp_rsp_valid),
      .o_snp_rsp_ready    (o_snp_rsp_ready),
      .i_snp_rsp          (i_snp_rsp),
      .i_snp_dat_valid    (i_snp_dat_valid),
      .o_snp_dat_ready    (o_snp_dat_ready),
      .i_snp_dat          (i_snp_dat),
      .i_dir_starve       (i_dir_starve),
      .o_lb_wr_valid      (o_lb_wr_valid),
      .i_lb_wr_ready      (i_lb_wr_ready),
      .o_lb_wr            (o_lb_wr),
      .o_lb_rd_valid      (o_lb_rd_valid),
      .i_lb_rd_ready      (i_lb_rd_ready),
      .o_lb_rd            (o_lb_rd),
      .i_lb_rdata_valid   (i_lb_rdata_valid),
      .i_lb_rdata         (i_lb_rdata),
      .o_lb_free_valid    (o_lb_free_valid),
      .o_lb_free_line     (o_lb_free_line),
      .o_err              (o_err),
      .o_evt_parity       (o_evt_parity),
      .o_evt_poison       (o_evt_poison),
      .o_err_pair         (o_err_pair),
      .i_snp_dat_stamp_valid(1'b0),
      .i_snp_dat_stamp      ('0),
      .o_fence_perf_valid   (o_fence_perf_valid),
      .o_fence_perf         (o_fence_perf)
  );

  // CHECK REPORTING
  int unsigned cycle;
  int unsigned failures;

  function automatic void fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    failures++;
    if (failures >= 20) $fatal(1, "too many failures");
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t data;
    for (int word = 0; word < WORDS_PER_BEAT; word++) data[word*WORD_W+:WORD_W] = random64();
    return data;
  endfunction

  // Parity written from the flit definitions: the parity bit makes the
  // protected bits even.
  function automatic logic even_fsnp(fsnp_t flit);
    return ^{flit.op, flit.txn, flit.granule};
  endfunction

  function automatic logic even_frxrsp(frxrsp_t flit);
    return ^{flit.op, flit.txn, flit.dbid, flit.pcrd_type, flit.result, flit.result_poison};
  endfunction

  function automatic logic even_fdat_hdr(fdat_t flit);
    return ^{flit.op, flit.txn, flit.dbid, flit.state, flit.data_valid, flit.beat, flit.poison};
  endfunction

  function automatic logic [WORDS_PER_BEAT-1:0] even_words(beat_data_t data);
    logic [WORDS_PER_BEAT-1:0] bits;
    for (int word = 0; word < WORDS_PER_BEAT; word++) bits[word] = ^data[word*WORD_W+:WORD_W];
    return bits;
  endfunction

  function automatic pcrd_type_e type_of_op(freq_op_e op);
    if (op == FREQ_WRITEBACK || op == FREQ_EVICT) return PCRD_WRITE;
    if (op == FREQ_ATOMIC) return PCRD_ATOMIC;
    return PCRD_READ;
  endfunction

  // TRACKER MODEL
  typedef enum int {
    ENTRY_FREE,
    ENTRY_QUEUED,
    ENTRY_SENT,
    ENTRY_HELD,
    ENTRY_ACK,
    ENTRY_ACK_OUT,  // CompAck taken, the entry waits for its flit to leave
    ENTRY_WDATA
  } entry_state_e;

  entry_state_e entry_state[NUM_TRACKERS];
  bit           first_seen [NUM_TRACKERS];  // first beat of the fill reported
  trk_txreq_t entry_req[NUM_TRACKERS];
  trk_txreq_t txreq_queue[$];
  int unsigned ack_queue[$];  // entry, or NUM_TRACKERS + dbid for a standalone CompAck
  fab_wdata_t wdata_queue[$];
  int unsigned wdata_wait[$];  // entries whose DBIDResp came with no data line free
  fab_txn_t entry_dbid[NUM_TRACKERS];

  function automatic bit is_read(freq_op_e op);
    return op == FREQ_READ_SHARED || op == FREQ_READ_UNIQUE;
  endfunction

  always_comb begin
    i_trk_lookup_line = line_id_t'(o_trk_lookup_entry);
    i_trk_lookup_ok = 32'(o_trk_lookup_entry) != UNKNOWN_ENTRY
        && entry_state[o_trk_lookup_entry] == ENTRY_SENT
        && is_read(entry_req[o_trk_lookup_entry].op);
    i_trk_granule = granule_t'(entry_req[o_trk_lookup_entry].addr >> GRANULE_OFFSET);
  end

  // RETRY MODEL
  int unsigned retry_queue   [3] [$];
  int unsigned banked        [3];
  int unsigned last_grant    [3];
  int unsigned expect_reissue[$];

  // HOME MODEL
  typedef struct {
    int unsigned time_due;
    frxrsp_t     flit;
    int unsigned kind;      // 0 normal, 1 bad header, 2 unknown id, 3 grant
  } rsp_item_t;

  typedef struct {
    int unsigned time_due;
    fdat_t       flit;
    int unsigned kind;      // 0 normal, 1 bad header, 2 unknown id, 3 bad data word
  } dat_item_t;

  rsp_item_t   rsp_plan  [$];
  dat_item_t   dat_plan  [$];
  trk_rxrsp_t  expect_rxrsp [$];
  snp_req_t    expect_snp[$];
  int unsigned snp_credits;
  int unsigned rsp_credits;
  int unsigned dat_credits;
  int unsigned snp_in_port;
  int unsigned next_snp_txn;
  int unsigned next_dbid;

  typedef struct {
    fab_txn_t     dbid;
    gstate_e      state;
    beat_data_t   data[2];
    beat_poison_t poison[2];
    int unsigned  beats_sent;
  } fill_t;

  fill_t fill[NUM_TRACKERS];

  // TX credit accounting per channel: 0 TXREQ, 1 TXRSP, 2 TXDAT
  int unsigned lcrd_total[3];
  int unsigned flit_total[3];
  int unsigned lcrd_percent;

  // SNOOP ENGINE MODEL
  typedef struct {
    int unsigned time_due;
    snp_txrsp_t  rsp;
  } snp_rsp_item_t;

  typedef struct {
    int unsigned time_due;
    snp_txdat_t  dat;
  } snp_dat_item_t;

  snp_rsp_item_t snp_rsp_plan[$];
  snp_dat_item_t snp_dat_plan[$];
  bit snoop_responds;
  int unsigned snp_req_ready_percent;

  // LINE BUFFER MODEL
  beat_data_t line_data[NUM_LINES][2];
  beat_poison_t line_poison[NUM_LINES][2];
  int unsigned pool_free[$];
  int line_xfer[NUM_LINES];  // transfer key of a pool line in use, -1 when none
  bit rdata_due;
  lb_rd_t rdata_addr;

  // EXPECTED TX TRAFFIC
  freq_t expect_txreq[$];

  typedef struct {
    ftxrsp_t     flit;
    bit          is_fwd;
    int unsigned writes_before;
    int unsigned fwd_seq;
    int unsigned start;          // first cycle it waited with the link enabled
    int unsigned entry;          // CompAck: the entry reported when it leaves
  } nondir_t;

  nondir_t nondir_pool[$];
  bit      dir_due;
  ftxrsp_t dir_flit;

  typedef struct {
    bit          is_write;
    fdat_t       beat_flit[2];
    int unsigned next_beat;
    int unsigned line;
    bit          pool_line;
    bit          read_line;
    bit          free_line;
    int unsigned reads;
    bit          freed;
    int unsigned write_seq;
    int unsigned fwd_before;
  } xfer_t;

  xfer_t       xfers              [int];
  int unsigned write_accepts;
  int unsigned fwd_accepts;
  bit          write_done         [int];
  bit          fwd_seen           [int];
  int unsigned first_open_write;
  int unsigned first_open_fwd;
  int unsigned snp_passed;
  int unsigned write_passed;

  // ERROR COUNTS
  int unsigned expect_hdr_errors;
  int unsigned expect_word_errors;
  int unsigned expect_id_errors;
  int unsigned count_poison_flits;
  int unsigned seen_poison_records;
  int unsigned count_rsp_poison_flits;
  int unsigned seen_rsp_poison_records;
  int unsigned seen_hdr_errors;
  int unsigned seen_word_errors;
  int unsigned seen_id_errors;
  int unsigned id_syndromes[$];  // txn, opcode and channel of each unknown-id flit sent
  int unsigned hdr_syndromes[$];  // channel of each flit sent with a bad header
  int unsigned seen_parity_events;

  // Coverage of the interesting cases, printed at the end
  int unsigned count_retry;
  int unsigned count_grant_banked;
  int unsigned count_banked_spent;
  int unsigned count_reissue;
  int unsigned count_dir_fast;
  int unsigned count_acked;
  int unsigned count_flits        [3];

  // RXSNP CREDIT MODEL
  // The agent holds the credits of drained snoops and returns one in the
  // cycle after any cycle without a withholding condition.
  int unsigned snp_owed;
  bit          snp_give_due;
  bit          snp_enabled;
  int unsigned enable_cycle;
  bit          withhold_now;
  int unsigned fwd_start;
  int unsigned ack_start;
  bit          fwd_pending_prev;
  bit          ack_pending_prev;
  bit          poison_due;
  int unsigned poison_arrived;  // poisoned RX flits of the last cycle
  int unsigned poison_waiting;
  bit          junk_quiet;

  typedef enum int {
    PHASE_RESET,
    PHASE_INIT,
    PHASE_TRAFFIC,
    PHASE_DRAIN,
    PHASE_UNEXPECTED,
    PHASE_WITHHOLD,
    PHASE_DONE
  } phase_e;

  phase_e      phase;
  int unsigned phase_start;
  int unsigned step;
  int unsigned step_start;
  int unsigned rx_lcrd_seen[3];

  function automatic int xfer_key(fdat_op_e op, fab_txn_t txn);
    return int'(op) * 256 + int'(txn);
  endfunction

  // TX FLIT CHECKS
  function automatic void check_txreq();
    freq_t expected;
    if (!o_txreq_valid) return;
    count_flits[0]++;
    if (^o_txreq != 1'b0) fail("TXREQ parity is not even");
    if (expect_txreq.size() == 0) begin
      fail("unexpected TXREQ flit");
      return;
    end
    expected = expect_txreq.pop_front();
    if (o_txreq[$bits(freq_t)-1:1] != expected[$bits(freq_t)-1:1]) begin
      fail($sformatf("TXREQ mismatch: got %p expected %p", o_txreq, expected));
    end
  endfunction

  function automatic void home_answers(freq_t flit);
    int unsigned entry;
    rsp_item_t   item;
    entry = int'(flit.txn);
    item.time_due = cycle + $urandom_range(20, 2);
    item.kind = 0;
    item.flit = '0;
    item.flit.txn = flit.txn;
    if (flit.allow_retry && chance(retry_percent)) begin
      item.flit.op = FRXRSP_RETRY_ACK;
      item.flit.pcrd_type = type_of_op(flit.op);
      rsp_plan.push_back(item);
      return;
    end
    case (flit.op)
      FREQ_READ_SHARED, FREQ_READ_UNIQUE: begin
        dat_item_t   beat_item;
        int unsigned first_time;
        fill[entry].dbid = fab_txn_t'($urandom());
        fill[entry].state = (flit.op == FREQ_READ_UNIQUE || chance(50)) ? GS_U : GS_S;
        fill[entry].beats_sent = 0;
        first_time = cycle + $urandom_range(24, 3);
        for (int beat = 0; beat < 2; beat++) begin
          beat_item.flit = '0;
          beat_item.flit.op = FDAT_COMP_DATA;
          beat_item.flit.txn = flit.txn;
          beat_item.flit.dbid = fill[entry].dbid;
          beat_item.flit.state = fill[entry].state;
          beat_item.flit.beat = beat[0];
          for (int word = 0; word < WORDS_PER_BEAT; word++) begin
            beat_item.flit.poison[word] = chance(4);
          end
          beat_item.flit.data = random_beat();
          beat_item.kind = chance(4) ? 3 : 0;
          beat_item.time_due = first_time + $urandom_range(6, 0);
          dat_plan.push_back(beat_item);
        end
        return;
      end
      FREQ_CLEAN_UNIQUE: item.flit.op = chance(30) ? FRXRSP_COMP_FAILED : FRXRSP_COMP;
      FREQ_WRITEBACK: begin
        item.flit.op   = FRXRSP_DBID_RESP;
        item.flit.dbid = fab_txn_t'(next_dbid);
        next_dbid++;
      end
      FREQ_ATOMIC: begin
        item.flit.op = FRXRSP_COMP;
        item.flit.result = random64();
        item.flit.result_poison = chance(10);
      end
      default: item.flit.op = FRXRSP_COMP;
    endcase
    rsp_plan.push_back(item);
  endfunction

  function automatic void check_txrsp();
    int found;
    if (dir_due && !o_txrsp_valid) fail("directory answer not on TXRSP the cycle after acceptance");
    if (o_trk_acked_valid && !(o_txrsp_valid && o_txrsp.op == FTXRSP_COMP_ACK)) begin
      fail("CompAck departure reported without a CompAck on TXRSP");
    end
    if (!o_txrsp_valid) return;
    count_flits[1]++;
    if (^o_txrsp != 1'b0) fail("TXRSP parity is not even");
    if (dir_due) begin
      if (o_txrsp != dir_flit)
        fail($sformatf("TXRSP %p, expected directory answer %p", o_txrsp, dir_flit));
      return;
    end
    found = -1;
    foreach (nondir_pool[index]) begin
      if (nondir_pool[index].flit == o_txrsp && (found < 0 || (!nondir_pool[index].is_fwd
          && nondir_pool[index].entry == 32'(o_trk_acked_entry)))) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf("unexpected TXRSP flit %p", o_txrsp));
      return;
    end
    if (!nondir_pool[found].is_fwd) begin
      int unsigned entry;
      entry = nondir_pool[found].entry;
      if (!o_trk_acked_valid || 32'(o_trk_acked_entry) != entry) begin
        fail($sformatf(
             "CompAck left with report %0d entry %0d, expected entry %0d",
             o_trk_acked_valid,
             o_trk_acked_entry,
             entry
             ));
      end
      if (entry != UNKNOWN_ENTRY) begin
        if (entry_state[entry] != ENTRY_ACK_OUT) fail("CompAck left for an entry not waiting");
        entry_state[entry] = ENTRY_FREE;
      end
      count_acked++;
    end
    if (nondir_pool[found].is_fwd) begin
      if (first_open_write < nondir_pool[found].writes_before) begin
        fail("forwarded snoop response left before write data handed over earlier");
      end
      fwd_seen[int'(nondir_pool[found].fwd_seq)] = 1'b1;
      while (fwd_seen.exists(int'(first_open_fwd))) first_open_fwd++;
    end
    nondir_pool.delete(found);
  endfunction

  function automatic void check_txdat();
    int key;
    xfer_t xfer;
    fdat_t expected;
    if (!o_txdat_valid) return;
    count_flits[2]++;
    if (even_fdat_hdr(o_txdat) != o_txdat.hdr_parity) fail("TXDAT header parity is not even");
    if (even_words(o_txdat.data) != o_txdat.data_parity) fail("TXDAT data parity is not even");
    key = xfer_key(o_txdat.op, o_txdat.txn);
    if (!xfers.exists(key)) begin
      fail($sformatf("unexpected TXDAT flit op %0d txn %0d", o_txdat.op, o_txdat.txn));
      return;
    end
    xfer = xfers[key];
    if (o_txdat.beat != xfer.next_beat[0]) fail("TXDAT beats of one transfer out of order");
    expected = xfer.beat_flit[o_txdat.beat];
    if (o_txdat.op != expected.op || o_txdat.txn != expected.txn || o_txdat.data != expected.data
        || o_txdat.poison != expected.poison || o_txdat.data_valid != expected.data_valid
        || o_txdat.beat != expected.beat
        || (!xfer.is_write && o_txdat.state != expected.state)) begin
      fail($sformatf(
           "TXDAT content mismatch for op %0d txn %0d beat %0d",
           o_txdat.op,
           o_txdat.txn,
           o_txdat.beat
           ));
    end
    if (xfer.is_write && o_txdat.beat == 1'b0 && first_open_fwd < xfer.fwd_before) begin
      fail("write data left before a forwarded snoop response handed over earlier");
    end
    xfer.next_beat++;
    xfers[key] = xfer;
    if (xfer.next_beat == 2) begin
      if (xfer.is_write) begin
        write_done[int'(xfer.write_seq)] = 1'b1;
        while (write_done.exists(int'(first_open_write))) first_open_write++;
      end
      if (xfer.free_line && !xfer.freed) fail("line not freed after its last beat");
      if (xfer.pool_line) begin
        line_xfer[xfer.line] = -1;
        pool_free.push_back(xfer.line);
      end
      xfers.delete(key);
    end
  endfunction

  function automatic void add_xfer(bit is_write, fab_txn_t txn, gstate_e state, int unsigned line,
                                   bit read_line, bit data_valid, bit poison_all, bit free_line,
                                   bit pool_line);
    xfer_t xfer;
    int key;
    xfer.is_write = is_write;
    xfer.next_beat = 0;
    xfer.line = line;
    xfer.pool_line = pool_line;
    xfer.read_line = read_line;
    xfer.free_line = free_line;
    xfer.reads = 0;
    xfer.freed = 1'b0;
    xfer.write_seq = write_accepts;
    xfer.fwd_before = fwd_accepts;
    for (int beat = 0; beat < 2; beat++) begin
      xfer.beat_flit[beat] = '0;
      xfer.beat_flit[beat].op = is_write ? FDAT_WRITE_DATA : FDAT_SNP_RESP_DATA;
      xfer.beat_flit[beat].txn = txn;
      xfer.beat_flit[beat].state = state;
      xfer.beat_flit[beat].data_valid = data_valid;
      xfer.beat_flit[beat].beat = beat[0];
      if (read_line) begin
        xfer.beat_flit[beat].data   = line_data[line][beat];
        xfer.beat_flit[beat].poison = line_poison[line][beat];
      end else begin
        xfer.beat_flit[beat].poison = poison_all ? '1 : '0;
      end
    end
    key = xfer_key(xfer.beat_flit[0].op, txn);
    if (xfers.exists(key)) fail("testbench reused a live transfer id");
    xfers[key] = xfer;
    if (pool_line) line_xfer[line] = key;
  endfunction

  function automatic int unsigned take_pool_line();
    int unsigned line;
    line = pool_free.pop_front();
    for (int beat = 0; beat < 2; beat++) begin
      line_data[line][beat] = random_beat();
      for (int word = 0; word < WORDS_PER_BEAT; word++) line_poison[line][beat][word] = chance(5);
    end
    return line;
  endfunction

  // OUTPUT CHECKS AND MODEL UPDATES FOR ONE CYCLE
  function automatic int unsigned starve_limit_now();
    return (i_cfg.starve_limit == '0) ? 1 : 32'(i_cfg.starve_limit);
  endfunction

  // A TXRSP flit other than a directory answer waits from its first offer
  // with the link enabled until it shows on the pins.
  function automatic bit withhold_condition();
    int unsigned limit;
    limit = starve_limit_now();
    if (i_dir_starve != '0) return 1'b1;
    if (i_snp_rsp_valid && !i_snp_rsp.from_dir && cycle - fwd_start >= limit) return 1'b1;
    if (i_trk_ack_valid && cycle - ack_start >= limit) return 1'b1;
    foreach (nondir_pool[index]) begin
      if (cycle - nondir_pool[index].start >= limit) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void update_snp_credits();
    bit drained;
    bit dropped;
    if (!fwd_pending_prev) fwd_start = cycle;
    if (!ack_pending_prev) ack_start = cycle;
    withhold_now = withhold_condition();
    drained = o_snp_req_valid && i_snp_req_ready;
    dropped = i_rxsnp_valid && even_fsnp(i_rxsnp) != i_rxsnp.parity;
    snp_give_due = snp_enabled && snp_owed > 0 && !withhold_now;
    snp_owed = snp_owed - 32'(snp_give_due) + 32'(drained) + 32'(dropped);
    fwd_pending_prev = snp_enabled && i_snp_rsp_valid && !i_snp_rsp.from_dir && !o_snp_rsp_ready;
    ack_pending_prev = snp_enabled && i_trk_ack_valid && !o_trk_ack_ready;
    if (!snp_enabled && i_init_done) enable_cycle = cycle + 1;
    snp_enabled |= i_init_done;
  endfunction

  function automatic void observe();
    int unsigned held_rsp;

    // Exact RXSNP credit returns and poison events
    if (o_rxsnp_lcrd != snp_give_due) begin
      fail($sformatf("RXSNP credit %0d, the model expects %0d", o_rxsnp_lcrd, snp_give_due));
    end
    // No snoop answer here carries a fence stamp, so no write is reported performed.
    if (o_fence_perf_valid) fail("performed write reported without a stamp");
    // A poisoned flit on each of RXRSP and RXDAT in one cycle gives two events in a row.
    poison_due = poison_arrived > 0 || poison_waiting > 0;
    if (o_evt_poison != poison_due) begin
      fail($sformatf("poison event %0d, the model expects %0d", o_evt_poison, poison_due));
    end
    poison_waiting = poison_waiting + poison_arrived - 32'(poison_due);
    poison_arrived = 0;
    if (i_rxdat_valid && even_fdat_hdr(i_rxdat) == i_rxdat.hdr_parity && i_rxdat.poison != '0) begin
      poison_arrived++;
    end
    if (i_rxrsp_valid && even_frxrsp(i_rxrsp) == i_rxrsp.parity && i_rxrsp.result_poison) begin
      poison_arrived++;
      count_rsp_poison_flits++;
    end
    count_poison_flits += poison_arrived;

    // Nothing is taken or sent before the link is enabled
    if (!snp_enabled && (o_trk_txreq_ready || o_trk_ack_ready || o_trk_wdata_ready
                         || o_snp_rsp_ready || o_snp_dat_ready)) begin
      fail("a request is taken before initialisation finished");
    end
    if (!snp_enabled && (o_txreq_valid || o_txrsp_valid || o_txdat_valid)) begin
      fail("a TX flit is sent before initialisation finished");
    end

    // TX credits: a flit needs a credit granted in an earlier cycle
    held_rsp = lcrd_total[1] - flit_total[1] - 32'(o_txrsp_valid);
    flit_total[0] += 32'(o_txreq_valid);
    flit_total[1] += 32'(o_txrsp_valid);
    flit_total[2] += 32'(o_txdat_valid);
    for (int channel = 0; channel < 3; channel++) begin
      if (flit_total[channel] > lcrd_total[channel]) begin
        fail($sformatf("TX channel %0d sent more flits than it had credits", channel));
      end
    end

    check_txreq();
    check_txrsp();
    check_txdat();
    if (o_txreq_valid) home_answers(o_txreq);

    // Directory answers own TXRSP while a credit is held
    dir_due = 1'b0;
    if (snp_enabled && i_snp_rsp_valid && i_snp_rsp.from_dir && held_rsp > 0 && !o_snp_rsp_ready)
    begin
      fail("directory answer refused although a TXRSP credit was held");
    end
    update_snp_credits();
    lcrd_total[0] += 32'(i_txreq_lcrd);
    lcrd_total[1] += 32'(i_txrsp_lcrd);
    lcrd_total[2] += 32'(i_txdat_lcrd);

    // RX credits
    if (o_rxsnp_lcrd) begin
      snp_credits++;
      rx_lcrd_seen[0]++;
    end
    if (o_rxrsp_lcrd) begin
      rsp_credits++;
      rx_lcrd_seen[1]++;
    end
    if (o_rxdat_lcrd) begin
      dat_credits++;
      rx_lcrd_seen[2]++;
    end
    if (!i_init_done && (o_rxsnp_lcrd || o_rxrsp_lcrd || o_rxdat_lcrd)) begin
      fail("RX credit given before initialisation finished");
    end
    if (snp_credits + snp_in_port > RXSNP_CREDITS) fail("RXSNP credits exceed the buffer");
    if (rsp_credits > RXRSP_CREDITS) fail("RXRSP credits exceed the buffer");
    if (dat_credits > RXDAT_CREDITS) fail("RXDAT credits exceed the buffer");

    // Snoop requests: a waiting snoop is offered in the cycle after it arrives
    if (snp_in_port > 0 && !o_snp_req_valid) fail("snoop in the port but not offered");
    if (o_snp_req_valid && i_snp_req_ready) begin
      snp_req_t expected;
      if (expect_snp.size() == 0) begin
        fail("unexpected snoop request");
      end else begin
        expected = expect_snp.pop_front();
        if (o_snp_req != expected) fail($sformatf("snoop %p, expected %p", o_snp_req, expected));
      end
      snp_in_port--;
      if (snoop_responds) plan_snoop_answer(o_snp_req);
    end
    if (i_rxsnp_valid && even_fsnp(i_rxsnp) == i_rxsnp.parity) snp_in_port++;

    // Responses to the tracker
    if (o_trk_rxrsp_valid) begin
      trk_rxrsp_t expected;
      if (expect_rxrsp.size() == 0) begin
        fail($sformatf("unexpected tracker response %p", o_trk_rxrsp));
      end else begin
        expected = expect_rxrsp.pop_front();
        if (o_trk_rxrsp != expected) begin
          fail($sformatf("tracker response %p, expected %p", o_trk_rxrsp, expected));
        end
        tracker_takes_rsp(o_trk_rxrsp);
      end
    end

    if (o_trk_reissue_valid) begin
      if (expect_reissue.size() == 0) begin
        fail("unexpected reissue");
      end else begin
        int unsigned expected;
        expected = expect_reissue.pop_front();
        if (32'(o_trk_reissue_entry) != expected) begin
          fail($sformatf("reissue of entry %0d, expected %0d", o_trk_reissue_entry, expected));
        end
        if (entry_state[o_trk_reissue_entry] != ENTRY_HELD) fail("reissue of an entry not held");
        count_reissue++;
        entry_req[o_trk_reissue_entry].reissue = 1'b1;
        entry_state[o_trk_reissue_entry] = ENTRY_QUEUED;
        txreq_queue.push_back(entry_req[o_trk_reissue_entry]);
      end
    end

    // Line buffer write port: fill data
    if (o_lb_wr_valid && i_lb_wr_ready) begin
      int unsigned line;
      line = 32'(o_lb_wr.line);
      if (line >= NUM_USED_ENTRIES || entry_state[line] != ENTRY_SENT || !is_read(
              entry_req[line].op
          )) begin
        fail($sformatf("fill write to line %0d that no read is waiting on", line));
      end else begin
        line_data[line][o_lb_wr.beat]   = o_lb_wr.data;
        line_poison[line][o_lb_wr.beat] = o_lb_wr.poison;
      end
    end

    // The first beat of each fill is reported once, before the fill itself.
    if (o_trk_first_valid) begin
      int unsigned entry;
      entry = 32'(o_trk_first_entry);
      if (entry >= NUM_USED_ENTRIES || entry_state[entry] != ENTRY_SENT
          || fill[entry].beats_sent == 0 || first_seen[entry]) begin
        fail($sformatf("first beat reported for entry %0d out of turn", entry));
      end
      if (entry < NUM_USED_ENTRIES) first_seen[entry] = 1'b1;
    end

    if (o_trk_rxdat_valid) begin
      int unsigned entry;
      bit poisoned;
      entry = 32'(o_trk_rxdat.entry);
      if (entry >= NUM_USED_ENTRIES || entry_state[entry] != ENTRY_SENT
          || fill[entry].beats_sent != 2) begin
        fail($sformatf("fill done for entry %0d that has not received its data", entry));
      end else begin
        poisoned = 1'b0;
        for (int beat = 0; beat < 2; beat++) begin
          if (line_data[entry][beat] != fill[entry].data[beat])
            fail("fill data differs from CompData");
          if (line_poison[entry][beat] != fill[entry].poison[beat]) fail("fill poison differs");
          poisoned |= fill[entry].poison[beat] != '0;
        end
        if (o_trk_rxdat.dbid != fill[entry].dbid || o_trk_rxdat.state != fill[entry].state
            || o_trk_rxdat.poisoned != poisoned) begin
          fail($sformatf("fill report %p mismatches", o_trk_rxdat));
        end
        if (!first_seen[entry]) fail($sformatf("fill of entry %0d without its first beat", entry));
        first_seen[entry] = 1'b0;
        entry_state[entry] = ENTRY_ACK;
        entry_dbid[entry]  = o_trk_rxdat.dbid;
        ack_queue.push_back(entry);
      end
    end

    // Line buffer read and free ports: data lines
    if (rdata_due) rdata_due = 1'b0;
    if (o_lb_rd_valid && i_lb_rd_ready) begin
      int key;
      key = line_xfer[o_lb_rd.line];
      if (key < 0 || !xfers.exists(key) || !xfers[key].read_line || xfers[key].freed) begin
        fail($sformatf("read of line %0d that no transfer owns", o_lb_rd.line));
      end else begin
        xfers[key].reads++;
      end
      rdata_due  = 1'b1;
      rdata_addr = o_lb_rd;
    end
    if (o_lb_free_valid) begin
      int key;
      key = line_xfer[o_lb_free_line];
      if (key < 0 || !xfers.exists(key) || !xfers[key].free_line || xfers[key].freed) begin
        fail($sformatf("free of line %0d not asked for", o_lb_free_line));
      end else if (xfers[key].read_line && xfers[key].reads != 2) begin
        fail("line freed before both beats were read");
      end else begin
        xfers[key].freed = 1'b1;
      end
    end

    // Errors and events
    if (o_err.valid) begin
      if (o_err.unit != UNIT_FABRIC) fail("error record names another unit");
      case (o_err.err)
        ERR_HDR_PARITY: begin
          int where[$];
          seen_hdr_errors++;
          where = hdr_syndromes.find_first_index(item) with (item == 32'(o_err.syndrome));
          if (where.size() == 0) begin
            fail($sformatf("header parity record syndrome %h matches no flit sent", o_err.syndrome));
          end else begin
            hdr_syndromes.delete(where[0]);
          end
          if (o_err.addr != '0) fail($sformatf("header parity record address %h", o_err.addr));
        end
        ERR_DATA_PARITY: seen_word_errors++;
        ERR_UNKNOWN_ID: begin
          int where[$];
          seen_id_errors++;
          where = id_syndromes.find_first_index(item) with (item == 32'(o_err.syndrome));
          if (where.size() == 0) begin
            fail($sformatf("unknown-id record syndrome %h matches no flit sent", o_err.syndrome));
          end else begin
            id_syndromes.delete(where[0]);
          end
          if (o_err.addr != '0) fail($sformatf("unknown-id record address %h", o_err.addr));
        end
        ERR_POISON: begin
          seen_poison_records++;
          if (o_err.syndrome[5:4] == 2'd1) begin
            seen_rsp_poison_records++;
            if (o_err.syndrome[3:0] != 4'b0001 || o_err.addr != '0) begin
              fail($sformatf("RXRSP poison record syndrome %h address %h", o_err.syndrome,
                             o_err.addr));
            end
          end else if (o_err.syndrome[5:4] != 2'd0 || o_err.syndrome[3:0] == '0) begin
            fail($sformatf("poison record syndrome %h", o_err.syndrome));
          end
        end
        default: fail($sformatf("unexpected error type %0d", o_err.err));
      endcase
    end
    // Poison of a beat with a parity error comes beside that error, in the same cycle
    if (o_err_pair.valid) begin
      seen_poison_records++;
      if (!o_err.valid || o_err.err != ERR_DATA_PARITY || o_err_pair.err != ERR_POISON
          || o_err_pair.addr != o_err.addr) begin
        fail("paired poison record without the data parity record of its beat");
      end
      if (o_err_pair.syndrome[5:4] != 2'd0 || o_err_pair.syndrome[3:0] == '0) begin
        fail($sformatf("paired poison record syndrome %h", o_err_pair.syndrome));
      end
    end
    seen_parity_events += 32'(o_evt_parity);
  endfunction

  function automatic void plan_snoop_answer(snp_req_t snoop);
    int unsigned kind;
    int unsigned due;
    due  = cycle + $urandom_range(8, 1);
    kind = $urandom_range(3, 0);
    if (kind >= 2 && pool_free.size() > 0) begin
      snp_dat_item_t item;
      item.time_due = due;
      item.dat.txn = snoop.txn;
      item.dat.state = chance(50) ? GS_S : GS_I;
      item.dat.poison_all = chance(10);
      item.dat.line = line_id_t'(take_pool_line());
      item.dat.free_line = chance(70);
      line_xfer[item.dat.line] = -2;
      snp_dat_plan.push_back(item);
    end else begin
      snp_rsp_item_t item;
      item.time_due = due;
      item.rsp.txn = snoop.txn;
      item.rsp.state = chance(50) ? GS_S : GS_I;
      item.rsp.from_dir = kind < 2 || chance(50);
      snp_rsp_plan.push_back(item);
    end
  endfunction

  function automatic void tracker_takes_rsp(trk_rxrsp_t rsp);
    int unsigned entry;
    entry = 32'(rsp.entry);
    if (rsp.op > FRXRSP_PCRD_GRANT) return;  // reported by the tracker
    if (entry_state[entry] != ENTRY_SENT) begin
      fail($sformatf("response for entry %0d that has no request at the home", entry));
      return;
    end
    case (rsp.op)
      FRXRSP_RETRY_ACK: entry_state[entry] = ENTRY_HELD;
      FRXRSP_DBID_RESP: begin
        entry_state[entry] = ENTRY_WDATA;
        entry_dbid[entry]  = rsp.dbid;
        wdata_wait.push_back(entry);
      end
      default: entry_state[entry] = ENTRY_FREE;
    endcase
  endfunction

  // INPUT HANDSHAKES OF THE CYCLE
  function automatic void accept_inputs();
    bit write_taken;
    bit snp_taken;
    int unsigned writes_at_start;
    int unsigned fwds_at_start;
    writes_at_start = write_accepts;
    fwds_at_start   = fwd_accepts;
    if (i_trk_txreq_valid && o_trk_txreq_ready) begin
      freq_t flit;
      pcrd_type_e pcrd;
      int unsigned entry;
      entry = 32'(i_trk_txreq.entry);
      pcrd = type_of_op(i_trk_txreq.op);
      flit = '0;
      flit.op = i_trk_txreq.op;
      flit.txn = fab_txn_t'(i_trk_txreq.entry);
      flit.addr = i_trk_txreq.addr;
      flit.aop = i_trk_txreq.aop;
      flit.asize = i_trk_txreq.asize;
      flit.operand = i_trk_txreq.operand;
      flit.compare = i_trk_txreq.compare;
      if (i_trk_txreq.reissue) begin
        flit.allow_retry = 1'b0;
      end else if (banked[pcrd] > 0) begin
        banked[pcrd]--;
        count_banked_spent++;
        flit.allow_retry = 1'b0;
      end else begin
        flit.allow_retry = 1'b1;
      end
      expect_txreq.push_back(flit);
      entry_state[entry] = ENTRY_SENT;
    end

    if (i_trk_ack_valid && o_trk_ack_ready) begin
      nondir_t item;
      int unsigned tag;
      tag = ack_queue.pop_front();
      item.flit = '0;
      item.flit.op = FTXRSP_COMP_ACK;
      item.flit.txn = i_trk_ack_dbid;
      item.flit.state = GS_I;
      item.flit.parity = ^{item.flit.op, item.flit.txn, item.flit.state};
      item.is_fwd = 1'b0;
      item.writes_before = 0;
      item.fwd_seq = 0;
      item.start = ack_start;
      item.entry = tag < NUM_TRACKERS ? tag : UNKNOWN_ENTRY;
      if (32'(i_trk_ack_entry) != item.entry) fail("testbench drove the wrong CompAck entry");
      nondir_pool.push_back(item);
      if (tag < NUM_TRACKERS) entry_state[tag] = ENTRY_ACK_OUT;
    end

    // TXDAT fairness: a waiting source is passed over at most once
    write_taken = i_trk_wdata_valid && o_trk_wdata_ready;
    snp_taken   = i_snp_dat_valid && o_snp_dat_ready;
    if (write_taken && snp_taken) fail("two TXDAT transfers accepted in one cycle");
    if (write_taken) write_passed = 0;
    if (snp_taken) snp_passed = 0;
    if (write_taken && i_snp_dat_valid) snp_passed++;
    if (snp_taken && i_trk_wdata_valid) write_passed++;
    if (!i_trk_wdata_valid) write_passed = 0;
    if (!i_snp_dat_valid) snp_passed = 0;
    if (write_passed > 1 || snp_passed > 1) fail("TXDAT arbitration passed over a source twice");

    if (i_snp_rsp_valid && o_snp_rsp_ready) begin
      ftxrsp_t flit;
      flit = '0;
      flit.op = FTXRSP_SNP_RESP;
      flit.txn = i_snp_rsp.txn;
      flit.state = i_snp_rsp.state;
      flit.parity = ^{flit.op, flit.txn, flit.state};
      if (i_snp_rsp.from_dir) begin
        dir_due  = 1'b1;
        dir_flit = flit;
        count_dir_fast++;
      end else begin
        nondir_t item;
        item.flit = flit;
        item.is_fwd = 1'b1;
        item.writes_before = writes_at_start;
        item.fwd_seq = fwd_accepts;
        item.start = fwd_start;
        nondir_pool.push_back(item);
        fwd_accepts++;
      end
    end

    if (i_snp_dat_valid && o_snp_dat_ready) begin
      add_xfer(1'b0, i_snp_dat.txn, i_snp_dat.state, 32'(i_snp_dat.line), !i_snp_dat.poison_all,
               1'b1, i_snp_dat.poison_all, i_snp_dat.free_line, 1'b1);
    end

    if (i_trk_wdata_valid && o_trk_wdata_ready) begin
      add_xfer(1'b1, i_trk_wdata.dbid, GS_I, 32'(i_trk_wdata.line), i_trk_wdata.data_valid,
               i_trk_wdata.data_valid, 1'b0, i_trk_wdata.free_line, 1'b1);
      xfers[xfer_key(FDAT_WRITE_DATA, i_trk_wdata.dbid)].fwd_before = fwds_at_start;
      write_accepts++;
    end
  endfunction

  // NEXT-CYCLE INPUTS
  int unsigned ack_percent = 70;
  int unsigned snp_percent = 40;
  bit          txreq_next_valid;
  trk_txreq_t  txreq_next;

  function automatic bit new_request_blocked(pcrd_type_e pcrd);
    return cycle < last_grant[pcrd] + 10;
  endfunction

  function automatic void drive_tracker(bit generate_new);
    // New requests
    if (generate_new && chance(35)) begin
      int unsigned entry;
      entry = $urandom_range(NUM_USED_ENTRIES - 1, 0);
      if (entry_state[entry] == ENTRY_FREE) begin
        trk_txreq_t req;
        req.op = freq_op_e'($urandom_range(5, 0));
        req.entry = trk_id_t'(entry);
        req.addr = addr_t'(random64());
        req.reissue = 1'b0;
        req.aop = atomic_op_e'($urandom_range(9, 0));
        req.asize = atomic_size_e'($urandom_range(1, 0));
        req.operand = random64();
        req.compare = random64();
        entry_req[entry] = req;
        entry_state[entry] = ENTRY_QUEUED;
        txreq_queue.push_back(req);
      end
    end

    // TXREQ presentation
    if (!i_trk_txreq_valid || o_trk_txreq_ready) begin
      int pick;
      pick = -1;
      foreach (txreq_queue[index]) begin
        if (pick < 0 && (txreq_queue[index].reissue || !new_request_blocked(
                type_of_op(txreq_queue[index].op)
            ))) begin
          pick = index;
        end
      end
      if (pick >= 0 && chance(80)) begin
        txreq_next_valid = 1'b1;
        txreq_next = txreq_queue[pick];
        txreq_queue.delete(pick);
      end else begin
        txreq_next_valid = 1'b0;
      end
      i_trk_txreq_valid <= txreq_next_valid;
      i_trk_txreq <= txreq_next;
    end

    // CompAck
    if (!i_trk_ack_valid || o_trk_ack_ready) begin
      if (ack_queue.size() > 0 && chance(ack_percent)) begin
        int unsigned tag;
        tag = ack_queue[0];
        i_trk_ack_valid <= 1'b1;
        i_trk_ack_dbid  <= tag < NUM_TRACKERS ? entry_dbid[tag] : fab_txn_t'(tag - NUM_TRACKERS);
        i_trk_ack_entry <= trk_id_t'(tag < NUM_TRACKERS ? tag : UNKNOWN_ENTRY);
      end else begin
        i_trk_ack_valid <= 1'b0;
      end
    end

    // Write data waits for a data line
    while (wdata_wait.size() > 0 && pool_free.size() > 0) begin
      fab_wdata_t  wdata;
      int unsigned entry;
      entry = wdata_wait.pop_front();
      wdata.dbid = entry_dbid[entry];
      wdata.line = line_id_t'(take_pool_line());
      wdata.data_valid = chance(85);
      wdata.free_line = chance(70);
      line_xfer[wdata.line] = -2;
      wdata_queue.push_back(wdata);
      entry_state[entry] = ENTRY_FREE;
    end
    if (!i_trk_wdata_valid || o_trk_wdata_ready) begin
      if (wdata_queue.size() > 0 && chance(70)) begin
        i_trk_wdata_valid <= 1'b1;
        i_trk_wdata <= wdata_queue.pop_front();
      end else begin
        i_trk_wdata_valid <= 1'b0;
      end
    end
  endfunction

  function automatic void drive_snoop_engine();
    i_snp_req_ready <= chance(snp_req_ready_percent);
    if (!i_snp_rsp_valid || o_snp_rsp_ready) begin
      if (snp_rsp_plan.size() > 0 && snp_rsp_plan[0].time_due <= cycle) begin
        i_snp_rsp_valid <= 1'b1;
        i_snp_rsp <= snp_rsp_plan.pop_front().rsp;
      end else begin
        i_snp_rsp_valid <= 1'b0;
      end
    end
    if (!i_snp_dat_valid || o_snp_dat_ready) begin
      if (snp_dat_plan.size() > 0 && snp_dat_plan[0].time_due <= cycle) begin
        i_snp_dat_valid <= 1'b1;
        i_snp_dat <= snp_dat_plan.pop_front().dat;
      end else begin
        i_snp_dat_valid <= 1'b0;
      end
    end
  endfunction

  function automatic void drive_line_buffer();
    i_lb_wr_ready <= chance(75);
    i_lb_rd_ready <= chance(75);
    i_lb_rdata_valid <= rdata_due;
    if (rdata_due) begin
      i_lb_rdata.data   <= line_data[rdata_addr.line][rdata_addr.beat];
      i_lb_rdata.poison <= line_poison[rdata_addr.line][rdata_addr.beat];
    end else begin
      i_lb_rdata <= 'x;
    end
  endfunction

  function automatic void drive_tx_credits(bit txrsp_credits);
    int unsigned percent[3];
    percent[0] = lcrd_percent;
    percent[1] = txrsp_credits ? lcrd_percent : 0;
    percent[2] = lcrd_percent;
    i_txreq_lcrd <= (lcrd_total[0] - flit_total[0] < TX_CREDIT_MAX) && chance(percent[0]);
    i_txrsp_lcrd <= (lcrd_total[1] - flit_total[1] < TX_CREDIT_MAX) && chance(percent[1]);
    i_txdat_lcrd <= (lcrd_total[2] - flit_total[2] < TX_CREDIT_MAX) && chance(percent[2]);
  endfunction

  function automatic void drive_home(bit allow_snoops, bit allow_junk);
    bit tracker_new[3];
    for (int pcrd = 0; pcrd < 3; pcrd++) tracker_new[pcrd] = 1'b0;
    if (txreq_next_valid && !txreq_next.reissue) tracker_new[type_of_op(txreq_next.op)] = 1'b1;
    foreach (txreq_queue[index]) begin
      if (!txreq_queue[index].reissue) tracker_new[type_of_op(txreq_queue[index].op)] = 1'b1;
    end

    // RXSNP
    i_rxsnp_valid <= 1'b0;
    if (allow_snoops && snp_credits > 0 && chance(snp_percent)) begin
      fsnp_t flit;
      flit.op = fsnp_op_e'($urandom_range(2, 0));
      flit.txn = fab_txn_t'(next_snp_txn);
      flit.granule = granule_t'(random64());
      flit.parity = even_fsnp(flit);
      next_snp_txn++;
      if (allow_junk && chance(3)) begin
        flit.parity = !flit.parity;
        expect_hdr_errors++;
        hdr_syndromes.push_back(32'(RX_CHAN_SNP));
      end else begin
        snp_req_t req;
        req.op = flit.op;
        req.txn = flit.txn;
        req.granule = flit.granule;
        expect_snp.push_back(req);
      end
      snp_credits--;
      i_rxsnp_valid <= 1'b1;
      i_rxsnp <= flit;
    end

    // Unplanned grants bank a credit, and junk flits test the checks
    if (allow_junk && chance(1)) begin
      rsp_item_t item;
      item.time_due = cycle;
      item.flit = '0;
      item.flit.op = FRXRSP_PCRD_GRANT;
      item.flit.pcrd_type = pcrd_type_e'($urandom_range(2, 0));
      item.kind = 3;
      rsp_plan.push_back(item);
    end
    if (allow_junk && chance(1)) begin
      rsp_item_t item;
      item.time_due = cycle;
      item.flit = '0;
      item.flit.op = FRXRSP_COMP;
      item.flit.txn = alias_of_waiting_read();
      item.kind = chance(50) ? 1 : 2;
      rsp_plan.push_back(item);
    end
    if (allow_junk && chance(1)) begin
      dat_item_t item;
      item.time_due = cycle;
      item.flit = '0;
      item.flit.op = FDAT_COMP_DATA;
      item.flit.txn = chance(50) ? fab_txn_t'(UNKNOWN_ENTRY) : alias_of_waiting_read();
      item.flit.data = random_beat();
      item.kind = chance(50) ? 1 : 2;
      dat_plan.push_back(item);
    end

    // RXRSP
    i_rxrsp_valid <= 1'b0;
    if (rsp_credits > 0 && chance(70)) begin
      int pick;
      pick = -1;
      foreach (rsp_plan[index]) begin
        if (pick < 0 && rsp_plan[index].time_due <= cycle
            && !(junk_quiet && rsp_plan[index].kind inside {1, 2})
            && !(rsp_plan[index].flit.op == FRXRSP_PCRD_GRANT
                 && tracker_new[rsp_plan[index].flit.pcrd_type])) begin
          pick = index;
        end
      end
      if (pick >= 0) send_rsp(rsp_plan[pick]);
      if (pick >= 0) rsp_plan.delete(pick);
    end

    // RXDAT
    i_rxdat_valid <= 1'b0;
    if (dat_credits > 0 && chance(70)) begin
      int pick;
      pick = -1;
      foreach (dat_plan[index]) begin
        if (pick < 0 && dat_plan[index].time_due <= cycle
            && !(junk_quiet && dat_plan[index].kind inside {1, 2})) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        send_dat(dat_plan[pick]);
        dat_plan.delete(pick);
      end
    end
  endfunction

  // An id above the tracker range whose low bits name a read waiting for
  // data, so that only the range check can refuse it.
  function automatic fab_txn_t alias_of_waiting_read();
    int unsigned base;
    base = 64 * $urandom_range(3, 1);
    for (int entry = 0; entry < NUM_USED_ENTRIES; entry++) begin
      if (entry_state[entry] == ENTRY_SENT && is_read(entry_req[entry].op)) begin
        return fab_txn_t'(base + entry);
      end
    end
    return fab_txn_t'(base + $urandom_range(62, 0));
  endfunction

  function automatic void send_rsp(rsp_item_t item);
    frxrsp_t flit;
    trk_rxrsp_t expected;
    pcrd_type_e pcrd;
    flit = item.flit;
    flit.parity = even_frxrsp(flit);
    pcrd = flit.pcrd_type;
    rsp_credits--;
    case (item.kind)
      1: begin
        flit.parity = !flit.parity;
        expect_hdr_errors++;
        hdr_syndromes.push_back(32'(RX_CHAN_RSP));
      end
      2: begin
        expect_id_errors++;
        id_syndromes.push_back(32'(flit.txn) | (32'(flit.op) << 8) | (1 << 12));
      end
      default: begin
        if (flit.op == FRXRSP_PCRD_GRANT) begin
          last_grant[pcrd] = cycle + 1;
          if (retry_queue[pcrd].size() > 0) begin
            expect_reissue.push_back(retry_queue[pcrd].pop_front());
          end else begin
            banked[pcrd]++;
            count_grant_banked++;
          end
        end else begin
          expected.op = flit.op;
          expected.entry = trk_id_t'(flit.txn);
          expected.dbid = flit.dbid;
          expected.pcrd_type = flit.pcrd_type;
          expected.result = flit.result;
          expected.result_poison = flit.result_poison;
          expect_rxrsp.push_back(expected);
          if (flit.op == FRXRSP_RETRY_ACK) begin
            rsp_item_t grant;
            count_retry++;
            retry_queue[pcrd].push_back(32'(flit.txn));
            grant.time_due = cycle + $urandom_range(40, 3);
            grant.flit = '0;
            grant.flit.op = FRXRSP_PCRD_GRANT;
            grant.flit.pcrd_type = pcrd;
            grant.kind = 3;
            rsp_plan.push_back(grant);
          end
        end
      end
    endcase
    i_rxrsp_valid <= 1'b1;
    i_rxrsp <= flit;
  endfunction

  function automatic void send_dat(dat_item_t item);
    fdat_t flit;
    int unsigned entry;
    flit = item.flit;
    flit.hdr_parity = even_fdat_hdr(flit);
    flit.data_parity = even_words(flit.data);
    dat_credits--;
    entry = 32'(flit.txn);
    case (item.kind)
      1: begin
        flit.hdr_parity = !flit.hdr_parity;
        expect_hdr_errors++;
        hdr_syndromes.push_back(32'(RX_CHAN_DAT));
      end
      2: begin
        expect_id_errors++;
        id_syndromes.push_back(32'(flit.txn) | (32'(flit.op) << 8) | (2 << 12));
      end
      default: begin
        beat_poison_t bad;
        bad = '0;
        if (item.kind == 3 && !junk_quiet) begin
          int unsigned bit_index;
          bit_index = $urandom_range(DATA_W - 1, 0);
          flit.data[bit_index] = !flit.data[bit_index];
          bad[bit_index/WORD_W] = 1'b1;
          expect_word_errors++;
        end
        fill[entry].data[flit.beat]   = flit.data;
        fill[entry].poison[flit.beat] = flit.poison | bad;
        fill[entry].beats_sent++;
      end
    endcase
    i_rxdat_valid <= 1'b1;
    i_rxdat <= flit;
  endfunction

  // MAIN LOOP
  function automatic void reset_models();
    for (int entry = 0; entry < NUM_TRACKERS; entry++) entry_state[entry] = ENTRY_FREE;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) first_seen[entry] = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) line_xfer[line] = -1;
    pool_free.delete();
    for (int line = POOL_FIRST; line < NUM_LINES; line++) pool_free.push_back(line);
    for (int pcrd = 0; pcrd < 3; pcrd++) begin
      retry_queue[pcrd].delete();
      banked[pcrd] = 0;
      last_grant[pcrd] = 0;
    end
    for (int channel = 0; channel < 3; channel++) begin
      lcrd_total[channel]   = 0;
      flit_total[channel]   = 0;
      rx_lcrd_seen[channel] = 0;
    end
    txreq_queue.delete();
    ack_queue.delete();
    wdata_queue.delete();
    wdata_wait.delete();
    expect_reissue.delete();
    rsp_plan.delete();
    dat_plan.delete();
    expect_rxrsp.delete();
    expect_snp.delete();
    expect_txreq.delete();
    snp_rsp_plan.delete();
    snp_dat_plan.delete();
    nondir_pool.delete();
    xfers.delete();
    write_done.delete();
    fwd_seen.delete();
    snp_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    snp_in_port = 0;
    write_accepts = 0;
    fwd_accepts = 0;
    first_open_write = 0;
    first_open_fwd = 0;
    snp_passed = 0;
    write_passed = 0;
    dir_due = 1'b0;
    rdata_due = 1'b0;
    txreq_next_valid = 1'b0;
    snp_owed = RXSNP_CREDITS;
    snp_give_due = 1'b0;
    snp_enabled = 1'b0;
    enable_cycle = 0;
    fwd_pending_prev = 1'b0;
    ack_pending_prev = 1'b0;
    poison_due = 1'b0;
    poison_arrived = 0;
    poison_waiting = 0;
    junk_quiet = 1'b0;
  endfunction

  function automatic bit quiet();
    bit busy;
    busy = txreq_queue.size() > 0 || ack_queue.size() > 0 || wdata_queue.size() > 0
        || wdata_wait.size() > 0 || rsp_plan.size() > 0 || dat_plan.size() > 0
        || expect_rxrsp.size() > 0 || expect_snp.size() > 0 || expect_txreq.size() > 0
        || nondir_pool.size() > 0 || xfers.size() > 0 || snp_rsp_plan.size() > 0
        || snp_dat_plan.size() > 0 || expect_reissue.size() > 0 || i_trk_txreq_valid
        || i_trk_ack_valid || i_trk_wdata_valid || i_snp_rsp_valid || i_snp_dat_valid;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) busy |= entry_state[entry] != ENTRY_FREE;
    return !busy;
  endfunction

  function automatic void check_rx_credits(int unsigned snp_expected, string when);
    if (snp_credits != snp_expected) begin
      fail($sformatf(
           "%s: home holds %0d RXSNP credits, expected %0d", when, snp_credits, snp_expected));
    end
    if (rsp_credits != RXRSP_CREDITS) begin
      fail($sformatf(
           "%s: home holds %0d RXRSP credits, expected %0d", when, rsp_credits, RXRSP_CREDITS));
    end
    if (dat_credits != RXDAT_CREDITS) begin
      fail($sformatf(
           "%s: home holds %0d RXDAT credits, expected %0d", when, dat_credits, RXDAT_CREDITS));
    end
  endfunction

  function automatic void check_error_counts(string when);
    if (expect_hdr_errors != seen_hdr_errors) begin
      fail($sformatf(
           "%s: header parity errors %0d reported, %0d injected",
           when,
           seen_hdr_errors,
           expect_hdr_errors
           ));
    end
    if (expect_word_errors != seen_word_errors) begin
      fail($sformatf(
           "%s: data parity errors %0d reported, %0d injected",
           when,
           seen_word_errors,
           expect_word_errors
           ));
    end
    if (expect_id_errors != seen_id_errors) begin
      fail($sformatf(
           "%s: unknown id errors %0d reported, %0d sent", when, seen_id_errors, expect_id_errors));
    end
    if (seen_parity_events != expect_hdr_errors + expect_word_errors) begin
      fail($sformatf("%s: parity event count wrong", when));
    end
  endfunction

  function automatic void enter(phase_e next);
    phase = next;
    $display("cycle %0d: phase %s", cycle, next.name());
    phase_start = cycle;
    step = 0;
    step_start = cycle;
  endfunction

  // RESETS IN TRAFFIC
  localparam int unsigned NUM_RESETS = 3;
  localparam int unsigned QUIET_JUNK = 40;  // no error injected this long before a reset
  localparam logic [7:0] TRAFFIC_LIMITS[7] = '{0, 1, 2, 8, 16, 64, 255};

  int unsigned reset_at           [NUM_RESETS];
  int unsigned resets_done;
  int unsigned reset_end;
  int unsigned reset_edges;
  int unsigned init_delay;
  int unsigned traffic_end;
  bit          traffic_started;
  int unsigned first_taken;
  int unsigned count_first_access;

  localparam int unsigned FIRST_TXREQ = 0;
  localparam int unsigned FIRST_ACK = 1;
  localparam int unsigned FIRST_WDATA = 2;
  localparam int unsigned FIRST_DIR = 3;
  localparam int unsigned NUM_FIRST = 4;

  function automatic logic [511:0] random_wide();
    logic [511:0] bits;
    for (int word = 0; word < 16; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  function automatic void plan_resets();
    int unsigned slot;
    slot = traffic_cycles / (NUM_RESETS + 1);
    for (int index = 0; index < NUM_RESETS; index++) begin
      reset_at[index] = cycle + (index + 1) * slot - slot / 3 + $urandom_range(2 * slot / 3, 0);
    end
  endfunction

  // Once an edge has sampled the reset, nothing may leave the port
  function automatic void check_in_reset();
    if (reset_edges == 0) return;
    if (o_rxsnp_lcrd || o_rxrsp_lcrd || o_rxdat_lcrd) fail("RX credit during reset");
    if (o_txreq_valid || o_txrsp_valid || o_txdat_valid) fail("TX flit during reset");
    if (o_trk_txreq_ready || o_trk_ack_ready || o_trk_wdata_ready || o_snp_rsp_ready
        || o_snp_dat_ready) begin
      fail("a ready is high during reset");
    end
    if (o_snp_req_valid || o_trk_rxrsp_valid || o_trk_rxdat_valid || o_trk_reissue_valid
        || o_trk_acked_valid || o_lb_wr_valid || o_lb_rd_valid || o_lb_free_valid) begin
      fail("a valid toward another unit is high during reset");
    end
    if (o_err.valid || o_evt_parity || o_evt_poison) fail("error report during reset");
  endfunction

  // Every input is random while reset is low
  function automatic void drive_reset_noise();
    logic [511:0] bits;
    bits = random_wide();
    i_init_done <= bits[0];
    i_txreq_lcrd <= bits[1];
    i_txrsp_lcrd <= bits[2];
    i_txdat_lcrd <= bits[3];
    i_rxsnp_valid <= bits[4];
    i_rxrsp_valid <= bits[5];
    i_rxdat_valid <= bits[6];
    i_trk_txreq_valid <= bits[7];
    i_trk_ack_valid <= bits[8];
    i_trk_wdata_valid <= bits[9];
    i_snp_req_ready <= bits[10];
    i_snp_rsp_valid <= bits[11];
    i_snp_dat_valid <= bits[12];
    i_lb_wr_ready <= bits[13];
    i_lb_rd_ready <= bits[14];
    i_lb_rdata_valid <= bits[15];
    i_dir_starve <= bits[19:16];
    bits = random_wide();
    i_rxdat <= bits[$bits(fdat_t)-1:0];
    i_rxsnp <= bits[$bits(fdat_t)+:$bits(fsnp_t)];
    bits = random_wide();
    i_trk_txreq <= bits[$bits(trk_txreq_t)-1:0];
    i_rxrsp <= bits[$bits(trk_txreq_t)+:$bits(frxrsp_t)];
    bits = random_wide();
    i_lb_rdata <= bits[$bits(lb_rdata_t)-1:0];
    i_trk_wdata <= bits[$bits(lb_rdata_t)+:$bits(fab_wdata_t)];
    i_trk_ack_dbid <= bits[300+:$bits(fab_txn_t)];
    i_trk_ack_entry <= bits[310+:$bits(trk_id_t)];
    i_snp_rsp <= bits[320+:$bits(snp_txrsp_t)];
    i_snp_dat <= bits[360+:$bits(snp_txdat_t)];
  endfunction

  // A request, a CompAck, write data and a directory answer wait from the
  // first cycle after reset, and TX credits arrive from that cycle on. Each
  // must be taken in the first cycle the link is enabled.
  function automatic void drive_first_access();
    trk_txreq_t  req;
    fab_wdata_t  wdata;
    snp_txrsp_t  answer;
    int unsigned entry;
    int unsigned dbid;
    i_rxsnp_valid <= 1'b0;
    i_rxrsp_valid <= 1'b0;
    i_rxdat_valid <= 1'b0;
    i_snp_dat_valid <= 1'b0;
    i_snp_req_ready <= 1'b1;
    i_dir_starve <= '0;
    i_lb_wr_ready <= 1'b1;
    i_lb_rd_ready <= 1'b1;
    i_lb_rdata_valid <= 1'b0;
    i_init_done <= 1'b0;

    entry = $urandom_range(NUM_USED_ENTRIES - 1, 0);
    req.op = freq_op_e'($urandom_range(5, 0));
    req.entry = trk_id_t'(entry);
    req.addr = addr_t'(random64());
    req.reissue = 1'b0;
    req.aop = atomic_op_e'($urandom_range(9, 0));
    req.asize = atomic_size_e'($urandom_range(1, 0));
    req.operand = random64();
    req.compare = random64();
    entry_req[entry] = req;
    entry_state[entry] = ENTRY_QUEUED;
    txreq_next_valid = 1'b1;
    txreq_next = req;
    i_trk_txreq_valid <= 1'b1;
    i_trk_txreq <= req;

    dbid = $urandom_range(255, 0);
    ack_queue.push_back(NUM_TRACKERS + dbid);
    i_trk_ack_valid <= 1'b1;
    i_trk_ack_dbid  <= fab_txn_t'(dbid);
    i_trk_ack_entry <= trk_id_t'(UNKNOWN_ENTRY);

    wdata.dbid = fab_txn_t'($urandom());
    wdata.line = line_id_t'(take_pool_line());
    wdata.data_valid = 1'b1;
    wdata.free_line = 1'b1;
    line_xfer[wdata.line] = -2;
    i_trk_wdata_valid <= 1'b1;
    i_trk_wdata <= wdata;

    answer.txn = fab_txn_t'(next_snp_txn);
    answer.state = GS_I;
    answer.from_dir = 1'b1;
    next_snp_txn++;
    i_snp_rsp_valid <= 1'b1;
    i_snp_rsp <= answer;

    i_txreq_lcrd <= 1'b1;
    i_txrsp_lcrd <= 1'b1;
    i_txdat_lcrd <= 1'b1;
    first_taken = 0;
  endfunction

  function automatic void first_access_taken(int unsigned which, bit taken, string what);
    if (!taken) return;
    if (cycle != enable_cycle) begin
      fail($sformatf(
           "first %s after reset taken in cycle %0d, the link is enabled in %0d",
           what,
           cycle,
           enable_cycle
           ));
    end
    first_taken |= 1 << which;
  endfunction

  function automatic void hold_first_access();
    bit txreq_taken;
    bit ack_taken;
    bit wdata_taken;
    bit dir_taken;
    txreq_taken = i_trk_txreq_valid && o_trk_txreq_ready;
    ack_taken   = i_trk_ack_valid && o_trk_ack_ready;
    wdata_taken = i_trk_wdata_valid && o_trk_wdata_ready;
    dir_taken   = i_snp_rsp_valid && o_snp_rsp_ready;
    first_access_taken(FIRST_TXREQ, txreq_taken, "request");
    first_access_taken(FIRST_ACK, ack_taken, "CompAck");
    first_access_taken(FIRST_WDATA, wdata_taken, "write data");
    first_access_taken(FIRST_DIR, dir_taken, "directory answer");
    if (txreq_taken) begin
      i_trk_txreq_valid <= 1'b0;
      txreq_next_valid = 1'b0;
    end
    if (ack_taken) i_trk_ack_valid <= 1'b0;
    if (wdata_taken) i_trk_wdata_valid <= 1'b0;
    if (dir_taken) i_snp_rsp_valid <= 1'b0;
    i_txreq_lcrd <= cycle < phase_start + 3;
    i_txrsp_lcrd <= cycle < phase_start + 3;
    i_txdat_lcrd <= cycle < phase_start + 3;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 20000;
    if (!$value$plusargs("retry=%d", retry_percent)) retry_percent = 25;
    void'($urandom(seed));
    $display("fabric port test: seed %0d, %0d traffic cycles", seed, traffic_cycles);
    reset_models();
    phase = PHASE_RESET;
    cycle = 0;
    reset_end = 8;
    reset_edges = 0;
    resets_done = 0;
    traffic_started = 1'b0;
    count_first_access = 0;
    count_poison_flits = 0;
    seen_poison_records = 0;
    count_rsp_poison_flits = 0;
    seen_rsp_poison_records = 0;
    withhold_case = 0;
    for (int channel = 0; channel < 3; channel++) count_flits[channel] = 0;
    i_cfg = '0;
    i_cfg.starve_limit = 8'd16;
    i_init_done = 1'b0;
    i_txreq_lcrd = 1'b0;
    i_txrsp_lcrd = 1'b0;
    i_txdat_lcrd = 1'b0;
    i_rxsnp_valid = 1'b0;
    i_rxsnp = '0;
    i_rxrsp_valid = 1'b0;
    i_rxrsp = '0;
    i_rxdat_valid = 1'b0;
    i_rxdat = '0;
    i_trk_txreq_valid = 1'b0;
    i_trk_txreq = '0;
    i_trk_ack_valid = 1'b0;
    i_trk_ack_dbid = '0;
    i_trk_ack_entry = '0;
    i_trk_wdata_valid = 1'b0;
    i_trk_wdata = '0;
    i_snp_req_ready = 1'b0;
    i_snp_rsp_valid = 1'b0;
    i_snp_rsp = '0;
    i_snp_dat_valid = 1'b0;
    i_snp_dat = '0;
    i_dir_starve = '0;
    i_lb_wr_ready = 1'b0;
    i_lb_rd_ready = 1'b0;
    i_lb_rdata_valid = 1'b0;
    i_lb_rdata = '0;
    snoop_responds = 1'b1;
    snp_req_ready_percent = 80;
    lcrd_percent = 50;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: the test did not finish");

    if (phase == PHASE_RESET) begin
      check_in_reset();
      reset_edges++;
      if (cycle == reset_end) begin
        rst_n <= 1'b1;
        reset_models();
        init_delay = traffic_started ? $urandom_range(20, 0) : 20;
        enter(PHASE_INIT);
        drive_first_access();
      end else begin
        drive_reset_noise();
      end
    end else begin
      observe();
      accept_inputs();
    end

    case (phase)
      PHASE_INIT: begin
        if (cycle == phase_start + init_delay) i_init_done <= 1'b1;
        if (cycle > phase_start) hold_first_access();
        if (cycle == phase_start + init_delay + SETTLE) begin
          check_rx_credits(RXSNP_CREDITS, "after initialisation");
          if (rx_lcrd_seen[0] != RXSNP_CREDITS) fail("wrong number of RXSNP credits after init");
          if (first_taken != (1 << NUM_FIRST) - 1) begin
            fail($sformatf("first accesses after reset taken: mask %0b", first_taken));
          end
          count_first_access++;
          if (!traffic_started) begin
            traffic_started = 1'b1;
            traffic_end = cycle + traffic_cycles;
            plan_resets();
          end
          enter(PHASE_TRAFFIC);
        end
        drive_line_buffer();
      end
      PHASE_TRAFFIC: begin
        // Vary TX credit rate, snoop back-pressure and starvation in windows
        if ((cycle - phase_start) % 1000 == 0) begin
          lcrd_percent = $urandom_range(90, 10);
          snp_req_ready_percent = $urandom_range(100, 40);
          i_dir_starve <= chance(30) ? NUM_DIR_SLICES'(1 << $urandom_range(3, 0)) : '0;
          i_cfg.starve_limit <= TRAFFIC_LIMITS[$urandom_range(6, 0)];
        end
        junk_quiet = resets_done < NUM_RESETS && cycle + QUIET_JUNK >= reset_at[resets_done];
        drive_tracker(1'b1);
        drive_home(1'b1, !junk_quiet);
        drive_snoop_engine();
        drive_line_buffer();
        drive_tx_credits(1'b1);
        if (resets_done < NUM_RESETS && cycle == reset_at[resets_done]) begin
          check_error_counts("before a reset in traffic");
          // Records of poisoned Comps still queued in the port are lost with the reset.
          if (count_rsp_poison_flits > seen_rsp_poison_records + 4) begin
            fail($sformatf("RXRSP poison records %0d for %0d poisoned flits before a reset",
                           seen_rsp_poison_records, count_rsp_poison_flits));
          end
          count_rsp_poison_flits = seen_rsp_poison_records;
          rst_n <= 1'b0;
          i_init_done <= 1'b0;
          reset_end   = cycle + $urandom_range(6, 1);
          reset_edges = 0;
          resets_done++;
          enter(PHASE_RESET);
        end else if (cycle >= traffic_end) begin
          enter(PHASE_DRAIN);
        end
      end
      PHASE_DRAIN: begin
        lcrd_percent = 60;
        snp_req_ready_percent = 100;
        i_dir_starve <= '0;
        drive_tracker(1'b0);
        drive_home(1'b0, 1'b0);
        drive_snoop_engine();
        drive_line_buffer();
        drive_tx_credits(1'b1);
        if (quiet()) begin
          if (step == 0) begin
            step = 1;
            step_start = cycle;
          end else if (cycle >= step_start + SETTLE) begin
            check_rx_credits(RXSNP_CREDITS, "after drain");
            enter(PHASE_UNEXPECTED);
          end
        end else begin
          step = 0;
        end
        if (cycle > phase_start + 20000) begin
          fail($sformatf(
               "traffic did not drain: txreq %0d ack %0d wdata %0d rsp %0d dat %0d",
               expect_txreq.size(),
               ack_queue.size(),
               wdata_queue.size(),
               rsp_plan.size(),
               dat_plan.size()
               ));
          fail($sformatf(
               "traffic did not drain: rxrsp %0d snp %0d nondir %0d xfers %0d",
               expect_rxrsp.size(),
               expect_snp.size(),
               nondir_pool.size(),
               xfers.size()
               ));
          enter(PHASE_DONE);
        end
      end
      PHASE_UNEXPECTED: begin
        drive_tracker(1'b0);
        drive_unexpected();
        drive_snoop_engine();
        drive_line_buffer();
        drive_tx_credits(1'b1);
      end
      PHASE_WITHHOLD: begin
        drive_line_buffer();
        drive_withhold();
      end
      PHASE_DONE: begin
        finish_test();
      end
      default: ;
    endcase
  end

  // UNEXPECTED AND POISONED HOME FLITS
  // One directed flit every few cycles on a quiet link: a reserved snoop
  // opcode, credit type 3 on PCrdGrant and RetryAck, reserved response
  // opcodes, a poisoned Comp beside a poisoned CompData beat, RXDAT beats
  // with other opcodes than CompData for a read that waits, and a bad header
  // on each channel.
  localparam int unsigned UNEXPECTED_GAP = 4;
  localparam int unsigned NUM_UNEXPECTED = 13;
  localparam int unsigned WAITING_READ = 5;  // entry made to wait for data for the RXDAT opcodes

  bit waiting_read_made;

  function automatic void send_unexpected(int unsigned which);
    rsp_item_t rsp;
    rsp.time_due = cycle;
    rsp.flit = '0;
    rsp.kind = 2;
    case (which)
      0: begin
        fsnp_t   flit;
        snp_req_t req;
        flit.op = fsnp_op_e'(3);
        flit.txn = fab_txn_t'(next_snp_txn);
        flit.granule = granule_t'(random64());
        flit.parity = even_fsnp(flit);
        next_snp_txn++;
        req.op = FSNP_CLEAN_INVALID;
        req.txn = flit.txn;
        req.granule = flit.granule;
        expect_snp.push_back(req);
        expect_id_errors++;
        id_syndromes.push_back(32'(flit.txn) | (3 << 8));
        snp_credits--;
        i_rxsnp_valid <= 1'b1;
        i_rxsnp <= flit;
        return;
      end
      1: begin
        rsp.flit.op = FRXRSP_PCRD_GRANT;
        rsp.flit.txn = fab_txn_t'($urandom_range(255, 0));
      end
      2: begin
        rsp.flit.op = FRXRSP_RETRY_ACK;
        rsp.flit.txn = fab_txn_t'($urandom_range(NUM_USED_ENTRIES - 1, 0));
      end
      3, 4, 5: begin
        rsp.flit.op = frxrsp_op_e'(which + 2);
        rsp.flit.txn = fab_txn_t'($urandom_range(255, 64));
      end
      6: begin
        rsp.flit.op = frxrsp_op_e'(7);
        rsp.flit.txn = fab_txn_t'($urandom_range(NUM_USED_ENTRIES - 1, 0));
        rsp.kind = 0;
      end
      7: begin
        dat_item_t dat;
        dat.flit = '0;
        dat.flit.op = FDAT_COMP_DATA;
        dat.flit.txn = fab_txn_t'(UNKNOWN_ENTRY);
        dat.flit.data = random_beat();
        dat.flit.poison = beat_poison_t'(1 << $urandom_range(WORDS_PER_BEAT - 1, 0));
        dat.kind = 2;
        send_dat(dat);
        rsp.flit.op = FRXRSP_COMP;
        rsp.flit.txn = fab_txn_t'($urandom_range(255, 64));
        rsp.flit.result = random64();
        rsp.flit.result_poison = 1'b1;
      end
      8, 9: begin
        dat_item_t dat;
        if (which == 8) begin
          entry_state[WAITING_READ] = ENTRY_SENT;
          entry_req[WAITING_READ].op = FREQ_READ_SHARED;
          entry_req[WAITING_READ].addr = addr_t'(random64());
          fill[WAITING_READ].beats_sent = 0;
          first_seen[WAITING_READ] = 1'b0;
          waiting_read_made = 1'b1;
        end
        dat.flit = '0;
        dat.flit.op = which == 8 ? FDAT_SNP_RESP_DATA : fdat_op_e'(3);
        dat.flit.txn = fab_txn_t'(WAITING_READ);
        dat.flit.beat = which == 9;
        dat.flit.data = random_beat();
        dat.kind = 2;
        send_dat(dat);
        return;
      end
      10: begin
        rsp.flit.op = FRXRSP_COMP;
        rsp.flit.txn = fab_txn_t'($urandom_range(NUM_USED_ENTRIES - 1, 0));
        rsp.kind = 1;
      end
      11: begin
        dat_item_t dat;
        dat.flit = '0;
        dat.flit.op = FDAT_COMP_DATA;
        dat.flit.txn = fab_txn_t'(WAITING_READ);
        dat.flit.data = random_beat();
        dat.kind = 1;
        send_dat(dat);
        return;
      end
      default: begin
        fsnp_t flit;
        flit.op = FSNP_SHARED;
        flit.txn = fab_txn_t'(next_snp_txn);
        flit.granule = granule_t'(random64());
        flit.parity = !even_fsnp(flit);
        next_snp_txn++;
        expect_hdr_errors++;
        hdr_syndromes.push_back(32'(RX_CHAN_SNP));
        snp_credits--;
        i_rxsnp_valid <= 1'b1;
        i_rxsnp <= flit;
        return;
      end
    endcase
    if (which inside {1, 2}) rsp.flit.pcrd_type = pcrd_type_e'(3);
    send_rsp(rsp);
  endfunction

  function automatic void drive_unexpected();
    i_rxsnp_valid <= 1'b0;
    i_rxrsp_valid <= 1'b0;
    i_rxdat_valid <= 1'b0;
    if (waiting_read_made && o_lb_wr_valid) begin
      fail($sformatf("fill write to line %0d while only other opcodes than CompData came",
                     o_lb_wr.line));
    end
    if (step < NUM_UNEXPECTED) begin
      if (cycle == step_start + UNEXPECTED_GAP) begin
        send_unexpected(step);
        step++;
        step_start = cycle;
      end
    end else if (step == NUM_UNEXPECTED && waiting_read_made && cycle >= step_start + SETTLE) begin
      if (first_seen[WAITING_READ]) begin
        fail("an RXDAT beat with another opcode than CompData was taken as read data");
      end
      entry_state[WAITING_READ] = ENTRY_FREE;
      waiting_read_made = 1'b0;
      step_start = cycle;
    end else if (step == NUM_UNEXPECTED && quiet() && cycle >= step_start + SETTLE) begin
      check_rx_credits(RXSNP_CREDITS, "after the unexpected flits");
      check_error_counts("after the unexpected flits");
      if (seen_rsp_poison_records != count_rsp_poison_flits) begin
        fail($sformatf("RXRSP poison records %0d for %0d poisoned flits",
                       seen_rsp_poison_records, count_rsp_poison_flits));
      end
      if (poison_waiting != 0 || id_syndromes.size() != 0 || hdr_syndromes.size() != 0) begin
        fail("an unexpected flit, bad header or poison event was not reported");
      end
      step++;
      enter(PHASE_WITHHOLD);
    end else if (cycle > step_start + 2000) begin
      fail("the unexpected flits did not drain");
      enter(PHASE_DONE);
    end
  endfunction

  // RXSNP CREDIT WITHHOLDING
  // Snoops arrive one per cycle while each condition is raised in turn: a
  // starving directory slice, then a forwarded response and a CompAck held
  // by an empty TXRSP credit count. Last, a directory answer waits for a
  // credit, which must not withhold anything.
  localparam int unsigned CASE_STARVE = 0;
  localparam int unsigned CASE_FWD = 1;
  localparam int unsigned CASE_ACK = 2;
  localparam int unsigned CASE_DIR = 3;
  localparam int unsigned NUM_CASES = 4;
  localparam int unsigned WARM_UP = 30;
  localparam logic [7:0] CASE_LIMITS[5] = '{0, 1, 5, 16, 30};
  localparam int unsigned HOLD = 40;

  int unsigned withhold_case;
  int          cond_start;
  int          cond_end;
  int unsigned trigger_cycle;
  int unsigned snoops_late;
  int unsigned snoops_in_hold;

  function automatic void withhold_watch();
    if (withhold_now && cond_start < 0) cond_start = cycle;
    if (!withhold_now && cond_start >= 0 && cond_end < 0) cond_end = cycle;
    if (i_rxsnp_valid && step == 2) snoops_in_hold++;
    if (i_rxsnp_valid && cond_start >= 0 && cond_end < 0 && cycle > cond_start) begin
      snoops_late++;
      if (cycle > cond_start + RXSNP_CREDITS) begin
        fail($sformatf("RXSNP flit %0d cycles after withholding started", cycle - 32'(cond_start)));
      end
    end
  endfunction

  function automatic void drive_withhold();
    int unsigned elapsed;
    elapsed = cycle - step_start;
    snoop_responds = 1'b0;
    snp_req_ready_percent = 100;
    snp_percent = 100;
    ack_percent = 100;
    drive_tracker(1'b0);
    i_txreq_lcrd <= 1'b0;
    i_txdat_lcrd <= 1'b0;
    i_txrsp_lcrd <= 1'b0;
    withhold_watch();
    case (step)
      0: begin
        // Spend the TXRSP credits the port holds on directory answers
        drive_home(1'b0, 1'b0);
        if (lcrd_total[1] > flit_total[1] + 32'(dir_due)) begin
          if (snp_rsp_plan.size() == 0 && !i_snp_rsp_valid) begin
            snp_rsp_item_t item;
            item.time_due = cycle;
            item.rsp.txn = fab_txn_t'(next_snp_txn);
            item.rsp.state = GS_I;
            item.rsp.from_dir = 1'b1;
            next_snp_txn++;
            snp_rsp_plan.push_back(item);
          end
        end else if (!i_snp_rsp_valid && snp_rsp_plan.size() == 0 && elapsed > 4) begin
          i_cfg.starve_limit <= (withhold_case == CASE_STARVE) ? 8'd16 : CASE_LIMITS[$urandom_range(
              4, 0
          )];
          step = 1;
          step_start = cycle;
        end
      end
      1: begin
        drive_home(1'b1, 1'b0);
        if (elapsed == WARM_UP) begin
          cond_start = -1;
          cond_end = -1;
          snoops_late = 0;
          snoops_in_hold = 0;
          trigger_cycle = cycle + 1;
          case (withhold_case)
            CASE_STARVE: i_dir_starve <= 4'b0100;
            CASE_ACK: ack_queue.push_back(NUM_TRACKERS + 32'h50);
            default: begin
              snp_rsp_item_t item;
              item.time_due = cycle;
              item.rsp.txn = fab_txn_t'(next_snp_txn);
              item.rsp.state = GS_S;
              item.rsp.from_dir = withhold_case == CASE_DIR;
              next_snp_txn++;
              snp_rsp_plan.push_back(item);
            end
          endcase
          step = 2;
          step_start = cycle;
        end
      end
      2: begin
        drive_home(1'b1, 1'b0);
        if (withhold_case == CASE_DIR ? elapsed == 2 * HOLD
            : cond_start >= 0 && cycle == 32'(cond_start) + HOLD) begin
          if (cond_end >= 0) fail("withholding ended while its condition held");
          if (withhold_case == CASE_DIR) begin
            if (cond_start >= 0) fail("a directory answer waiting for a credit withheld credits");
            if (snoops_in_hold < HOLD) begin
              fail($sformatf("only %0d snoops while a directory answer waited", snoops_in_hold));
            end
          end
          if (withhold_case == CASE_STARVE) i_dir_starve <= '0;
          else i_txrsp_lcrd <= 1'b1;
          step = 3;
          step_start = cycle;
        end else if (cond_start < 0 && elapsed > 300) begin
          fail($sformatf("withholding case %0d never started", withhold_case));
          enter(PHASE_DONE);
        end
      end
      3: begin
        drive_home(elapsed < 15, 1'b0);
        if (elapsed < 3) i_txrsp_lcrd <= 1'b1;
        if (elapsed == 15 + SETTLE) begin
          if (withhold_case != CASE_DIR && cond_end < 0) fail("withholding did not end");
          if (snoops_late > RXSNP_CREDITS) begin
            fail($sformatf("%0d snoops arrived after withholding started", snoops_late));
          end
          check_rx_credits(RXSNP_CREDITS, "after withholding");
          if (nondir_pool.size() != 0 || i_snp_rsp_valid || i_trk_ack_valid) begin
            fail("held TXRSP flits did not leave");
          end
          if (cond_start >= 0) begin
            $display("withholding case %0d: limit %0d, from %0d cycles after the trigger, %s",
                     withhold_case, i_cfg.starve_limit, cond_start - int'(trigger_cycle),
                     $sformatf("%0d snoops after it started", snoops_late));
          end else begin
            $display("withholding case %0d: limit %0d, none, %0d snoops while the answer waited",
                     withhold_case, i_cfg.starve_limit, snoops_in_hold);
          end
          withhold_case++;
          if (withhold_case == NUM_CASES) enter(PHASE_DONE);
          else begin
            step = 0;
            step_start = cycle;
          end
        end
      end
      default: ;
    endcase
    drive_snoop_engine();
  endfunction

  function automatic void finish_test();
    check_error_counts("at the end");
    $display("flits: TXREQ %0d TXRSP %0d TXDAT %0d", count_flits[0], count_flits[1],
             count_flits[2]);
    $display("retry acks %0d, reissues %0d, grants banked %0d, banked grants spent %0d",
             count_retry, count_reissue, count_grant_banked, count_banked_spent);
    $display("directory answers %0d, errors hdr %0d data %0d id %0d, poisoned flits %0d",
             count_dir_fast, seen_hdr_errors, seen_word_errors, seen_id_errors, count_poison_flits);
    $display("poison records %0d, RXRSP poisoned flits %0d and records %0d", seen_poison_records,
             count_rsp_poison_flits, seen_rsp_poison_records);
    $display("flits: CompAck departures reported %0d", count_acked);
    $display("resets in traffic %0d, first accesses after reset %0d", resets_done,
             count_first_access);
    if (count_retry == 0 || count_reissue == 0 || count_grant_banked == 0 || count_banked_spent == 0
        || count_dir_fast == 0 || count_acked == 0 || seen_hdr_errors == 0 || seen_word_errors == 0
        || seen_id_errors == 0 || count_poison_flits == 0 || seen_poison_records == 0
        || seen_poison_records > count_poison_flits || count_rsp_poison_flits == 0
        || seen_rsp_poison_records != count_rsp_poison_flits || resets_done != NUM_RESETS
        || count_first_access != NUM_RESETS + 1 || withhold_case != NUM_CASES) begin
      fail("a case the test must reach was never exercised");
    end
    if (failures != 0) $fatal(1, "fabric port test FAILED with %0d failures", failures);
    $display("fabric port test PASSED");
    $finish;
  endfunction

endmodule
