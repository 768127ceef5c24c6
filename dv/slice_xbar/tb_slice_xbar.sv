// Slice crossbar testbench with slice, tracker, engine and line-buffer models
module tb_slice_xbar;

  /* verilator lint_off UNUSEDSIGNAL */
  // The models read only the fields that the contract defines for each case.

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 6000;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned DONE_LIMIT = 64;  // cycles from last-beat acceptance to done
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned WAIT_LIMIT = 1000;  // cycles a flit may be offered to the crossbar
  localparam int unsigned NUM_MSG_IDS = 1 << SNP_MSG_ID_W;
  localparam int unsigned NUM_AOPS = 13;  // atomic codes 0 to 12, 13 to 15 reserved

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic           [ NUM_SLICES-1:0]               sreq_valid;
  logic           [ NUM_SLICES-1:0]               sreq_ready;
  sreq_t          [ NUM_SLICES-1:0]               sreq;
  logic           [ NUM_SLICES-1:0]               srsp_valid;
  logic           [ NUM_SLICES-1:0]               srsp_ready;
  srsp_t          [ NUM_SLICES-1:0]               srsp;
  logic           [ NUM_SLICES-1:0]               ssnp_valid;
  logic           [ NUM_SLICES-1:0]               ssnp_ready;
  ssnp_t          [ NUM_SLICES-1:0]               ssnp;
  logic           [ NUM_SLICES-1:0]               ssnp_rsp_valid;
  logic           [ NUM_SLICES-1:0]               ssnp_rsp_ready;
  ssnp_rsp_t      [ NUM_SLICES-1:0]               ssnp_rsp;
  logic                                           trk_adm_valid;
  logic                                           trk_adm_ready_read;
  logic                                           trk_adm_ready_wb;
  trk_adm_t                                       trk_adm;
  logic                                           trk_rsp_valid;
  logic                                           trk_rsp_ready;
  trk_rsp_t                                       trk_rsp;
  granule_t                                       trk_rsp_granule;
  logic                                           trk_rsp_done_valid;
  trk_id_t                                        trk_rsp_done_entry;
  rsp_seq_t       [NUM_SLICES-1:0]                trk_rsp_cleared;
  logic                                           atm_adm_valid;
  logic                                           atm_adm_ready;
  xbar_adm_t                                      atm_adm;
  logic                                           fence_adm_valid;
  logic                                           fence_adm_ready;
  xbar_adm_t                                      fence_adm;
  logic                                           atm_rsp_valid;
  logic                                           atm_rsp_ready;
  srsp_short_t                                    atm_rsp;
  logic                                           fence_rsp_valid;
  logic                                           fence_rsp_ready;
  srsp_short_t                                    fence_rsp;
  fence_stamp_t                                   trk_adm_stamp;
  logic           [NUM_STREAMS-1:0]               fence_write_block;
  logic           [ NUM_SLICES-1:0]               fence_done_valid;
  logic           [ NUM_SLICES-1:0][STREAM_W-1:0] fence_done_stream;
  logic           [ NUM_SLICES-1:0]               fence_write_valid;
  fence_stamp_t   [ NUM_SLICES-1:0]               fence_write;
  logic           [ NUM_SLICES-1:0]               fence_open_valid;
  fence_open_t    [ NUM_SLICES-1:0]               fence_open;
  logic                                           fence_cancel_valid;
  fence_stamp_t                                   fence_cancel;
  logic           [ NUM_SLICES-1:0]               fence_taken;
  logic                                           snp_msg_valid;
  logic                                           snp_msg_ready;
  slice_snp_t                                     snp_msg;
  snp_id_t                                        snp_line_lookup_id;
  line_id_t                                       snp_line_lookup_line;
  logic                                           snp_msg_rsp_valid;
  slice_snp_rsp_t                                 snp_msg_rsp;
  logic                                           rcl_msg_valid;
  logic                                           rcl_msg_ready;
  slice_snp_t                                     rcl_msg;
  snp_msg_id_t                                    rcl_line_lookup_id;
  line_id_t                                       rcl_line_lookup_line;
  logic                                           rcl_msg_rsp_valid;
  slice_snp_rsp_t                                 rcl_msg_rsp;
  logic                                           lb_alloc_ready;
  line_id_t                                       lb_alloc_line;
  logic                                           lb_alloc;
  logic                                           lb_wr_valid;
  logic                                           lb_wr_ready;
  lb_wr_t                                         lb_wr;
  logic                                           lb_rd_valid;
  logic                                           lb_rd_ready;
  lb_rd_t                                         lb_rd;
  logic                                           lb_rdata_valid;
  lb_rdata_t                                      lb_rdata;
  logic                                           lb_free_valid;
  line_id_t                                       lb_free_line;
  err_event_t                                     err;
  logic                                           evt_protocol;

  // INPUTS FOR THE NEXT CYCLE
  // The models write these, and they reach the DUT at the falling edge.
  logic           [ NUM_SLICES-1:0]               sreq_valid_n;
  sreq_t          [ NUM_SLICES-1:0]               sreq_n;
  logic           [ NUM_SLICES-1:0]               srsp_ready_n;
  logic           [ NUM_SLICES-1:0]               ssnp_ready_n;
  logic           [ NUM_SLICES-1:0]               ssnp_rsp_valid_n;
  ssnp_rsp_t      [ NUM_SLICES-1:0]               ssnp_rsp_n;
  logic                                           trk_adm_ready_read_n;
  logic                                           trk_adm_ready_wb_n;
  logic                                           trk_rsp_valid_n;
  trk_rsp_t                                       trk_rsp_n;
  granule_t                                       trk_rsp_granule_n;
  logic                                           atm_adm_ready_n;
  logic                                           fence_adm_ready_n;
  logic                                           atm_rsp_valid_n;
  srsp_short_t                                    atm_rsp_n;
  logic                                           fence_rsp_valid_n;
  srsp_short_t                                    fence_rsp_n;
  logic           [NUM_STREAMS-1:0]               fence_write_block_n;
  logic           [ NUM_SLICES-1:0]               fence_done_valid_n;
  logic           [ NUM_SLICES-1:0][STREAM_W-1:0] fence_done_stream_n;
  logic                                           snp_msg_valid_n;
  slice_snp_t                                     snp_msg_n;
  logic                                           rcl_msg_valid_n;
  slice_snp_t                                     rcl_msg_n;
  logic                                           lb_alloc_ready_n;
  line_id_t                                       lb_alloc_line_n;
  logic                                           lb_wr_ready_n;
  logic                                           lb_rd_ready_n;
  logic                                           lb_rdata_valid_n;
  lb_rdata_t                                      lb_rdata_n;
  logic                                           rst_n_n;
  logic                                           init_done_n;

  initial begin
    forever begin
      @(negedge clk);
      apply_inputs();
    end
  end

  task automatic apply_inputs();
    sreq_valid = sreq_valid_n;
    sreq = sreq_n;
    srsp_ready = srsp_ready_n;
    ssnp_ready = ssnp_ready_n;
    ssnp_rsp_valid = ssnp_rsp_valid_n;
    ssnp_rsp = ssnp_rsp_n;
    trk_adm_ready_read = trk_adm_ready_read_n;
    trk_adm_ready_wb = trk_adm_ready_wb_n;
    trk_rsp_valid = trk_rsp_valid_n;
    trk_rsp = trk_rsp_n;
    trk_rsp_granule = trk_rsp_granule_n;
    atm_adm_ready = atm_adm_ready_n;
    fence_adm_ready = fence_adm_ready_n;
    atm_rsp_valid = atm_rsp_valid_n;
    atm_rsp = atm_rsp_n;
    fence_rsp_valid = fence_rsp_valid_n;
    fence_rsp = fence_rsp_n;
    fence_write_block = fence_write_block_n;
    fence_done_valid = fence_done_valid_n;
    fence_done_stream = fence_done_stream_n;
    snp_msg_valid = snp_msg_valid_n;
    snp_msg = snp_msg_n;
    rcl_msg_valid = rcl_msg_valid_n;
    rcl_msg = rcl_msg_n;
    lb_alloc_ready = lb_alloc_ready_n;
    lb_alloc_line = lb_alloc_line_n;
    lb_wr_ready = lb_wr_ready_n;
    lb_rd_ready = lb_rd_ready_n;
    lb_rdata_valid = lb_rdata_valid_n;
    lb_rdata = lb_rdata_n;
    rst_n = rst_n_n;
    init_done = init_done_n;
  endtask

  rpf_slice_xbar u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_init_done           (init_done),
      .i_sreq_valid          (sreq_valid),
      .o_sreq_ready          (sreq_ready),
      .i_sreq                (sreq),
      .o_srsp_valid          (srsp_valid),
      .i_srsp_ready          (srsp_ready),
      .o_srsp                (srsp),
      .o_ssnp_valid          (ssnp_valid),
      .i_ssnp_ready          (ssnp_ready),
      .o_ssnp                (ssnp),
      .i_ssnp_rsp_valid      (ssnp_rsp_valid),
      .o_ssnp_rsp_ready      (ssnp_rsp_ready),
      .i_ssnp_rsp            (ssnp_rsp),
      .o_trk_adm_valid       (trk_adm_valid),
      .i_trk_adm_ready_read  (trk_adm_ready_read),
      .i_trk_adm_ready_wb    (trk_adm_ready_wb),
      .o_trk_adm             (trk_adm),
      .o_trk_adm_stamp       (trk_adm_stamp),
      .i_trk_rsp_valid       (trk_rsp_valid),
      .o_trk_rsp_ready       (trk_rsp_ready),
      .i_trk_rsp             (trk_rsp),
      .i_trk_rsp_granule     (trk_rsp_granule),
      .o_trk_rsp_done_valid  (trk_rsp_done_valid),
      .o_trk_rsp_done_entry  (trk_rsp_done_entry),
      .o_trk_rsp_cleared     (trk_rsp_cleared),
      .o_atm_adm_valid       (atm_adm_valid),
      .i_atm_adm_ready       (atm_adm_ready),
      .o_atm_adm             (atm_adm),
      .o_fence_adm_valid     (fence_adm_valid),
      .i_fence_adm_ready     (fence_adm_ready),
      .o_fence_adm           (fence_adm),
      .i_atm_rsp_valid       (atm_rsp_valid),
      .o_atm_rsp_ready       (atm_rsp_ready),
      .i_atm_rsp             (atm_rsp),
      .i_fence_rsp_valid     (fence_rsp_valid),
      .o_fence_rsp_ready     (fence_rsp_ready),
      .i_fence_rsp           (fence_rsp),
      .i_fence_write_block   (fence_write_block),
      .i_fence_done_valid    (fence_done_valid),
      .i_fence_done_stream   (fence_done_stream),
      .o_fence_write_valid   (fence_write_valid),
      .o_fence_write         (fence_write),
      .o_fence_open_valid    (fence_open_valid),
      .o_fence_open          (fence_open),
      .o_fence_cancel_valid  (fence_cancel_valid),
      .o_fence_cancel        (fence_cancel),
      .o_fence_taken         (fence_taken),
      .i_snp_msg_valid       (snp_msg_valid),
      .o_snp_msg_ready       (snp_msg_ready),
      .i_snp_msg             (snp_msg),
      .o_snp_line_lookup_id  (snp_line_lookup_id),
      .i_snp_line_lookup_line(snp_line_lookup_line),
      .o_snp_msg_rsp_valid   (snp_msg_rsp_valid),
      .o_snp_msg_rsp         (snp_msg_rsp),
      .i_rcl_msg_valid       (rcl_msg_valid),
      .o_rcl_msg_ready       (rcl_msg_ready),
      .i_rcl_msg             (rcl_msg),
      .o_rcl_line_lookup_id  (rcl_line_lookup_id),
      .i_rcl_line_lookup_line(rcl_line_lookup_line),
      .o_rcl_msg_rsp_valid   (rcl_msg_rsp_valid),
      .o_rcl_msg_rsp         (rcl_msg_rsp),
      .i_lb_alloc_ready      (lb_alloc_ready),
      .i_lb_alloc_line       (lb_alloc_line),
      .o_lb_alloc            (lb_alloc),
      .o_lb_wr_valid         (lb_wr_valid),
      .i_lb_wr_ready         (lb_wr_ready),
      .o_lb_wr               (lb_wr),
      .o_lb_rd_valid         (lb_rd_valid),
      .i_lb_rd_ready         (lb_rd_ready),
      .o_lb_rd               (lb_rd),
      .i_lb_rdata_valid      (lb_rdata_valid),
      .i_lb_rdata            (lb_rdata),
      .o_lb_free_valid       (lb_free_valid),
      .o_lb_free_line        (lb_free_line),
      .o_err                 (err),
      .o_evt_protocol        (evt_protocol)
  );

  // CHECK BOOKKEEPING
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
    end
  endfunction

  // HANDSHAKE WAITS
  // Every flit offered to the crossbar is taken within WAIT_LIMIT cycles. Sources: the eight
  // request ports, then the tracker, atomic and fence results and the two message inputs.
  localparam int unsigned NUM_SOURCES = NUM_SLICES + 5;
  int unsigned offered[NUM_SOURCES];
  int unsigned longest_offer = 0;

  function automatic void offer(int unsigned source, bit valid, bit ready, string what);
    offered[source] = valid && !ready ? offered[source] + 1 : 0;
    longest_offer   = offered[source] > longest_offer ? offered[source] : longest_offer;
    if (offered[source] == WAIT_LIMIT) begin
      string name = source < NUM_SLICES ? $sformatf("port %0d %s", source, what) : what;
      check(1'b0, $sformatf("%s offered for %0d cycles and not taken", name, WAIT_LIMIT));
    end
  endfunction

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[47:16] % 32'(range));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic logic [31:0] rnd32();
    return 32'(rnd(32'hFFFF_FFFF)) ^ {16'(rnd(65536)), 16'h0};
  endfunction

  function automatic addr_t rnd_addr();
    logic [31:0] high = rnd32();
    logic [31:0] low = rnd32();
    return {high[15:0], low};
  endfunction

  function automatic beat_data_t rnd_beat();
    beat_data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = rnd32();
    end
    return value;
  endfunction

  // ADDRESSES
  // Written here from the hash definition, independent of the package function.
  function automatic int unsigned owner_of(addr_t addr);
    logic [2:0] folded = '0;
    for (int bit_idx = LINE_OFFSET; bit_idx < ADDR_W; bit_idx++) begin
      folded[(bit_idx-LINE_OFFSET)%3] ^= addr[bit_idx];
    end
    return int'(folded);
  endfunction

  function automatic addr_t addr_owned_by(int unsigned port);
    addr_t addr;
    addr = rnd_addr();
    addr[GRANULE_OFFSET-1:0] = '0;
    addr[LINE_OFFSET+:3] ^= 3'(owner_of(addr)) ^ 3'(port);
    return addr;
  endfunction

  // LINE BUFFER MODEL
  typedef enum int {
    LS_FREE,
    LS_WB,  // offered through the writeback allocation port and taken
    LS_WB_ADMITTED,
    LS_FILL,
    LS_ENGINE
  } line_state_e;

  line_state_e line_state[NUM_LINES];
  beat_data_t line_data[NUM_LINES][BEATS_PER_GRANULE];
  beat_poison_t line_poison[NUM_LINES][BEATS_PER_GRANULE];
  bit line_xbar_frees[NUM_LINES];  // a response asked the crossbar to free it
  bit line_read_allowed[NUM_LINES];
  bit line_free_allowed[NUM_LINES];
  int unsigned lb_wr_ready_pct;
  int unsigned lb_rd_ready_pct;
  int unsigned lb_alloc_pct;

  function automatic int take_line(line_state_e state);
    int start = int'(rnd(NUM_LINES));
    for (int offset = 0; offset < NUM_LINES; offset++) begin
      int line = (start + offset) % NUM_LINES;
      if (line_state[line] == LS_FREE) begin
        line_state[line] = state;
        line_xbar_frees[line] = 1'b0;
        line_read_allowed[line] = 1'b0;
        line_free_allowed[line] = 1'b0;
        return line;
      end
    end
    return -1;
  endfunction

  function automatic int free_lines();
    int count = 0;
    for (int line = 0; line < NUM_LINES; line++) begin
      count += line_state[line] == LS_FREE ? 1 : 0;
    end
    return count;
  endfunction

  // SLICE REQUEST MODEL
  typedef struct {
    adm_dest_e    dest;
    xbar_adm_t    req;
    beat_data_t   data[BEATS_PER_GRANULE];
    beat_poison_t poison[BEATS_PER_GRANULE];
  } exp_adm_t;

  typedef struct {
    logic [SLICE_TXN_W-1:0] txn;
    addr_t                  addr;
  } exp_err_t;

  typedef struct {
    err_type_e  err;
    logic [7:0] syndrome;
    granule_t   granule;
    int         cancel_txn;  // txn whose counted write the event withdraws, or -1
  } exp_evt_t;

  sreq_t send_q[NUM_SLICES][$];
  exp_adm_t exp_adm[NUM_SLICES][$];
  exp_evt_t exp_req_evt[NUM_SLICES][$];
  exp_evt_t exp_ans_evt[NUM_SLICES][$];
  exp_err_t exp_err_rsp[NUM_SLICES][$];
  bit txn_busy[NUM_SLICES][256];
  int unsigned gen_pct[NUM_SLICES];
  int unsigned gen_budget[NUM_SLICES];
  int unsigned req_pct[NUM_SLICES];
  int unsigned mix_read;  // weights of the request mix
  int unsigned mix_wb;
  int unsigned mix_evict;
  int unsigned mix_atomic;
  int unsigned mix_fence;
  int unsigned mix_bad;
  int unsigned bad_sent = 0;
  int unsigned atm_gen_out[NUM_SLICES];  // atomics generated and not yet answered
  bit force_fifth = 1'b0;
  int bad_roll = -1;  // directed: fixes the kind of a bad request
  bit all_poison = 1'b0;  // directed: every poison bit of the first beat set
  int unsigned broken_wb = 0;  // writebacks whose line the crossbar must give back
  int unsigned wb_line_frees = 0;
  int unsigned events_seen[int];  // by type and code, for the summary
  int unsigned wb_allocs = 0;
  int unsigned wb_admitted = 0;

  function automatic void expect_event(bit answer_side, int unsigned port, err_type_e kind,
                                       logic [7:0] syndrome, granule_t granule);
    exp_evt_t evt;
    evt.err = kind;
    evt.syndrome = syndrome;
    evt.granule = granule;
    evt.cancel_txn = -1;
    if (answer_side) begin
      exp_ans_evt[port].push_back(evt);
    end else begin
      exp_req_evt[port].push_back(evt);
    end
  endfunction

  function automatic int free_txn(int unsigned port);
    int start = int'(rnd(256));
    for (int offset = 0; offset < 256; offset++) begin
      int txn = (start + offset) % 256;
      if (!txn_busy[port][txn]) begin
        return txn;
      end
    end
    return -1;
  endfunction

  function automatic void gen_request(int unsigned port, int unsigned kind_roll);
    sreq_t    flit;
    exp_adm_t exp;
    exp_err_t bad;
    int       txn = free_txn(port);
    bit       is_bad;
    bit       lone_beat1 = 1'b0;
    bit       broken = 1'b0;
    int       code = 0;
    if (txn < 0) begin
      return;
    end
    flit = '0;
    flit.txn = SLICE_TXN_W'(txn);
    flit.addr = addr_owned_by(port);
    flit.aop = atomic_op_e'(rnd(NUM_AOPS));
    flit.asize = atomic_size_e'(rnd(2));
    flit.stream = STREAM_W'(rnd(NUM_STREAMS));
    flit.fence_kind = fence_kind_e'(rnd(2));
    flit.fence_scope = fence_scope_e'(rnd(2));
    flit.poison = chance(10) ? beat_poison_t'(rnd(16)) : '0;
    if (all_poison) begin
      flit.poison = '1;
    end
    flit.data = rnd_beat();
    is_bad = 1'b0;
    if (kind_roll < mix_read) begin
      flit.op = sreq_op_e'(rnd(3));
    end else if (kind_roll < mix_read + mix_wb) begin
      flit.op = SREQ_WRITEBACK;
    end else if (kind_roll < mix_read + mix_wb + mix_evict) begin
      flit.op = SREQ_EVICT;
    end else if (kind_roll < mix_read + mix_wb + mix_evict + mix_atomic) begin
      flit.op = SREQ_ATOMIC;
      flit.addr = rnd_addr();
      flit.addr[2:0] = '0;
    end else if (kind_roll < mix_read + mix_wb + mix_evict + mix_atomic + mix_fence) begin
      flit.op   = SREQ_FENCE;
      flit.addr = rnd_addr();
    end else begin
      int unsigned roll = rnd(100);
      if (bad_roll >= 0) begin
        roll = bad_roll;
      end
      is_bad = 1'b1;
      if (roll < 10) begin
        flit.op = sreq_op_e'(3'd7);
        code = 2;
      end else if (roll < 20) begin
        flit.op = SREQ_ATOMIC;
        flit.aop = atomic_op_e'(NUM_AOPS + rnd(16 - NUM_AOPS));
        code = 2;
      end else if (roll < 30) begin
        flit.op = SREQ_ATOMIC;
        flit.aop = AOP_ADD;
        flit.addr[2:0] = flit.asize == ASIZE_64 ? 3'(1 + rnd(7)) : {1'b0, 2'(1 + rnd(3))};
        code = 3;
      end else if (roll < 40) begin
        flit.op = SREQ_WRITEBACK;
        lone_beat1 = 1'b1;
        code = 4;
      end else if (roll < 55) begin
        flit.op = SREQ_WRITEBACK;
        flit.poison = '0;
        broken = 1'b1;
        code = 4;
      end else begin
        flit.op = sreq_op_e'(rnd(5));
        flit.addr = addr_owned_by((port + 1 + rnd(NUM_SLICES - 1)) % NUM_SLICES);
        code = 1;
      end
    end
    // At most four atomics of a port are outstanding unless a test asks for a fifth.
    if (!is_bad && flit.op == SREQ_ATOMIC) begin
      if (atm_gen_out[port] >= 4) begin
        if (!force_fifth) begin
          return;
        end
        is_bad = 1'b1;
        code   = 5;
      end else begin
        atm_gen_out[port]++;
      end
    end
    txn_busy[port][txn] = 1'b1;
    if (is_bad) begin
      bad.txn  = flit.txn;
      bad.addr = flit.addr;
      expect_event(1'b0, port, ERR_PROTOCOL, 8'(code), granule_of(flit.addr));
      if (flit.op == SREQ_ATOMIC || (flit.op == SREQ_WRITEBACK && !lone_beat1)) begin
        exp_req_evt[port][exp_req_evt[port].size()-1].cancel_txn = txn;
      end
      exp_err_rsp[port].push_back(bad);
      bad_sent++;
    end else begin
      exp.dest               = flit.op == SREQ_WRITEBACK || flit.op == SREQ_EVICT ? DEST_WB :
          flit.op == SREQ_ATOMIC ? DEST_ATOMIC : flit.op == SREQ_FENCE ? DEST_FENCE : DEST_READ;
      exp.req.port = SLICE_W'(port);
      exp.req.op = flit.op;
      exp.req.txn = flit.txn;
      exp.req.addr = flit.addr;
      exp.req.aop = flit.aop;
      exp.req.asize = flit.asize;
      exp.req.stream = flit.stream;
      exp.req.fence_kind = flit.fence_kind;
      exp.req.fence_scope = flit.fence_scope;
      exp.req.operand = flit.data[63:0];
      exp.req.compare = flit.data[127:64];
      exp.req.operand_poison = flit.poison[0];
      exp.req.compare_poison = flit.poison[1];
      exp.req.stamp = '0;
      exp.data[0] = flit.data;
      exp.poison[0] = flit.poison;
    end
    if (lone_beat1) begin
      flit.beat = 1'b1;
    end else if (flit.op == SREQ_WRITEBACK) begin
      flit.beat = 1'b0;
      send_q[port].push_back(flit);
      if (!is_bad && |flit.poison) begin
        expect_event(1'b0, port, ERR_POISON, {4'b0010, flit.poison}, granule_of(flit.addr));
      end
      flit.beat = 1'b1;
      flit.data = rnd_beat();
      flit.poison = chance(10) ? beat_poison_t'(rnd(16)) : '0;
      exp.data[1] = flit.data;
      exp.poison[1] = flit.poison;
    end
    if (broken) begin
      broken_wb++;
      // A request must follow the lone beat 0 for the break to be seen.
      gen_request(port, 0);
      return;
    end
    send_q[port].push_back(flit);
    if (!is_bad) begin
      if (flit.op == SREQ_WRITEBACK && |flit.poison) begin
        expect_event(1'b0, port, ERR_POISON, {4'b0010, flit.poison}, granule_of(flit.addr));
      end
      if (flit.op == SREQ_ATOMIC && |flit.poison[1:0]) begin
        expect_event(1'b0, port, ERR_POISON, {6'b001000, flit.poison[1:0]}, granule_of(flit.addr));
      end
      exp_adm[port].push_back(exp);
      adm_expected[port][exp.req.txn] = 1'b1;
    end
  endfunction

  // TRACKER MODEL
  typedef struct {
    int unsigned            port;
    logic [SLICE_TXN_W-1:0] txn;
    sreq_op_e               op;
    int                     entry;
    int                     wb_line;
    granule_t               granule;
  } trk_req_t;

  typedef struct {
    trk_rsp_t     rsp;
    granule_t     granule;
    beat_data_t   data[BEATS_PER_GRANULE];
    beat_poison_t poison[BEATS_PER_GRANULE];
  } exp_rsp_t;

  trk_req_t    trk_pending      [           $];
  exp_rsp_t    exp_rsp          [  NUM_SLICES]                                             [$];
  bit          entry_busy       [NUM_TRACKERS];
  int          entry_line       [NUM_TRACKERS];  // line the tracker model frees after done
  bit          entry_xbar_frees [NUM_TRACKERS];
  int          entry_wb_line    [NUM_TRACKERS];
  longint      done_due         [NUM_TRACKERS];  // cycle the last beat was accepted, or -1
  int unsigned rsp_beat         [  NUM_SLICES];
  int unsigned trk_ready_pct;
  int unsigned trk_rsp_pct;
  int unsigned atm_ready_pct;
  int unsigned fence_ready_pct;
  int unsigned srsp_ready_pct   [  NUM_SLICES];
  int unsigned entries_used = 0;

  function automatic int free_entry();
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (!entry_busy[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // SNOOP AND RECALL ENGINE MODELS
  typedef struct {
    gstate_e      state;
    bit           dirty;
    bit           poisoned;
    beat_data_t   data[BEATS_PER_GRANULE];
    beat_poison_t poison[BEATS_PER_GRANULE];
  } answer_t;

  bit id_busy[NUM_MSG_IDS];
  bit id_answered[NUM_MSG_IDS];  // every flit of the answer accepted
  line_id_t id_line[NUM_MSG_IDS];
  answer_t id_answer[NUM_MSG_IDS];
  ssnp_t exp_snp_q[NUM_SLICES][$];
  ssnp_t exp_rcl_q[NUM_SLICES][$];
  longint snp_entry_cycle[NUM_SLICES][$];
  longint ssnp_shown[NUM_SLICES];
  bit ssnp_waiting[NUM_SLICES];
  int msgs_out[NUM_SLICES];
  bit answer_cut[NUM_MSG_IDS];  // directed: beat 0 sent without beat 1
  int unsigned odd_answer_pct;
  int unsigned same_granule_pct;  // a message reuses the granule of a request on its port
  int unsigned order_meetings = 0;  // messages taken while a response for their granule waited
  bit no_poison = 1'b0;
  ssnp_rsp_t answer_q[NUM_SLICES][$];
  int unsigned snp_gen_pct;
  int unsigned rcl_gen_pct;
  int unsigned ssnp_ready_pct[NUM_SLICES];
  int unsigned answer_pct;
  int unsigned dirty_pct;
  int force_port = -1;  // directed: both engines aim at this port

  assign snp_line_lookup_line = id_line[msg_id_of_snoop(snp_line_lookup_id)];
  assign rcl_line_lookup_line = id_line[rcl_line_lookup_id];

  function automatic int pick_snoop_id();
    int start = int'(rnd(NUM_SNP_TRACKERS));
    for (int offset = 0; offset < NUM_SNP_TRACKERS; offset++) begin
      snp_msg_id_t id = msg_id_of_snoop(SNP_ID_W'((start + offset) % NUM_SNP_TRACKERS));
      if (!id_busy[id]) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  function automatic int pick_recall_id();
    for (int attempt = 0; attempt < 8; attempt++) begin
      snp_msg_id_t id = msg_id_of_recall(RCL_ID_W'(rnd(NUM_RECALL)), GIDX_W'(rnd(32)));
      if (!id_busy[id]) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  function automatic bit new_message(bit recall, output slice_snp_t message);
    int id = recall ? pick_recall_id() : pick_snoop_id();
    int line;
    int port;
    if (id < 0 || free_lines() < 4) begin
      return 1'b0;
    end
    line = take_line(LS_ENGINE);
    port = force_port >= 0 ? force_port : int'(rnd(NUM_SLICES));
    id_busy[id] = 1'b1;
    id_answered[id] = 1'b0;
    id_line[id] = LINE_ID_W'(line);
    line_read_allowed[line] = 1'b0;
    message.port = SLICE_W'(port);
    message.msg.op = recall ? SSNP_RECALL : ssnp_op_e'(rnd(3));
    message.msg.id = SNP_MSG_ID_W'(id);
    message.msg.granule = granule_of(addr_owned_by(port));
    if (chance(same_granule_pct)) begin
      granule_t busy[$];
      foreach (trk_pending[index]) begin
        if (trk_pending[index].port == port) begin
          busy.push_back(trk_pending[index].granule);
        end
      end
      foreach (exp_rsp[port][index]) begin
        busy.push_back(exp_rsp[port][index].granule);
      end
      if (busy.size() > 0) begin
        message.msg.granule = busy[rnd(busy.size())];
      end
    end
    return 1'b1;
  endfunction

  // SLICE ANSWER TO A MESSAGE
  function automatic void make_answer(int unsigned port, ssnp_t message);
    answer_t     ans;
    ssnp_rsp_t   flit;
    snp_msg_id_t id = message.id;
    int unsigned roll = rnd(100);
    bit          bad_state = 1'b0;
    bit          clean_beat1 = 1'b0;
    bit          stray_beat1 = 1'b0;
    ans.dirty = chance(dirty_pct);
    ans.state = message.op == SSNP_SHARED && chance(50) ? GS_S : GS_I;
    if (roll < odd_answer_pct) begin
      bad_state = 1'b1;
    end else if (roll < 2 * odd_answer_pct) begin
      if (ans.dirty) begin
        stray_beat1 = 1'b1;
      end else begin
        clean_beat1 = 1'b1;
      end
    end
    flit = '0;
    flit.id = id;
    flit.state = bad_state ? (message.op == SSNP_SHARED || chance(50) ? GS_U : GS_S) : ans.state;
    flit.dirty = ans.dirty;
    ans.poisoned = 1'b0;
    answer_cut[id] = 1'b0;
    if (ans.dirty && !stray_beat1) begin
      for (int beat = 0; beat < BEATS_PER_GRANULE; beat++) begin
        ans.data[beat]   = rnd_beat();
        ans.poison[beat] = !no_poison && chance(8) ? beat_poison_t'(1 + rnd(15)) : '0;
        ans.poisoned |= |ans.poison[beat];
        flit.beat   = 1'(beat);
        flit.data   = ans.data[beat];
        flit.poison = ans.poison[beat];
        answer_q[port].push_back(flit);
      end
      if (|ans.poison[0]) begin
        expect_event(1'b1, port, ERR_POISON, {4'b0011, ans.poison[0]}, message.granule);
      end
      if (bad_state) begin
        expect_event(1'b1, port, ERR_PROTOCOL, 8'd8, message.granule);
      end else if (|ans.poison[1]) begin
        expect_event(1'b1, port, ERR_POISON, {4'b0011, ans.poison[1]}, message.granule);
      end
    end else begin
      flit.beat   = clean_beat1 || stray_beat1;
      flit.data   = rnd_beat();
      flit.poison = stray_beat1 ? beat_poison_t'(rnd(16)) : '0;
      answer_q[port].push_back(flit);
      if (clean_beat1 || stray_beat1) begin
        expect_event(1'b1, port, ERR_PROTOCOL, 8'd9, message.granule);
      end else if (bad_state) begin
        expect_event(1'b1, port, ERR_PROTOCOL, 8'd8, message.granule);
      end
      ans.dirty = 1'b0;
    end
    if (bad_state) begin
      ans.state = GS_I;
    end
    id_answer[id] = ans;
  endfunction

  // ADMISSION LOG
  int unsigned                   adm_log_port       [          $];
  longint                        adm_log_cycle      [          $];
  bit                            adm_log_on = 1'b0;
  int unsigned                   srsp_log_port      [          $];
  longint                        srsp_log_cycle     [          $];
  bit                            srsp_log_on = 1'b0;
  ssnp_t                         ssnp_log           [          $];
  longint                        ssnp_log_cycle     [          $];

  // FENCE STAMP MODEL
  // Epochs, fence sequence numbers and open fences per stream, advanced from the handshakes
  // seen at the slice pins.
  int unsigned                   model_epoch        [NUM_STREAMS];
  int unsigned                   model_tail         [NUM_STREAMS];
  int unsigned                   model_out          [NUM_STREAMS];
  fence_stamp_t                  hs_stamp           [ NUM_SLICES] [256];

  // RESPONSE COUNT MODEL
  // Tracked responses each port has accepted, and the count each request saw at its handshake.
  int unsigned                   rsp_accepted       [ NUM_SLICES];
  rsp_seq_t                      hs_seen            [ NUM_SLICES] [256];
  bit                            hs_waiting         [ NUM_SLICES] [256];
  bit                            adm_expected       [ NUM_SLICES] [256];
  int unsigned                   seen_checked;
  logic         [NUM_SLICES-1:0] exp_write_valid;
  fence_stamp_t                  exp_write          [ NUM_SLICES];
  logic         [NUM_SLICES-1:0] exp_open_valid;
  fence_open_t                   exp_open           [ NUM_SLICES];
  int unsigned                   block_pct;
  int unsigned                   writes_stamped = 0;
  int unsigned                   fences_stamped = 0;
  int unsigned                   cancels_seen = 0;

  // ONE-FLIT RESPONSE MODEL
  typedef struct {
    srsp_short_t rsp;
    int          stream;
    bit          frees;   // answers a request of the slice model
  } short_t;

  short_t exp_short[NUM_SLICES][$];
  short_t atm_pending[$];
  short_t fence_pending[$];
  short_t atm_cur;
  short_t fence_cur;
  logic [NUM_SLICES-1:0] done_next;
  int unsigned done_next_stream[NUM_SLICES];
  int unsigned atm_rsp_pct;
  int unsigned fence_rsp_pct;
  int burst_port = -2;  // directed: -1 rotates, a port number holds
  int unsigned burst_refused = 0;
  int unsigned short_rsps = 0;

  // CHECK ONE ADMISSION
  function automatic void check_admission(adm_dest_e dest, xbar_adm_t got, trk_adm_t got_trk);
    exp_adm_t    exp;
    int unsigned port = dest inside {DEST_READ, DEST_WB} ? int'(got_trk.port) : int'(got.port);
    if (exp_adm[port].size() == 0) begin
      check(1'b0, $sformatf("admission on port %0d with nothing expected", port));
      return;
    end
    exp = exp_adm[port].pop_front();
    check(
        exp.dest == dest, $sformatf(
        "port %0d txn %0h went to %s, expected %s", port, exp.req.txn, dest.name(), exp.dest.name()
        ));
    if (dest inside {DEST_READ, DEST_WB}) begin
      check(got_trk.op == exp.req.op && got_trk.txn == exp.req.txn && got_trk.granule == granule_of(
            exp.req.addr), $sformatf(
            "tracker admission port %0d: got op %s txn %0h, expected op %s txn %0h",
            port,
            got_trk.op.name(),
            got_trk.txn,
            exp.req.op.name(),
            exp.req.txn
            ));
      if (exp.req.op == SREQ_WRITEBACK) begin
        int line = int'(got_trk.wb_line);
        check(line_state[line] == LS_WB, $sformatf(
              "writeback admitted with line %0d in state %s", line, line_state[line].name()));
        for (int beat = 0; beat < BEATS_PER_GRANULE; beat++) begin
          check(
              line_data[line][beat] == exp.data[beat] &&
                    line_poison[line][beat] == exp.poison[beat],
              $sformatf("writeback beat %0d in line %0d differs from the slice data", beat, line));
        end
        line_state[line] = LS_WB_ADMITTED;
        wb_admitted++;
      end
    end else begin
      exp.req.stamp = hs_stamp[port][exp.req.txn];
      check(got == exp.req, $sformatf(
            "%s admission port %0d differs: got %p expected %p", dest.name(), port, got, exp.req));
    end
    if (dest inside {DEST_ATOMIC, DEST_FENCE}) begin
      short_t pending;
      pending.rsp = '0;
      pending.rsp.port = SLICE_W'(port);
      pending.rsp.txn = exp.req.txn;
      pending.stream = int'(exp.req.stream);
      pending.frees = 1'b1;
      if (dest == DEST_ATOMIC) begin
        pending.rsp.op = SRSP_ATOMIC;
        pending.rsp.data = {rnd32(), rnd32()};
        pending.rsp.poison = chance(10);
        atm_pending.push_back(pending);
      end else begin
        pending.rsp.op = SRSP_FENCE;
        fence_pending.push_back(pending);
      end
    end
  endfunction

  // ERROR EVENT ORDER
  // Events waiting at the ports reach o_err oldest first, and those that arrived in one cycle
  // by type code, then slice port, then ingress before snoop port.
  localparam int unsigned NUM_EVT_SOURCES = 2 * NUM_SLICES;

  bit          evt_waiting     [NUM_EVT_SOURCES];
  longint      evt_arrival     [NUM_EVT_SOURCES];
  bit          order_due = 1'b0;
  err_event_t  order_exp;
  int unsigned order_checked = 0;
  int unsigned order_contests = 0;  // picks made among two or more waiting events
  bit          evt_log_on = 1'b0;
  int unsigned evt_log_port[$];
  err_type_e   evt_log_type[$];
  int unsigned arrival_log_source[$];
  longint      arrival_log_cycle[$];

  // The netlist keeps no names of the report's inputs, so there the arrival of each event is not
  // seen. The netlist run checks only the order at o_err of the directed rounds.
`ifndef RPF_NETLIST
  function automatic err_event_t source_event(int unsigned source);
    return source < NUM_SLICES ? u_dut.u_report.i_err_event[source] :
        u_dut.u_report.i_snp_err_event[source-NUM_SLICES];
  endfunction

  function automatic int unsigned event_type_code(err_type_e kind);
    return kind == ERR_PROTOCOL ? 8 : kind == ERR_POISON ? 10 : 16;
  endfunction

  function automatic bit event_goes_first(int unsigned source, int unsigned other);
    err_event_t mine = source_event(source);
    err_event_t theirs = source_event(other);
    if (evt_arrival[source] != evt_arrival[other]) begin
      return evt_arrival[source] < evt_arrival[other];
    end
    if (event_type_code(mine.err) != event_type_code(theirs.err)) begin
      return event_type_code(mine.err) < event_type_code(theirs.err);
    end
    if (mine.way != theirs.way) begin
      return mine.way < theirs.way;
    end
    return source < other;
  endfunction
`endif

  function automatic void check_event_order();
`ifndef RPF_NETLIST
    int best = -1;
    int unsigned waiting = 0;
    if (order_due) begin
      check(err.valid && err.err == order_exp.err && err.way == order_exp.way &&
                err.syndrome == order_exp.syndrome && err.addr == order_exp.addr, $sformatf(
            "event order: got %s port %0d syndrome %h, expected %s port %0d syndrome %h",
            err.valid ? err.err.name() : "none",
            err.way,
            err.syndrome,
            order_exp.err.name(),
            order_exp.way,
            order_exp.syndrome
            ));
      order_checked++;
    end else begin
      check(!err.valid, "event order: event with none waiting");
    end
    order_due = 1'b0;
    for (int unsigned source = 0; source < NUM_EVT_SOURCES; source++) begin
      bit req = source < NUM_SLICES ? u_dut.u_report.i_err_req[source] :
          u_dut.u_report.i_snp_err_req[source-NUM_SLICES];
      if (req && !evt_waiting[source]) begin
        evt_waiting[source] = 1'b1;
        evt_arrival[source] = longint'(cycle);
        if (evt_log_on) begin
          arrival_log_source.push_back(source);
          arrival_log_cycle.push_back(longint'(cycle));
        end
      end
    end
    for (int unsigned source = 0; source < NUM_EVT_SOURCES; source++) begin
      if (evt_waiting[source]) begin
        waiting++;
        if (best < 0 || event_goes_first(source, best)) begin
          best = int'(source);
        end
      end
    end
    if (best >= 0) begin
      order_exp = source_event(best);
      order_due = 1'b1;
      evt_waiting[best] = 1'b0;
      order_contests += waiting > 1 ? 1 : 0;
    end
`endif
  endfunction

  function automatic void clear_event_order();
    for (int unsigned source = 0; source < NUM_EVT_SOURCES; source++) begin
      evt_waiting[source] = 1'b0;
    end
    order_due = 1'b0;
  endfunction

  // ONE CYCLE OF THE MODELS
  // Outputs are sampled before the edge and inputs driven after it.
  task automatic tick();
    cycle++;

    // Fence stamps: reports of the previous cycle, then this cycle's handshakes
    for (int port = 0; port < NUM_SLICES; port++) begin
      check(
          fence_write_valid[port] == exp_write_valid[port] &&
                (!exp_write_valid[port] || fence_write[port] == exp_write[port]),
          $sformatf(
          "port %0d write report %0d %p, expected %0d %p",
          port,
          fence_write_valid[port],
          fence_write[port],
          exp_write_valid[port],
          exp_write[port]
          ));
      check(
          fence_open_valid[port] == exp_open_valid[port] &&
                (!exp_open_valid[port] || fence_open[port] == exp_open[port]),
          $sformatf(
          "port %0d fence report %0d %p, expected %0d %p",
          port,
          fence_open_valid[port],
          fence_open[port],
          exp_open_valid[port],
          exp_open[port]
          ));
    end
    begin
      int unsigned closes_seen[NUM_STREAMS];
      for (int index = 0; index < NUM_STREAMS; index++) begin
        closes_seen[index] = 0;
      end
      for (int port = 0; port < NUM_SLICES; port++) begin
        exp_write_valid[port] = 1'b0;
        exp_open_valid[port]  = 1'b0;
        if (sreq_valid[port] && sreq_ready[port]) begin
          sreq_t flit = sreq[port];
          int    stream = int'(flit.stream);
          if (!(flit.op == SREQ_WRITEBACK && flit.beat)) begin
            hs_seen[port][flit.txn] = rsp_seq_t'(rsp_accepted[port]);
            hs_waiting[port][flit.txn] = adm_expected[port][flit.txn];
          end
          if (flit.op == SREQ_FENCE) begin
            check(model_out[stream] < FENCE_SLOTS, $sformatf(
                  "port %0d: fifth fence of stream %0d accepted", port, stream));
            hs_stamp[port][flit.txn] = '{
                stream: flit.stream,
                epoch: FENCE_EPOCH_W'(model_tail[stream])
            };
            exp_open[port].stamp = hs_stamp[port][flit.txn];
            exp_open[port].closes = flit.fence_kind == FENCE_RELEASE &&
                flit.fence_scope == SCOPE_SYSTEM;
            exp_open[port].epoch = FENCE_EPOCH_W'(model_epoch[stream] + closes_seen[stream]);
            closes_seen[stream] += int'(exp_open[port].closes);
            model_tail[stream]++;
            model_out[stream]++;
            exp_open_valid[port] = 1'b1;
            fences_stamped++;
          end else if ((flit.op == SREQ_WRITEBACK && !flit.beat) || flit.op == SREQ_ATOMIC) begin
            check(!fence_write_block[stream], $sformatf(
                  "port %0d: write of blocked stream %0d accepted", port, stream));
            hs_stamp[port][flit.txn] = '{
                stream: flit.stream,
                epoch: FENCE_EPOCH_W'(model_epoch[stream])
            };
            exp_write[port] = hs_stamp[port][flit.txn];
            exp_write_valid[port] = 1'b1;
            writes_stamped++;
          end
        end
      end
      for (int index = 0; index < NUM_STREAMS; index++) begin
        model_epoch[index] += closes_seen[index];
      end
      for (int port = 0; port < NUM_SLICES; port++) begin
        if (fence_done_valid[port]) begin
          check(model_out[fence_done_stream[port]] > 0, "fence done with none open");
          model_out[fence_done_stream[port]]--;
        end
      end
    end

    // One-flit responses into the crossbar
    if (atm_rsp_valid && atm_rsp_ready) begin
      exp_short[atm_rsp.port].push_back(atm_cur);
    end
    if (burst_port != -2 &&
        ((atm_rsp_valid && !atm_rsp_ready) || (fence_rsp_valid && !fence_rsp_ready))) begin
      burst_refused++;
    end
    if (fence_rsp_valid && fence_rsp_ready) begin
      check(!(atm_rsp_valid && atm_rsp_ready && atm_rsp.port == fence_rsp.port),
            "atomic result and fence completion took one port's queue in one cycle");
      exp_short[fence_rsp.port].push_back(fence_cur);
    end

    // Errors and events
    check_event_order();
    if (evt_log_on && err.valid) begin
      evt_log_port.push_back(int'(err.way));
      evt_log_type.push_back(err.err);
    end
    check(evt_protocol == (err.valid && err.err == ERR_PROTOCOL),
          "o_evt_protocol differs from the protocol events on o_err");
    if (!err.valid) begin
      check(!fence_cancel_valid, "withdrawn write without an event");
    end
    if (err.valid) begin
      int unsigned port = int'(err.way);
      bit          found = 1'b0;
      int          cancel_txn = -1;
      check(err.unit == UNIT_XBAR, "error event unit");
      for (int side = 0; side < 2 && !found; side++) begin
        exp_evt_t evt;
        if (side == 0 ? exp_req_evt[port].size() > 0 : exp_ans_evt[port].size() > 0) begin
          evt = side == 0 ? exp_req_evt[port][0] : exp_ans_evt[port][0];
          if (evt.err == err.err && ERR_SYNDROME_W'(evt.syndrome) == err.syndrome &&
              {evt.granule, 6'd0} == err.addr) begin
            found = 1'b1;
            if (side == 0) begin
              cancel_txn = evt.cancel_txn;
              void'(exp_req_evt[port].pop_front());
            end else begin
              void'(exp_ans_evt[port].pop_front());
            end
          end
        end
      end
      events_seen[int'(err.err)*16+int'(err.syndrome[3:0])]++;
      if (cancel_txn >= 0) begin
        check(fence_cancel_valid && fence_cancel == hs_stamp[port][cancel_txn], $sformatf(
              "port %0d txn %0h: withdrawn write %0d %p, expected %p",
              port,
              cancel_txn,
              fence_cancel_valid,
              fence_cancel,
              hs_stamp[port][cancel_txn]
              ));
        cancels_seen++;
      end else begin
        check(!fence_cancel_valid, $sformatf(
              "port %0d: withdrawn write with event %s", port, err.err.name()));
      end
      check(found, $sformatf(
            "unexpected event %s syndrome %h address %h on port %0d",
            err.err.name(),
            err.syndrome,
            err.addr,
            port
            ));
    end

    // Flits waiting at the crossbar's inputs
    for (int port = 0; port < NUM_SLICES; port++) begin
      offer(port, sreq_valid[port], sreq_ready[port], "request flit");
    end
    offer(NUM_SLICES, trk_rsp_valid, trk_rsp_ready, "tracker response");
    offer(NUM_SLICES + 1, atm_rsp_valid, atm_rsp_ready, "atomic result");
    offer(NUM_SLICES + 2, fence_rsp_valid, fence_rsp_ready, "fence completion");
    offer(NUM_SLICES + 3, snp_msg_valid, snp_msg_ready, "snoop message");
    offer(NUM_SLICES + 4, rcl_msg_valid, rcl_msg_ready, "recall message");

    // Sreq ready only after initialisation
    if (!init_done) begin
      check(sreq_ready == '0, "o_sreq_ready high before i_init_done");
    end

    // Writeback line allocation
    if (lb_alloc) begin
      check(lb_alloc_ready, "line taken while not offered");
      check(line_state[lb_alloc_line] == LS_FREE, "offered line is not free");
      line_state[lb_alloc_line] = LS_WB;
      wb_allocs++;
    end

    // Line buffer writes
    if (lb_wr_valid && lb_wr_ready) begin
      int line = int'(lb_wr.line);
      check(line_state[line] == LS_WB || line_state[line] == LS_ENGINE, $sformatf(
            "write to line %0d in state %s", line, line_state[line].name()));
      line_data[line][lb_wr.beat]   = lb_wr.data;
      line_poison[line][lb_wr.beat] = lb_wr.poison;
    end

    // Line buffer reads
    lb_rdata_valid_n = lb_rd_valid && lb_rd_ready;
    if (lb_rd_valid && lb_rd_ready) begin
      int line = int'(lb_rd.line);
      check(line_state[line] == LS_FILL && line_read_allowed[line], $sformatf(
            "read of line %0d that no accepted data response names", line));
      lb_rdata_n.data   = line_data[line][lb_rd.beat];
      lb_rdata_n.poison = line_poison[line][lb_rd.beat];
      if (lb_rd.beat) begin
        line_free_allowed[line] = 1'b1;
      end
    end else begin
      lb_rdata_n = 'x;
    end

    // Line frees by the crossbar
    if (lb_free_valid) begin
      int line = int'(lb_free_line);
      if (line_state[line] == LS_WB) begin
        check(wb_line_frees < broken_wb, $sformatf(
              "crossbar freed writeback line %0d with no broken writeback", line));
        wb_line_frees++;
      end else begin
        check(line_xbar_frees[line] && line_free_allowed[line], $sformatf(
              "crossbar freed line %0d before its last read or without a request", line));
      end
      line_state[line] = LS_FREE;
      line_xbar_frees[line] = 1'b0;
    end

    // Admissions
    if (trk_adm_valid) begin
      bit is_wb = trk_adm.op inside {SREQ_WRITEBACK, SREQ_EVICT};
      int entry = free_entry();
      check(is_wb ? trk_adm_ready_wb : trk_adm_ready_read, "admission without class ready");
      check_admission(is_wb ? DEST_WB : DEST_READ, '0, trk_adm);
      check(trk_adm.rsp_seen == hs_seen[trk_adm.port][trk_adm.txn], $sformatf(
            "port %0d txn %0h admitted with %0d responses accepted, %0d at its handshake",
            trk_adm.port,
            trk_adm.txn,
            trk_adm.rsp_seen,
            hs_seen[trk_adm.port][trk_adm.txn]
            ));
      hs_waiting[trk_adm.port][trk_adm.txn] = 1'b0;
      adm_expected[trk_adm.port][trk_adm.txn] = 1'b0;
      seen_checked++;
      if (trk_adm.op == SREQ_WRITEBACK) begin
        check(trk_adm_stamp == hs_stamp[trk_adm.port][trk_adm.txn], $sformatf(
              "writeback port %0d txn %0h stamp %p, expected %p",
              trk_adm.port,
              trk_adm.txn,
              trk_adm_stamp,
              hs_stamp[trk_adm.port][trk_adm.txn]
              ));
      end
      if (adm_log_on) begin
        adm_log_port.push_back(int'(trk_adm.port));
        adm_log_cycle.push_back(longint'(cycle));
      end
      check(entry >= 0, "tracker model overflow");
      if (entry >= 0) begin
        trk_req_t req;
        entry_busy[entry] = 1'b1;
        entry_line[entry] = -1;
        entry_wb_line[entry] = trk_adm.op == SREQ_WRITEBACK ? int'(trk_adm.wb_line) : -1;
        done_due[entry] = -1;
        req.port = int'(trk_adm.port);
        req.txn = trk_adm.txn;
        req.op = trk_adm.op;
        req.entry = entry;
        req.wb_line = entry_wb_line[entry];
        req.granule = trk_adm.granule;
        trk_pending.push_back(req);
        entries_used++;
      end
    end
    if (atm_adm_valid) begin
      check(atm_adm_ready, "atomic admission without ready");
      check_admission(DEST_ATOMIC, atm_adm, '0);
      hs_waiting[atm_adm.port][atm_adm.txn] = 1'b0;
      adm_expected[atm_adm.port][atm_adm.txn] = 1'b0;
      if (adm_log_on) begin
        adm_log_port.push_back(int'(atm_adm.port));
        adm_log_cycle.push_back(longint'(cycle));
      end
    end
    if (fence_adm_valid) begin
      check(fence_adm_ready, "fence admission without ready");
      check_admission(DEST_FENCE, fence_adm, '0);
      hs_waiting[fence_adm.port][fence_adm.txn] = 1'b0;
      adm_expected[fence_adm.port][fence_adm.txn] = 1'b0;
      if (adm_log_on) begin
        adm_log_port.push_back(int'(fence_adm.port));
        adm_log_cycle.push_back(longint'(cycle));
      end
    end

    // The count the tracker may free slots under never passes a request still waiting for
    // admission, nor the responses accepted.
    for (int port = 0; port < NUM_SLICES; port++) begin
      rsp_seq_t ahead;
      ahead = rsp_seq_t'(rsp_accepted[port]) - trk_rsp_cleared[port];
      check(!ahead[RSP_SEQ_W-1], $sformatf("port %0d cleared count %0d passes %0d accepted", port,
                                           trk_rsp_cleared[port], rsp_accepted[port]));
      for (int txn = 0; txn < 256; txn++) begin
        if (hs_waiting[port][txn]) begin
          ahead = hs_seen[port][txn] - trk_rsp_cleared[port];
          check(!ahead[RSP_SEQ_W-1], $sformatf(
                "port %0d cleared count %0d passes txn %0h, which saw %0d and waits for admission",
                port,
                trk_rsp_cleared[port],
                txn,
                hs_seen[port][txn]
                ));
        end
      end
    end

    // Tracker responses into the crossbar
    if (trk_rsp_valid && trk_rsp_ready) begin
      exp_rsp_t exp;
      exp.rsp = trk_rsp;
      exp.granule = trk_rsp_granule;
      for (int beat = 0; beat < BEATS_PER_GRANULE; beat++) begin
        if (trk_rsp.op == SRSP_DATA && !trk_rsp.poison_all) begin
          exp.data[beat]   = line_data[trk_rsp.line][beat];
          exp.poison[beat] = line_poison[trk_rsp.line][beat];
        end else begin
          exp.data[beat]   = '0;
          exp.poison[beat] = trk_rsp.op == SRSP_DATA ? '1 : '0;
        end
      end
      if (trk_rsp.op == SRSP_DATA) begin
        line_read_allowed[trk_rsp.line] = !trk_rsp.poison_all;
        line_xbar_frees[trk_rsp.line]   = trk_rsp.free_line;
        line_free_allowed[trk_rsp.line] = trk_rsp.poison_all;
      end
      exp_rsp[trk_rsp.port].push_back(exp);
    end

    // Done reports
    if (trk_rsp_done_valid) begin
      int entry = int'(trk_rsp_done_entry);
      check(entry_busy[entry] && done_due[entry] >= 0, $sformatf(
            "done for entry %0d before its last beat was accepted", entry));
      if (entry_busy[entry]) begin
        entry_busy[entry] = 1'b0;
        if (entry_line[entry] >= 0 && !entry_xbar_frees[entry]) begin
          line_state[entry_line[entry]] = LS_FREE;
        end
        if (entry_wb_line[entry] >= 0) begin
          line_state[entry_wb_line[entry]] = LS_FREE;
        end
      end
    end
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      if (entry_busy[entry] && done_due[entry] >= 0) begin
        check(longint'(cycle) - done_due[entry] < longint'(DONE_LIMIT), $sformatf(
              "entry %0d not reported done", entry));
      end
    end

    // Slice response channels
    done_next = '0;
    for (int port = 0; port < NUM_SLICES; port++) begin
      if (srsp_valid[port] && ssnp_valid[port] && exp_rsp[port].size() > 0 &&
          srsp[port].op inside {SRSP_DATA, SRSP_COMP, SRSP_WB_COMP}) begin
        check(exp_rsp[port][0].granule != ssnp[port].granule, $sformatf(
              "port %0d: response %s txn %0h and message id %0h for granule %0h valid together",
              port,
              srsp[port].op.name(),
              srsp[port].txn,
              ssnp[port].id,
              ssnp[port].granule
              ));
      end
      check(
          fence_taken[port] == (srsp_valid[port] && srsp_ready[port] &&
                                  srsp[port].op == SRSP_FENCE),
          $sformatf("port %0d: fence acceptance report differs from the pins", port));
      if (srsp_valid[port] && srsp_ready[port]) begin
        srsp_t got = srsp[port];
        if (srsp_log_on) begin
          srsp_log_port.push_back(port);
          srsp_log_cycle.push_back(longint'(cycle));
        end
        if (got.op == SRSP_ERROR) begin
          check(exp_err_rsp[port].size() > 0 && exp_err_rsp[port][0].txn == got.txn, $sformatf(
                "port %0d unexpected error response txn %0h", port, got.txn));
          check(got.beat == 1'b0 && got.last, "error response is one beat");
          if (exp_err_rsp[port].size() > 0) begin
            txn_busy[port][exp_err_rsp[port][0].txn] = 1'b0;
            void'(exp_err_rsp[port].pop_front());
          end
        end else if (got.op inside {SRSP_ATOMIC, SRSP_FENCE}) begin
          check(exp_short[port].size() > 0, $sformatf(
                "port %0d one-flit response %s with none expected", port, got.op.name()));
          if (exp_short[port].size() > 0) begin
            short_t exp = exp_short[port].pop_front();
            check(
                got.op == exp.rsp.op && got.txn == exp.rsp.txn && !got.beat && got.last &&
                      got.data == {192'd0, exp.rsp.data} && got.poison == {3'd0, exp.rsp.poison},
                $sformatf("port %0d one-flit response %p, expected %p", port, got, exp.rsp));
            if (exp.frees) begin
              txn_busy[port][exp.rsp.txn] = 1'b0;
            end
            if (exp.frees && got.op == SRSP_ATOMIC) begin
              atm_gen_out[port]--;
            end
            if (exp.frees && got.op == SRSP_FENCE) begin
              done_next[port] = 1'b1;
              done_next_stream[port] = exp.stream;
            end
            short_rsps++;
          end
        end else if (exp_rsp[port].size() == 0) begin
          check(1'b0, $sformatf("port %0d response with none expected", port));
        end else begin
          exp_rsp_t exp = exp_rsp[port][0];
          bit       two = exp.rsp.op == SRSP_DATA;
          bit       last = !two || rsp_beat[port] == 1;
          check(got.op == exp.rsp.op && got.txn == exp.rsp.txn && got.state == exp.rsp.state,
                $sformatf(
                "port %0d response op %s txn %0h, expected op %s txn %0h",
                port,
                got.op.name(),
                got.txn,
                exp.rsp.op.name(),
                exp.rsp.txn
                ));
          check(got.beat == 1'(rsp_beat[port]) && got.last == last, $sformatf(
                "port %0d response beat %0d last %0d", port, got.beat, got.last));
          if (two) begin
            check(
                got.poison == exp.poison[rsp_beat[port]] &&
                      (exp.rsp.poison_all || got.data == exp.data[rsp_beat[port]]),
                $sformatf("port %0d data beat %0d differs from the line", port, rsp_beat[port]));
          end
          if (last) begin
            rsp_accepted[port]++;
            rsp_beat[port] = 0;
            done_due[exp.rsp.entry] = longint'(cycle);
            txn_busy[port][exp.rsp.txn] = 1'b0;
            void'(exp_rsp[port].pop_front());
          end else begin
            rsp_beat[port] = 1;
          end
        end
      end
    end

    // Engine reports
    if (snp_msg_rsp_valid || rcl_msg_rsp_valid) begin
      for (int which = 0; which < 2; which++) begin
        slice_snp_rsp_t got = which == 0 ? snp_msg_rsp : rcl_msg_rsp;
        bit valid = which == 0 ? snp_msg_rsp_valid : rcl_msg_rsp_valid;
        if (valid) begin
          int      id = int'(got.id);
          answer_t ans = id_answer[id];
          check(msg_is_recall(got.id) == (which == 1), "report went to the wrong engine");
          check(id_busy[id] && id_answered[id], $sformatf("report for id %0h not answered", id));
          check(got.state == ans.state && got.dirty == ans.dirty && got.poisoned == ans.poisoned,
                $sformatf(
                "report for id %0h: got %p expected state %s dirty %0d poison %0d",
                id,
                got,
                ans.state.name(),
                ans.dirty,
                ans.poisoned
                ));
          if (ans.dirty) begin
            for (int beat = 0; beat < BEATS_PER_GRANULE; beat++) begin
              check(
                  line_data[id_line[id]][beat] == ans.data[beat] &&
                        line_poison[id_line[id]][beat] == ans.poison[beat],
                  $sformatf(
                  "dirty beat %0d of id %0h not in line %0d at report", beat, id, id_line[id]));
            end
          end
          id_busy[id] = 1'b0;
          line_state[id_line[id]] = LS_FREE;
        end
      end
    end

    // Snoop egress at the slices
    for (int port = 0; port < NUM_SLICES; port++) begin
      if (ssnp_valid[port] && !ssnp_waiting[port]) begin
        ssnp_shown[port] = longint'(cycle);
      end
      ssnp_waiting[port] = ssnp_valid[port] && !ssnp_ready[port];
      if (!init_done) begin
        check(!ssnp_valid[port] && !srsp_valid[port] && !ssnp_rsp_ready[port],
              "slice outputs active before i_init_done");
      end else begin
        check(ssnp_rsp_ready[port], "o_ssnp_rsp_ready low after initialisation");
      end
      if (ssnp_valid[port] && ssnp_ready[port]) begin
        ssnp_t got = ssnp[port];
        bit    is_recall = got.op == SSNP_RECALL;
        ssnp_log.push_back(got);
        ssnp_log_cycle.push_back(longint'(cycle));
        if (rsp_beat[port] == 1 && exp_rsp[port].size() > 0) begin
          check(exp_rsp[port][0].granule != got.granule, $sformatf(
                "port %0d: message id %0h taken between the beats of a response for its granule",
                port,
                got.id
                ));
        end
        for (int index = 0; index < exp_rsp[port].size(); index++) begin
          if (exp_rsp[port][index].granule == got.granule &&
              exp_rsp[port][index].rsp.op != SRSP_ERROR) begin
            order_meetings++;
            break;
          end
        end
        if (is_recall) begin
          check(exp_rcl_q[port].size() > 0 && got == exp_rcl_q[port][0], $sformatf(
                "port %0d recall message out of order: %p", port, got));
          for (int index = 0; index < snp_entry_cycle[port].size(); index++) begin
            check(snp_entry_cycle[port][index] >= ssnp_shown[port], $sformatf(
                  "port %0d recall message went ahead of a queued snoop", port));
          end
          if (exp_rcl_q[port].size() > 0) begin
            void'(exp_rcl_q[port].pop_front());
          end
        end else begin
          check(exp_snp_q[port].size() > 0 && got == exp_snp_q[port][0], $sformatf(
                "port %0d snoop message out of order: %p", port, got));
          if (exp_snp_q[port].size() > 0) begin
            void'(exp_snp_q[port].pop_front());
            void'(snp_entry_cycle[port].pop_front());
          end
        end
        msgs_out[port]++;
        check(msgs_out[port] <= ANSWER_SLOTS, $sformatf(
              "port %0d has %0d messages unanswered", port, msgs_out[port]));
        make_answer(port, got);
      end
    end

    // Engine messages into the crossbar
    if (snp_msg_valid && snp_msg_ready) begin
      exp_snp_q[snp_msg.port].push_back(snp_msg.msg);
      snp_entry_cycle[snp_msg.port].push_back(longint'(cycle));
    end
    if (rcl_msg_valid && rcl_msg_ready) begin
      exp_rcl_q[rcl_msg.port].push_back(rcl_msg.msg);
    end

    // Snoop answers
    for (int port = 0; port < NUM_SLICES; port++) begin
      if (ssnp_rsp_valid[port] && ssnp_rsp_ready[port]) begin
        ssnp_rsp_t flit = answer_q[port].pop_front();
        if (!flit.dirty || flit.beat || answer_cut[flit.id]) begin
          if (id_busy[flit.id] && !id_answered[flit.id]) begin
            msgs_out[port]--;
          end
          id_answered[flit.id] = 1'b1;
        end
      end
    end

    // DRIVE NEXT CYCLE
    // Slice request channels
    for (int port = 0; port < NUM_SLICES; port++) begin
      bit took = sreq_valid[port] && sreq_ready[port];
      if (took) begin
        void'(send_q[port].pop_front());
      end
      if (gen_budget[port] > 0 && send_q[port].size() < 3 && chance(gen_pct[port])) begin
        gen_request(port, rnd(mix_read + mix_wb + mix_evict + mix_atomic + mix_fence + mix_bad));
        gen_budget[port]--;
      end
      if (!sreq_valid[port] || took) begin
        if (send_q[port].size() > 0 && chance(req_pct[port])) begin
          sreq_valid_n[port] = 1'b1;
          sreq_n[port] = send_q[port][0];
        end else begin
          sreq_valid_n[port] = 1'b0;
          sreq_n[port] = 'x;
        end
      end
      srsp_ready_n[port] = chance(srsp_ready_pct[port]);
      ssnp_ready_n[port] = chance(ssnp_ready_pct[port]);
    end

    // Snoop answer channels
    for (int port = 0; port < NUM_SLICES; port++) begin
      bit took = ssnp_rsp_valid[port] && ssnp_rsp_ready[port];

      if (!ssnp_rsp_valid[port] || took) begin
        if (answer_q[port].size() > 0 && chance(answer_pct)) begin
          ssnp_rsp_valid_n[port] = 1'b1;
          ssnp_rsp_n[port] = answer_q[port][0];
        end else begin
          ssnp_rsp_valid_n[port] = 1'b0;
          ssnp_rsp_n[port] = 'x;
        end
      end
    end

    // Tracker
    trk_adm_ready_read_n = chance(trk_ready_pct) && entries_free() > 2;
    trk_adm_ready_wb_n   = chance(trk_ready_pct) && entries_free() > 1;
    atm_adm_ready_n      = chance(atm_ready_pct);
    fence_adm_ready_n    = chance(fence_ready_pct);
    if (!trk_rsp_valid || trk_rsp_ready) begin
      trk_rsp_valid_n = 1'b0;
      trk_rsp_n = 'x;
      trk_rsp_granule_n = 'x;
      if (trk_pending.size() > 0 && chance(trk_rsp_pct) && free_lines() > 2) begin
        int       index = int'(rnd(trk_pending.size()));
        trk_req_t req = trk_pending[index];
        trk_rsp_t rsp;
        trk_pending.delete(index);
        rsp = '0;
        rsp.port = SLICE_W'(req.port);
        rsp.entry = TRK_ID_W'(req.entry);
        rsp.txn = req.txn;
        case (req.op)
          SREQ_WRITEBACK: rsp.op = SRSP_WB_COMP;
          SREQ_EVICT: rsp.op = SRSP_COMP;
          SREQ_CLEAN_UNIQUE: rsp.op = chance(50) ? SRSP_COMP : SRSP_DATA;
          default: rsp.op = SRSP_DATA;
        endcase
        rsp.state = req.op == SREQ_READ_SHARED ? GS_S : GS_U;
        if (rsp.op == SRSP_DATA) begin
          int line = take_line(LS_FILL);
          rsp.has_data = 1'b1;
          rsp.poison_all = chance(10);
          rsp.free_line = chance(50);
          rsp.line = LINE_ID_W'(line);
          for (int beat = 0; beat < BEATS_PER_GRANULE; beat++) begin
            line_data[line][beat]   = rnd_beat();
            line_poison[line][beat] = chance(10) ? beat_poison_t'(rnd(16)) : '0;
          end
          entry_line[req.entry] = line;
          entry_xbar_frees[req.entry] = rsp.free_line;
        end
        trk_rsp_valid_n = 1'b1;
        trk_rsp_n = rsp;
        trk_rsp_granule_n = req.granule;
      end
    end

    // Engines
    if (!snp_msg_valid || snp_msg_ready) begin
      slice_snp_t message;
      snp_msg_valid_n = 1'b0;
      snp_msg_n = 'x;
      if (chance(snp_gen_pct) && new_message(1'b0, message)) begin
        snp_msg_valid_n = 1'b1;
        snp_msg_n = message;
      end
    end
    if (!rcl_msg_valid || rcl_msg_ready) begin
      slice_snp_t message;
      rcl_msg_valid_n = 1'b0;
      rcl_msg_n = 'x;
      if (chance(rcl_gen_pct) && new_message(1'b1, message)) begin
        rcl_msg_valid_n = 1'b1;
        rcl_msg_n = message;
      end
    end

    // Atomic unit and fence engine
    if (!atm_rsp_valid || atm_rsp_ready) begin
      atm_rsp_valid_n = 1'b0;
      atm_rsp_n = 'x;
      if (burst_port == -1 && atm_pending.size() > 0) begin
        atm_cur = atm_pending.pop_front();
        atm_rsp_valid_n = 1'b1;
        atm_rsp_n = atm_cur.rsp;
      end else if (burst_port == -2 && atm_pending.size() > 0 && chance(atm_rsp_pct)) begin
        int index = int'(rnd(atm_pending.size()));
        atm_cur = atm_pending[index];
        atm_pending.delete(index);
        atm_rsp_valid_n = 1'b1;
        atm_rsp_n = atm_cur.rsp;
      end
    end
    if (!fence_rsp_valid || fence_rsp_ready) begin
      fence_rsp_valid_n = 1'b0;
      fence_rsp_n = 'x;
      if (burst_port >= 0) begin
        fence_cur.rsp = '0;
        fence_cur.rsp.port = SLICE_W'(burst_port);
        fence_cur.rsp.op = SRSP_FENCE;
        fence_cur.rsp.txn = SLICE_TXN_W'(rnd(256));
        fence_cur.frees = 1'b0;
        fence_cur.stream = 0;
        fence_rsp_valid_n = 1'b1;
        fence_rsp_n = fence_cur.rsp;
      end else if (burst_port == -2 && fence_pending.size() > 0 && chance(fence_rsp_pct)) begin
        int index = int'(rnd(fence_pending.size()));
        fence_cur = fence_pending[index];
        fence_pending.delete(index);
        fence_rsp_valid_n = 1'b1;
        fence_rsp_n = fence_cur.rsp;
      end
    end
    fence_done_valid_n = done_next;
    for (int port = 0; port < NUM_SLICES; port++) begin
      fence_done_stream_n[port] = STREAM_W'(done_next_stream[port]);
    end
    for (int index = 0; index < NUM_STREAMS; index++) begin
      fence_write_block_n[index] = chance(block_pct);
    end

    // Line buffer ports
    lb_wr_ready_n = chance(lb_wr_ready_pct);
    lb_rd_ready_n = chance(lb_rd_ready_pct);
    begin
      int line = -1;
      int start = int'(rnd(NUM_LINES));
      for (int offset = 0; offset < NUM_LINES && line < 0; offset++) begin
        if (line_state[(start+offset)%NUM_LINES] == LS_FREE) begin
          line = (start + offset) % NUM_LINES;
        end
      end
      lb_alloc_ready_n = line >= 0 && chance(lb_alloc_pct);
      lb_alloc_line_n  = line >= 0 ? LINE_ID_W'(line) : '0;
    end
  endtask

  function automatic int entries_free();
    int count = 0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      count += entry_busy[entry] ? 0 : 1;
    end
    return count;
  endfunction

  // CLOCK EDGES
  // Every edge runs the models from this one process, and the test sequence waits for ticked,
  // which fires before the edge's nonblocking updates. Called from the sequence itself, tick()
  // would be inlined at each call, which made the bench's C++ over 300 MB.
  event        ticked;
  bit          ticking = 1'b0;
  int unsigned edges = 0;

  initial begin
    forever begin
      @(posedge clk);
      edges++;
      if (edges > WATCHDOG_CYCLES) begin
        $display("ERROR cycle %0d: watchdog after %0d clock edges", cycle, edges - 1);
        $fatal(1, "tb_slice_xbar: watchdog");
      end
      if (ticking) begin
        tick();
      end
      ->ticked;
    end
  end

  // SETTINGS
  task automatic set_random_traffic();
    for (int port = 0; port < NUM_SLICES; port++) begin
      gen_pct[port] = 30;
      gen_budget[port] = 1 << 30;
      req_pct[port] = 80;
      srsp_ready_pct[port] = 70;
      ssnp_ready_pct[port] = 70;
    end
    mix_read = 30;
    mix_wb = 20;
    mix_evict = 15;
    mix_atomic = 10;
    mix_fence = 5;
    mix_bad = 8;
    trk_ready_pct = 70;
    trk_rsp_pct = 60;
    atm_ready_pct = 60;
    fence_ready_pct = 60;
    snp_gen_pct = 30;
    rcl_gen_pct = 30;
    answer_pct = 70;
    dirty_pct = 40;
    odd_answer_pct = 3;
    same_granule_pct = 30;
    lb_wr_ready_pct = 85;
    lb_rd_ready_pct = 85;
    lb_alloc_pct = 70;
    force_port = -1;
    atm_rsp_pct = 50;
    fence_rsp_pct = 50;
    block_pct = 3;
  endtask

  task automatic set_quiet();
    for (int port = 0; port < NUM_SLICES; port++) begin
      gen_pct[port] = 0;
      gen_budget[port] = 0;
      req_pct[port] = 100;
      srsp_ready_pct[port] = 100;
      ssnp_ready_pct[port] = 100;
    end
    trk_ready_pct = 100;
    trk_rsp_pct = 100;
    atm_ready_pct = 100;
    fence_ready_pct = 100;
    snp_gen_pct = 0;
    rcl_gen_pct = 0;
    answer_pct = 100;
    odd_answer_pct = 0;
    same_granule_pct = 0;
    lb_wr_ready_pct = 100;
    lb_rd_ready_pct = 100;
    lb_alloc_pct = 100;
    force_port = -1;
    atm_rsp_pct = 100;
    fence_rsp_pct = 100;
    block_pct = 0;
  endtask

  function automatic bit idle();
    bit busy = 1'b0;
    for (int port = 0; port < NUM_SLICES; port++) begin
      busy |= send_q[port].size() > 0 || exp_adm[port].size() > 0;
      busy |= exp_req_evt[port].size() > 0 || exp_ans_evt[port].size() > 0;
      busy |= exp_err_rsp[port].size() > 0 || exp_rsp[port].size() > 0;
      busy |= exp_snp_q[port].size() > 0 || exp_rcl_q[port].size() > 0;
      busy |= answer_q[port].size() > 0;
      busy |= sreq_valid[port] || ssnp_rsp_valid[port];
    end
    busy |= trk_pending.size() > 0 || trk_rsp_valid || snp_msg_valid || rcl_msg_valid;
    busy |= atm_pending.size() > 0 || fence_pending.size() > 0 || atm_rsp_valid || fence_rsp_valid;
    for (int port = 0; port < NUM_SLICES; port++) begin
      busy |= exp_short[port].size() > 0;
    end
    for (int index = 0; index < NUM_STREAMS; index++) begin
      busy |= model_out[index] != 0;
    end
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      busy |= entry_busy[entry];
    end
    for (int id = 0; id < NUM_MSG_IDS; id++) begin
      busy |= id_busy[id];
    end
    for (int line = 0; line < NUM_LINES; line++) begin
      busy |= line_xbar_frees[line];
    end
    return !busy;
  endfunction

  task automatic run(int unsigned cycles);
    repeat (cycles) @(ticked);
  endtask

  task automatic drain(string phase);
    int unsigned waited = 0;
    set_quiet();
    while (!idle() && waited < DRAIN_LIMIT) begin
      run(1);
      waited++;
    end
    check(idle(), $sformatf("%s: traffic did not drain within %0d cycles", phase, DRAIN_LIMIT));
    run(8);
  endtask

  task automatic clear_models();
    for (int port = 0; port < NUM_SLICES; port++) begin
      rsp_accepted[port] = 0;
      for (int txn = 0; txn < 256; txn++) begin
        hs_waiting[port][txn]   = 1'b0;
        adm_expected[port][txn] = 1'b0;
      end
      send_q[port].delete();
      exp_adm[port].delete();
      exp_req_evt[port].delete();
      exp_ans_evt[port].delete();
      exp_err_rsp[port].delete();
      exp_rsp[port].delete();
      exp_snp_q[port].delete();
      exp_rcl_q[port].delete();
      snp_entry_cycle[port].delete();
      msgs_out[port] = 0;
      ssnp_waiting[port] = 1'b0;
      answer_q[port].delete();
      rsp_beat[port] = 0;
      for (int txn = 0; txn < 256; txn++) begin
        txn_busy[port][txn] = 1'b0;
      end
    end
    clear_event_order();
    trk_pending.delete();
    atm_pending.delete();
    fence_pending.delete();
    for (int port = 0; port < NUM_SLICES; port++) begin
      atm_gen_out[port] = 0;
    end
    for (int port = 0; port < NUM_SLICES; port++) begin
      exp_short[port].delete();
    end
    for (int index = 0; index < NUM_STREAMS; index++) begin
      model_epoch[index] = 0;
      model_tail[index]  = 0;
      model_out[index]   = 0;
    end
    exp_write_valid = '0;
    exp_open_valid = '0;
    done_next = '0;
    atm_rsp_valid_n = 1'b0;
    fence_rsp_valid_n = 1'b0;
    fence_done_valid_n = '0;
    fence_write_block_n = '0;
    for (int entry = 0; entry < NUM_TRACKERS; entry++) begin
      entry_busy[entry] = 1'b0;
      done_due[entry]   = -1;
    end
    for (int id = 0; id < NUM_MSG_IDS; id++) begin
      id_busy[id] = 1'b0;
      id_line[id] = '0;
    end
    for (int line = 0; line < NUM_LINES; line++) begin
      line_state[line] = LS_FREE;
      line_xbar_frees[line] = 1'b0;
    end
    wb_allocs = 0;
    wb_admitted = 0;
    broken_wb = 0;
    wb_line_frees = 0;
    sreq_valid_n = '0;
    ssnp_rsp_valid_n = '0;
    trk_rsp_valid_n = 1'b0;
    snp_msg_valid_n = 1'b0;
    rcl_msg_valid_n = 1'b0;
    lb_alloc_ready_n = 1'b0;
    lb_rdata_valid_n = 1'b0;
  endtask

  task automatic reset_dut(int unsigned init_cycles);
    rst_n_n = 1'b0;
    init_done_n = 1'b0;
    clear_models();
    ticking = 1'b0;
    repeat (4) @(ticked);
    rst_n_n = 1'b1;
    ticking = 1'b1;
    repeat (init_cycles) @(ticked);
    init_done_n = 1'b1;
  endtask

  // DIRECTED: ROUND ROBIN WITHOUT BUBBLES
  task automatic test_round_robin();
    int unsigned per_port = PIN_DEPTH + REQ_QUEUE_DEPTH;
    int unsigned total = per_port * NUM_SLICES;
    set_quiet();
    mix_read = 1;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    trk_ready_pct = 0;
    for (int port = 0; port < NUM_SLICES; port++) begin
      gen_pct[port] = 100;
      gen_budget[port] = per_port;
    end
    run(40);
    for (int port = 0; port < NUM_SLICES; port++) begin
      check(!sreq_ready[port], $sformatf("round robin: port %0d queue not full", port));
    end
    adm_log_port.delete();
    adm_log_cycle.delete();
    adm_log_on = 1'b1;
    trk_ready_pct = 100;
    run(total + 10);
    adm_log_on = 1'b0;
    check(adm_log_port.size() == total, $sformatf(
          "round robin: %0d admissions, expected %0d", adm_log_port.size(), total));
    for (int index = 1; index < adm_log_port.size(); index++) begin
      check(adm_log_cycle[index] == adm_log_cycle[index-1] + 1, $sformatf(
            "round robin: bubble before admission %0d", index));
      check(adm_log_port[index] == (adm_log_port[index-1] + 1) % NUM_SLICES, $sformatf(
            "round robin: port %0d followed port %0d", adm_log_port[index], adm_log_port[index-1]));
    end
    drain("round robin");
  endtask

  // DIRECTED: CLASS READINESS AND BLOCKED DESTINATIONS
  task automatic test_class_ready();
    int unsigned admitted_before;
    set_quiet();
    mix_read = 0;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    trk_ready_pct = 0;
    atm_ready_pct = 0;
    fence_ready_pct = 0;
    // ports 0-3 reads, 4-5 evicts, 6 an atomic then reads, 7 a fence
    for (int port = 0; port < NUM_SLICES; port++) begin
      mix_read  = port < 4 || port == 6 ? 1 : 0;
      mix_evict = port inside {4, 5} ? 1 : 0;
      if (port == 6) begin
        mix_read   = 0;
        mix_atomic = 1;
        gen_request(port, 0);
        mix_atomic = 0;
        mix_read   = 1;
      end
      mix_fence = port == 7 ? 1 : 0;
      for (int count = 0; count < 3; count++) begin
        gen_request(port, 0);
      end
    end
    run(30);
    adm_log_port.delete();
    adm_log_cycle.delete();
    adm_log_on = 1'b1;
    fence_ready_pct = 100;
    // writeback class only: evicts and the fence go, reads and the atomic wait
    trk_adm_ready_read_n = 1'b0;
    trk_adm_ready_wb_n = 1'b1;
    for (int cycle_count = 0; cycle_count < 20; cycle_count++) begin
      @(ticked);
      trk_adm_ready_read_n = 1'b0;
      trk_adm_ready_wb_n   = 1'b1;
    end
    admitted_before = adm_log_port.size();
    check(admitted_before == 9, $sformatf(
          "class ready: %0d admitted with only the writeback class", admitted_before));
    for (int index = 0; index < adm_log_port.size(); index++) begin
      check(adm_log_port[index] inside {4, 5, 7}, $sformatf(
            "class ready: port %0d admitted while its class was not ready", adm_log_port[index]));
    end
    // read class: ports 0-3 go, port 6 stays behind its atomic
    for (int cycle_count = 0; cycle_count < 20; cycle_count++) begin
      @(ticked);
      trk_adm_ready_read_n = 1'b1;
      trk_adm_ready_wb_n   = 1'b0;
    end
    check(adm_log_port.size() == admitted_before + 12, $sformatf(
          "class ready: %0d admitted after the read class", adm_log_port.size()));
    check(exp_adm[6].size() == 4, "class ready: port 6 passed its blocked atomic");
    adm_log_on = 1'b0;
    adm_log_port.delete();
    adm_log_cycle.delete();
    drain("class ready");
  endtask

  // DIRECTED: RESPONSE STREAM ON ONE PORT
  task automatic test_response_stream();
    int unsigned count = 8;
    set_quiet();
    mix_read = 1;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    trk_rsp_pct = 0;
    gen_pct[2] = 100;
    gen_budget[2] = count;
    run(40);
    check(trk_pending.size() == count, "response stream: reads not admitted");
    // the tracker model answers reads on port 2 with data only
    for (int index = 0; index < trk_pending.size(); index++) begin
      trk_pending[index].op = SREQ_READ_UNIQUE;
    end
    srsp_log_port.delete();
    srsp_log_cycle.delete();
    srsp_log_on = 1'b1;
    trk_rsp_pct = 100;
    run(60);
    srsp_log_on = 1'b0;
    check(srsp_log_port.size() == 2 * count, $sformatf(
          "response stream: %0d beats", srsp_log_port.size()));
    for (int index = 1; index < srsp_log_cycle.size(); index++) begin
      check(srsp_log_cycle[index] == srsp_log_cycle[index-1] + 1, $sformatf(
            "response stream: gap before beat %0d", index));
    end
    drain("response stream");
  endtask

  // DIRECTED: SNOOP MESSAGES AHEAD OF RECALL MESSAGES
  // Recall A is shown to a stalled slice first and keeps its place. Snoop B,
  // recall C and snoop D then queue behind it, so the slice sees A B D C.
  task automatic test_snoop_priority();
    slice_snp_t message[4];
    set_quiet();
    force_port = 3;
    ssnp_ready_pct[3] = 0;
    check(new_message(1'b1, message[0]) && new_message(1'b0, message[1]) && new_message(
          1'b1, message[2]) && new_message(1'b0, message[3]), "snoop priority: no message ids");
    @(ticked);
    rcl_msg_valid_n = 1'b1;
    rcl_msg_n = message[0];
    @(ticked);
    rcl_msg_valid_n = 1'b0;
    run(3);
    snp_msg_valid_n = 1'b1;
    snp_msg_n = message[1];
    rcl_msg_valid_n = 1'b1;
    rcl_msg_n = message[2];
    @(ticked);
    snp_msg_valid_n = 1'b1;
    snp_msg_n = message[3];
    rcl_msg_valid_n = 1'b0;
    @(ticked);
    snp_msg_valid_n = 1'b0;
    run(4);
    ssnp_log.delete();
    ssnp_ready_pct[3] = 100;
    run(20);
    check(ssnp_log.size() == 4, $sformatf("snoop priority: %0d messages", ssnp_log.size()));
    if (ssnp_log.size() == 4) begin
      check(
          ssnp_log[0] == message[0].msg && ssnp_log[1] == message[1].msg &&
                ssnp_log[2] == message[3].msg && ssnp_log[3] == message[2].msg,
          "snoop priority: slice saw the messages in the wrong order");
    end
    drain("snoop priority");
  endtask

  // DIRECTED: ANSWER SLOTS, UNKNOWN IDS AND A BROKEN DIRTY ANSWER
  task automatic test_answer_errors();
    slice_snp_t  message  [ANSWER_SLOTS+2];
    ssnp_rsp_t   flit;
    int unsigned port = 5;
    set_quiet();
    force_port = int'(port);
    answer_pct = 0;
    dirty_pct  = 100;
    no_poison  = 1'b1;
    for (int index = 0; index < ANSWER_SLOTS + 2; index++) begin
      check(new_message(1'b0, message[index]), "answer errors: no message ids");
    end
    // every slot taken, so the last two messages wait at the agent
    for (int index = 0; index < ANSWER_SLOTS + 2; index++) begin
      @(ticked);
      snp_msg_valid_n = 1'b1;
      snp_msg_n = message[index];
    end
    @(ticked);
    snp_msg_valid_n = 1'b0;
    run(10);
    check(msgs_out[port] == ANSWER_SLOTS, $sformatf(
          "answer errors: %0d messages sent with %0d slots", msgs_out[port], ANSWER_SLOTS));
    // an unknown id, dirty, goes first and is dropped with one event
    flit = '0;
    flit.id = msg_id_of_snoop(SNP_ID_W'(NUM_SNP_TRACKERS - 1));
    if (id_busy[flit.id]) begin
      flit.id = msg_id_of_recall(RCL_ID_W'(NUM_RECALL - 1), GIDX_W'(31));
    end
    flit.dirty = 1'b1;
    answer_q[port].push_front(flit);
    flit.beat = 1'b1;
    answer_q[port].insert(1, flit);
    expect_event(1'b1, port, ERR_PROTOCOL, 8'd7, '0);
    // the first real answer is cut after beat 0
    begin
      snp_msg_id_t cut_id = answer_q[port][2].id;
      check(answer_q[port][2].dirty && !answer_q[port][2].beat && answer_q[port][3].beat,
            "answer errors: first answer is not dirty");
      answer_cut[cut_id] = 1'b1;
      answer_q[port].delete(3);
      expect_event(1'b1, port, ERR_PROTOCOL, 8'd9, message[0].msg.granule);
      id_answer[cut_id].dirty = 1'b0;
      id_answer[cut_id].poisoned = 1'b0;
    end
    answer_pct = 100;
    drain("answer errors");
    no_poison = 1'b0;
  endtask

  // DIRECTED: FIRST ACCESS AFTER RESET
  task automatic test_first_access();
    set_quiet();
    mix_read = 1;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    gen_request(0, 0);
    sreq_valid_n[0] = 1'b1;
    sreq_n[0] = send_q[0][0];
    @(ticked);
    check(sreq_ready[0], "first access: request not accepted in the first cycle after init");
    drain("first access");
  endtask

  // DIRECTED: ONE RESULT PER CYCLE
  // Four atomics per port wait for their results, which then come one a cycle over the ports.
  // Fence completions for one port follow, one a cycle. Every one is taken at once.
  task automatic test_short_rate();
    set_quiet();
    mix_read = 0;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 1;
    mix_fence = 0;
    mix_bad = 0;
    atm_rsp_pct = 0;
    for (int port = 0; port < NUM_SLICES; port++) begin
      gen_pct[port] = 100;
      gen_budget[port] = 4;
    end
    run(60);
    check(atm_pending.size() == 4 * NUM_SLICES, $sformatf(
          "short rate: %0d atomics admitted", atm_pending.size()));
    burst_refused = 0;
    burst_port = -1;
    run(4 * NUM_SLICES + 4);
    burst_port = 5;
    run(40);
    burst_port = -2;
    check(burst_refused == 0, $sformatf(
          "short rate: %0d cycles with a one-flit response refused", burst_refused));
    drain("short rate");
  endtask

  // DIRECTED: FIFTH ATOMIC OF A PORT
  // Port 2 sends six atomics with no result given back, so the last two are protocol errors.
  // Once the results are taken, two more atomics are accepted as usual.
  task automatic test_fifth_atomic();
    set_quiet();
    mix_read = 0;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 1;
    mix_fence = 0;
    mix_bad = 0;
    atm_rsp_pct = 0;
    force_fifth = 1'b1;
    gen_pct[2] = 100;
    gen_budget[2] = 6;
    run(60);
    check(atm_pending.size() == 4, $sformatf("fifth atomic: %0d admitted", atm_pending.size()));
    force_fifth = 1'b0;
    atm_rsp_pct = 100;
    drain("fifth atomic");
    gen_budget[2] = 2;
    run(30);
    drain("after the fifth atomic");
  endtask

  // DIRECTED: A MESSAGE AND A RESPONSE FOR ONE GRANULE
  // Port 4 evicts G. A recall message for G is shown to the stalled slice before the Evict's
  // SRSP_COMP reaches the pins, so the response waits and leaves after the message. Then a
  // second Evict's response is shown first, and the recall message for its granule waits
  // behind it, while a snoop for another granule goes past.
  task automatic evict_on_port(int unsigned port, output granule_t granule);
    set_quiet();
    mix_read  = 0;
    mix_wb    = 0;
    mix_evict = 1;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    trk_rsp_pct = 0;
    gen_request(port, 0);
    run(20);
    check(trk_pending.size() == 1, "message order: Evict not admitted");
    granule = trk_pending.size() > 0 ? trk_pending[0].granule : '0;
  endtask

  task automatic test_message_order();
    int unsigned port = 4;
    granule_t    granule;
    slice_snp_t  message;
    slice_snp_t  other;
    longint      rsp_cycle;

    // message first
    evict_on_port(port, granule);
    force_port = int'(port);
    ssnp_ready_pct[port] = 0;
    srsp_ready_pct[port] = 0;
    check(new_message(1'b1, message), "message order: no message id");
    message.msg.granule = granule;
    @(ticked);
    rcl_msg_valid_n = 1'b1;
    rcl_msg_n = message;
    @(ticked);
    rcl_msg_valid_n = 1'b0;
    run(6);
    check(ssnp_valid[port], "message order: recall message not shown");
    trk_rsp_pct = 100;
    run(20);
    check(exp_rsp[port].size() == 1 && !srsp_valid[port],
          "message order: SRSP_COMP shown while the message for its granule waits");
    ssnp_log.delete();
    ssnp_log_cycle.delete();
    srsp_log_port.delete();
    srsp_log_cycle.delete();
    srsp_log_on = 1'b1;
    ssnp_ready_pct[port] = 100;
    srsp_ready_pct[port] = 100;
    run(10);
    srsp_log_on = 1'b0;
    check(ssnp_log.size() == 1 && srsp_log_cycle.size() == 1, $sformatf(
          "message order: %0d messages and %0d responses taken",
          ssnp_log.size(),
          srsp_log_cycle.size()
          ));
    if (ssnp_log.size() == 1 && srsp_log_cycle.size() == 1) begin
      check(ssnp_log_cycle[0] < srsp_log_cycle[0], $sformatf(
            "message order: message taken in cycle %0d, response in %0d",
            ssnp_log_cycle[0],
            srsp_log_cycle[0]
            ));
    end
    drain("message order, message first");

    // response first
    evict_on_port(port, granule);
    force_port = int'(port);
    ssnp_ready_pct[port] = 0;
    srsp_ready_pct[port] = 0;
    trk_rsp_pct = 100;
    run(12);
    check(srsp_valid[port], "message order: SRSP_COMP not shown");
    check(new_message(1'b1, message) && new_message(1'b0, other), "message order: no message ids");
    message.msg.granule = granule;
    if (other.msg.granule == granule) begin
      other.msg.granule[GRANULE_W-1] = !granule[GRANULE_W-1];
    end
    @(ticked);
    rcl_msg_valid_n = 1'b1;
    rcl_msg_n = message;
    @(ticked);
    rcl_msg_valid_n = 1'b0;
    run(12);
    check(!ssnp_valid[port] && srsp_valid[port],
          "message order: recall message shown while the response for its granule waits");
    snp_msg_valid_n = 1'b1;
    snp_msg_n = other;
    @(ticked);
    snp_msg_valid_n = 1'b0;
    run(4);
    check(ssnp_valid[port] && ssnp[port] == other.msg,
          "message order: snoop for another granule held behind the response");
    ssnp_log.delete();
    ssnp_log_cycle.delete();
    ssnp_ready_pct[port] = 100;
    run(12);
    check(ssnp_log.size() == 1 && exp_rcl_q[port].size() == 1, $sformatf(
          "message order: %0d messages taken before the response", ssnp_log.size()));
    srsp_log_port.delete();
    srsp_log_cycle.delete();
    srsp_log_on = 1'b1;
    srsp_ready_pct[port] = 100;
    run(10);
    srsp_log_on = 1'b0;
    rsp_cycle   = srsp_log_cycle.size() > 0 ? srsp_log_cycle[0] : -1;
    check(ssnp_log.size() == 2 && rsp_cycle >= 0 && ssnp_log_cycle[1] > rsp_cycle, $sformatf(
          "message order: recall message taken %0d messages, response in cycle %0d",
          ssnp_log.size(),
          rsp_cycle
          ));
    drain("message order, response first");
  endtask

  // DIRECTED: ORDER OF ERROR EVENTS
  // Each round first reports a lone event from one port, which would move a round-robin pointer
  // past the lower port of the round. A reserved op is a protocol error (type 8), and a
  // poisoned atomic operand is poison (type 10).
  task automatic send_bad_event(int unsigned port, bit poison);
    mix_atomic = poison ? 1 : 0;
    mix_bad = poison ? 0 : 1;
    all_poison = poison;
    gen_request(port, 0);
    all_poison = 1'b0;
  endtask

  task automatic lone_event(int unsigned port);
    send_bad_event(port, 1'b0);
    run(20);
    evt_log_port.delete();
    evt_log_type.delete();
    arrival_log_source.delete();
    arrival_log_cycle.delete();
  endtask

  task automatic check_event_log(string round, int unsigned ports[$], err_type_e types[$]);
    check(evt_log_port.size() == ports.size(), $sformatf(
          "event order, %s: %0d events, expected %0d", round, evt_log_port.size(), ports.size()));
    for (int index = 0; index < ports.size() && index < evt_log_port.size(); index++) begin
      check(evt_log_port[index] == ports[index] && evt_log_type[index] == types[index],
            $sformatf(
            "event order, %s: event %0d from port %0d %s, expected port %0d %s",
            round,
            index,
            evt_log_port[index],
            evt_log_type[index].name(),
            ports[index],
            types[index].name()
            ));
    end
  endtask

  function automatic void check_same_arrival(string round, int unsigned count);
`ifndef RPF_NETLIST
    check(arrival_log_cycle.size() >= count, $sformatf(
          "event order, %s: %0d events arrived", round, arrival_log_cycle.size()));
    for (int index = 1; index < count && index < arrival_log_cycle.size(); index++) begin
      check(arrival_log_cycle[index] == arrival_log_cycle[0], $sformatf(
            "event order, %s: events did not arrive in one cycle", round));
    end
`endif
  endfunction

  task automatic test_event_order();
    set_quiet();
    mix_read = 0;
    mix_wb = 0;
    mix_evict = 0;
    mix_atomic = 0;
    mix_fence = 0;
    mix_bad = 0;
    bad_roll = 0;
    evt_log_on = 1'b1;

    // equal types
    lone_event(3);
    send_bad_event(5, 1'b0);
    send_bad_event(2, 1'b0);
    run(20);
    check_same_arrival("equal types", 2);
    check_event_log("equal types", '{2, 5}, '{ERR_PROTOCOL, ERR_PROTOCOL});

    // type ahead of port
    lone_event(6);
    send_bad_event(2, 1'b1);
    send_bad_event(5, 1'b0);
    run(20);
    check_same_arrival("type ahead of port", 2);
    check_event_log("type ahead of port", '{5, 2}, '{ERR_PROTOCOL, ERR_POISON});

    // age ahead of type and port
    lone_event(4);
    send_bad_event(3, 1'b0);
    send_bad_event(4, 1'b0);
    send_bad_event(5, 1'b0);
    run(1);
    send_bad_event(0, 1'b0);
    run(20);
    check_same_arrival("age", 3);
`ifndef RPF_NETLIST
    check(arrival_log_cycle.size() == 4 && arrival_log_cycle[3] == arrival_log_cycle[0] + 1,
          "event order, age: port 0 did not arrive one cycle after the others");
`endif
    check_event_log("age", '{3, 4, 5, 0}, '{ERR_PROTOCOL, ERR_PROTOCOL, ERR_PROTOCOL,
                                              ERR_PROTOCOL});

    evt_log_on = 1'b0;
    bad_roll = -1;
    drain("event order");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state ^= longint'(seed) * 64'hD1B5_4A32_D192_ED03;
    void'(rnd(2));

    sreq_valid_n = '0;
    ssnp_rsp_valid_n = '0;
    srsp_ready_n = '0;
    ssnp_ready_n = '0;
    trk_adm_ready_read_n = 1'b0;
    trk_adm_ready_wb_n = 1'b0;
    trk_rsp_valid_n = 1'b0;
    atm_adm_ready_n = 1'b0;
    fence_adm_ready_n = 1'b0;
    atm_rsp_valid_n = 1'b0;
    atm_rsp_n = '0;
    fence_rsp_valid_n = 1'b0;
    fence_rsp_n = '0;
    fence_write_block_n = '0;
    fence_done_valid_n = '0;
    fence_done_stream_n = '0;
    snp_msg_valid_n = 1'b0;
    rcl_msg_valid_n = 1'b0;
    lb_alloc_ready_n = 1'b0;
    lb_wr_ready_n = 1'b0;
    lb_rd_ready_n = 1'b0;
    lb_rdata_valid_n = 1'b0;
    sreq_n = '0;
    ssnp_rsp_n = '0;
    trk_rsp_n = '0;
    trk_rsp_granule_n = '0;
    snp_msg_n = '0;
    rcl_msg_n = '0;
    lb_alloc_line_n = '0;
    lb_rdata_n = '0;
    rst_n_n = 1'b0;
    init_done_n = 1'b0;
    set_quiet();

    reset_dut(20);
    test_first_access();
    test_round_robin();
    test_class_ready();
    test_response_stream();
    test_snoop_priority();
    test_answer_errors();
    test_short_rate();
    test_fifth_atomic();
    test_message_order();
    test_event_order();

    set_random_traffic();
    run(RANDOM_CYCLES);
    drain("random traffic");

    // reset in mid-traffic, then traffic again
    set_random_traffic();
    run(RANDOM_CYCLES / 4);
    reset_dut(16);
    test_first_access();
    set_random_traffic();
    run(RANDOM_CYCLES / 2);
    drain("after reset");

    check(bad_sent > 0, "no protocol errors were generated");
    check(writes_stamped > 0 && fences_stamped > 0 && cancels_seen > 0 && short_rsps > 0, $sformatf(
          "stamps %0d writes %0d fences, %0d withdrawn, %0d one-flit responses",
          writes_stamped,
          fences_stamped,
          cancels_seen,
          short_rsps
          ));
    check(wb_allocs == wb_admitted + wb_line_frees, $sformatf(
          "writeback lines taken %0d, admitted %0d, given back %0d",
          wb_allocs,
          wb_admitted,
          wb_line_frees
          ));
    check(wb_line_frees == broken_wb, "a broken writeback kept its line");
    check(seen_checked > 0, "no tracker admission carried a response count");
    check(order_meetings > 0, "no message was taken while a response for its granule waited");
    foreach (events_seen[key]) begin
      $display("  event type %0d code %0d: %0d", key / 16, key % 16, events_seen[key]);
    end
`ifndef RPF_NETLIST
    check(order_contests > 0, "no event was picked among two or more waiting");
`endif
    $display("  messages taken while a response for their granule waited: %0d", order_meetings);
    $display("  longest wait of a flit offered to the crossbar: %0d cycles", longest_offer);
    $display("  events checked for order: %0d, %0d picked among others", order_checked,
             order_contests);
    $display("tb_slice_xbar seed %0d: %0d cycles, %0d checks, %0d errors, %0d bad requests", seed,
             cycle, checks, errors, bad_sent);
    if (errors != 0) begin
      $fatal(1, "tb_slice_xbar failed");
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
