// Atomic unit testbench against a model of the specification's atomics table
module tb_atomic_unit;
  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned NUM_GRANULES = 6;
  localparam int unsigned FILL_LINES = 64;  // line ids 0 to 63 carry fills
  localparam int unsigned SNOOP_LINE_BASE = 64;  // 64 to 79 for lines given to snoops
  localparam int unsigned WB_LINE_BASE = 80;  // 80 to 95 for lines written back
  localparam int unsigned POOL_LINES = 16;
  localparam int unsigned SLOTS_PER_PORT = 4;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned FILL_BOUND = 16;  // second fill beat to a held line, under full issue
  localparam int unsigned COPY_BOUND = 32;  // ACMD_SNOOP to a surrendered line, under full issue
  localparam int unsigned WATCH_SLICE = NUM_DIR_SLICES - 1;

  // Float results come from the host's binary32 and binary64 arithmetic.
  import "DPI-C" function longint unsigned fpu_add(longint unsigned a, longint unsigned b,
                                                   int is_double);
  import "DPI-C" function longint unsigned fpu_min(longint unsigned a, longint unsigned b,
                                                   int is_double);
  import "DPI-C" function longint unsigned fpu_max(longint unsigned a, longint unsigned b,
                                                   int is_double);

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // DUT
  logic                                         i_adm_valid;
  logic                                         o_adm_ready;
  rpf_xbar_pkg::xbar_adm_t                      i_adm;
  logic                                         o_rsp_valid;
  logic                                         i_rsp_ready;
  srsp_short_t                                  o_rsp;
  logic                                         o_acq_valid;
  logic                                         i_acq_ready;
  atm_acq_t                                     o_acq;
  logic                                         o_acq_pending;
  logic                                         o_fence_perf_valid;
  fence_stamp_t                                 o_fence_perf;
  line_id_t                                     i_acq_fill_line;
  logic                                         i_fill_valid;
  lb_wr_t                                       i_fill;
  logic                                         o_exec_valid;
  atm_line_t                                    o_exec_line;
  logic                                         i_tmo_valid;
  atm_line_t                                    i_tmo_line;
  logic                                         o_wb_valid;
  logic                                         i_wb_ready;
  rcl_wb_t                                      o_wb;
  granule_t                [NUM_DIR_SLICES-1:0] i_cam_granule;
  atm_cam_t                [NUM_DIR_SLICES-1:0] o_cam;
  logic                    [NUM_DIR_SLICES-1:0] i_cmd_valid;
  atm_cmd_t                [NUM_DIR_SLICES-1:0] i_cmd;
  logic                                         i_lb_snp_ready;
  line_id_t                                     i_lb_snp_line;
  logic                                         o_lb_snp_alloc;
  logic                                         i_lb_wb_ready;
  line_id_t                                     i_lb_wb_line;
  logic                                         o_lb_wb_alloc;
  logic                                         o_lb_wr_valid;
  logic                                         i_lb_wr_ready;
  lb_wr_t                                       o_lb_wr;
  logic                                         o_evt_near;
  logic                                         o_far_valid;
  logic                                         i_far_ready;
  atm_far_t                                     o_far;
  logic                                         i_far_comp_valid;
  atm_far_comp_t                                i_far_comp;
  atm_far_t                                     o_far_lookup;

  rpf_atomic_unit u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_adm_valid       (i_adm_valid),
      .o_adm_ready       (o_adm_ready),
      .i_adm             (i_adm),
      .o_rsp_valid       (o_rsp_valid),
      .i_rsp_ready       (i_rsp_ready),
      .o_rsp             (o_rsp),
      .o_acq_valid       (o_acq_valid),
      .i_acq_ready       (i_acq_ready),
      .o_acq             (o_acq),
      .o_acq_pending     (o_acq_pending),
      .i_acq_fill_line   (i_acq_fill_line),
      .i_fill_valid      (i_fill_valid),
      .i_fill            (i_fill),
      .o_exec_valid      (o_exec_valid),
      .o_exec_line       (o_exec_line),
      .i_tmo_valid       (i_tmo_valid),
      .i_tmo_line        (i_tmo_line),
      .o_wb_valid        (o_wb_valid),
      .i_wb_ready        (i_wb_ready),
      .o_wb              (o_wb),
      .o_far_valid       (o_far_valid),
      .i_far_ready       (i_far_ready),
      .o_far             (o_far),
      .i_far_comp_valid  (i_far_comp_valid),
      .i_far_comp        (i_far_comp),
      .i_far_lookup_line (o_far.line),
      .o_far_lookup      (o_far_lookup),
      .i_cam_granule     (i_cam_granule),
      .o_cam             (o_cam),
      .i_cmd_valid       (i_cmd_valid),
      .i_cmd             (i_cmd),
      .i_lb_snp_ready    (i_lb_snp_ready),
      .i_lb_snp_line     (i_lb_snp_line),
      .o_lb_snp_alloc    (o_lb_snp_alloc),
      .i_lb_wb_ready     (i_lb_wb_ready),
      .i_lb_wb_line      (i_lb_wb_line),
      .o_lb_wb_alloc     (o_lb_wb_alloc),
      .o_lb_wr_valid     (o_lb_wr_valid),
      .i_lb_wr_ready     (i_lb_wr_ready),
      .o_lb_wr           (o_lb_wr),
      .o_fence_perf_valid(o_fence_perf_valid),
      .o_fence_perf      (o_fence_perf),
      .o_evt_near        (o_evt_near)
  );

  // CHECK REPORTING
  int unsigned cycle;
  int unsigned failures;

  function automatic void fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    failures++;
    if (failures >= 20) $fatal(1, "too many failures");
  endfunction

  bit trace;
  bit timeouts;  // the random mix times out some acquisitions
  bit no_float;  // float operations become ADD, SMIN and SMAX, to separate failures

  function automatic void note(string message);
    if (trace) $display("  %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // ATOMICS TABLE
  // Written from the Atomics section of the interface specification: every
  // operation returns the old value and writes the new one below.
  function automatic logic [63:0] new_value(logic [3:0] aop, logic asize, logic [63:0] old,
                                            logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    logic signed [63:0] old_signed, operand_signed;
    mask = asize ? '1 : 64'hFFFF_FFFF;
    old = old & mask;
    operand = operand & mask;
    compare = compare & mask;
    old_signed = asize ? $signed(old) : 64'($signed(old[31:0]));
    operand_signed = asize ? $signed(operand) : 64'($signed(operand[31:0]));
    case (aop)
      4'd0: return (old + operand) & mask;
      4'd1: return operand_signed < old_signed ? operand : old;
      4'd2: return operand_signed > old_signed ? operand : old;
      4'd3: return operand < old ? operand : old;
      4'd4: return operand > old ? operand : old;
      4'd5: return old & operand;
      4'd6: return old | operand;
      4'd7: return old ^ operand;
      4'd8: return operand;
      4'd10: return fpu_add(old, operand, int'(asize));
      4'd11: return fpu_min(old, operand, int'(asize));
      4'd12: return fpu_max(old, operand, int'(asize));
      default: return old == compare ? operand : old;
    endcase
  endfunction

  // GRANULE DATA
  typedef struct packed {
    logic [7:0][63:0] word;
    logic [7:0]       poison;
  } gdata_t;

  typedef struct {
    logic [2:0]  port;
    logic [7:0]  txn;
    int          granule;         // index into granules
    logic [47:0] addr;
    logic [3:0]  aop;
    logic        asize;
    logic [63:0] operand;
    logic [63:0] compare;
    logic        operand_poison;
    logic        compare_poison;
    int unsigned admitted;  // cycle of the admission handshake
  } op_t;

  typedef struct {
    logic [2:0]  port;
    logic [7:0]  txn;
    logic [63:0] data;
    logic        poison;
  } result_t;

  granule_t granules[NUM_GRANULES];
  gdata_t home[NUM_GRANULES];  // memory at the home
  gdata_t current[NUM_GRANULES];  // what the next atomic sees while the line is held
  bit held[NUM_GRANULES];  // fill delivered, line not given up
  op_t pending[NUM_GRANULES][$];  // admitted, not yet placed in the order
  result_t expected[NUM_GRANULES][$];  // placed, result not yet seen
  // Losses in a row, counted from what the ports show. An atomic admitted in the last few
  // cycles may or may not be queued yet, so the count has a low and a high bound.
  int unsigned losses_in_row[NUM_GRANULES];
  int unsigned losses_possible[NUM_GRANULES];
  bit acked[NUM_GRANULES];  // o_exec seen for the line, so the home may snoop it
  bit far_reported[NUM_GRANULES];
  bit far_mode[NUM_GRANULES];  // two losses in a row may have happened, queue not yet drained
  bit far_exit_open[NUM_GRANULES];  // admitted while the far queue may have drained
  int unsigned far_exit_cycle[NUM_GRANULES];
  int timeout_answers_left[NUM_GRANULES];  // results up to the last answer of a timeout
  bit timeout_drained[NUM_GRANULES];  // no atomic admitted since that timeout
  int far_inflight[NUM_GRANULES];

  function automatic bit only_poisoned(op_t ops[$]);
    foreach (ops[index]) if (!ops[index].operand_poison && !ops[index].compare_poison) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int granule_index(granule_t granule);
    for (int index = 0; index < NUM_GRANULES; index++) if (granules[index] == granule) return index;
    return -1;
  endfunction

  function automatic logic [63:0] field_of(logic [63:0] word, logic [47:0] addr, logic asize);
    if (asize) return word;
    return addr[2] ? {32'd0, word[63:32]} : {32'd0, word[31:0]};
  endfunction

  function automatic logic [63:0] merge(logic [63:0] word, logic [47:0] addr, logic asize,
                                        logic [63:0] value);
    if (asize) return value;
    return addr[2] ? {value[31:0], word[31:0]} : {word[63:32], value[31:0]};
  endfunction

  function automatic bit same(gdata_t a, gdata_t b);
    if (a.poison != b.poison) return 1'b0;
    for (int word = 0; word < 8; word++) if (a.word[word] != b.word[word]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string show(gdata_t data);
    return $sformatf("[%016h %016h .. %016h poison %02h]", data.word[0], data.word[1], data.word[7],
                     data.poison);
  endfunction

  // Places the oldest pending atomic of a granule on the current value.
  function automatic void place(int index);
    op_t op;
    result_t result;
    int word;
    logic [63:0] old;
    op = pending[index].pop_front();
    word = int'(op.addr[5:3]);
    old = field_of(current[index].word[word], op.addr, op.asize);
    result.port = op.port;
    result.txn = op.txn;
    result.data = old;
    result.poison = current[index].poison[word];
    expected[index].push_back(result);
    current[index].word[word] = merge(
        current[index].word[word],
        op.addr,
        op.asize,
        new_value(
            op.aop, op.asize, old, op.operand, op.compare)
    );
    if (op.operand_poison || (op.aop == 4'd9 && op.compare_poison))
      current[index].poison[word] = 1'b1;
  endfunction

  // A line given up with data: the atomics executed on it are the shortest
  // prefix of the pending ones that leads from the value to the data.
  function automatic void given_up(int index, gdata_t data, string how);
    note($sformatf("granule %0d given up by %s", index, how));
    if (!held[index]) fail($sformatf("granule %0d given up by %s while not held", index, how));
    while (!same(current[index], data) && pending[index].size() > 0) place(index);
    if (!same(current[index], data))
      fail($sformatf(
           "granule %0d given up by %s with %s, atomics in admission order give %s",
           index,
           how,
           show(
               data
           ),
           show(
               current[index]
           )
           ));
    current[index] = data;
    home[index] = data;
    held[index] = 1'b0;
    acked[index] = 1'b0;
  endfunction

  // A new home value between lines is safe only when the next pending atomic
  // would change the data, so the point where the last line stopped is known.
  function automatic bit boundary_known(int index);
    op_t op;
    int word;
    logic [63:0] old;
    logic [63:0] value;
    if (pending[index].size() == 0) return 1'b1;
    op = pending[index][0];
    word = int'(op.addr[5:3]);
    old = field_of(current[index].word[word], op.addr, op.asize);
    value = new_value(op.aop, op.asize, old, op.operand, op.compare);
    return value != old || ((op.operand_poison || (op.aop == 4'd9 && op.compare_poison)) && !current[index].poison[word]);
  endfunction

  // STIMULUS
  op_t         adm_queue     [$];
  int unsigned outstanding   [8];
  bit          txn_busy      [8] [256];
  int          txn_granule   [8] [256];
  int unsigned rsp_ready_pct;
  int unsigned acq_ready_pct;
  int unsigned lb_ready_pct;
  int unsigned snoop_pct;
  int unsigned writeback_pct;
  int unsigned cpu_write_pct;

  function automatic int free_txn(int port);
    for (int txn = 0; txn < 256; txn++) if (!txn_busy[port][txn]) return txn;
    return -1;
  endfunction

  function automatic bit queue_atomic(int port, int index, int word, logic high, logic [3:0] aop,
                                      logic asize, logic [63:0] operand, logic [63:0] compare,
                                      logic operand_poison, logic compare_poison);
    op_t op;
    int  txn;
    if (outstanding[port] >= SLOTS_PER_PORT) return 1'b0;
    txn = free_txn(port);
    if (no_float && aop >= 4'd10 && aop <= 4'd12) aop = aop - 4'd10;
    op.port = 3'(port);
    op.txn = 8'(txn);
    op.granule = index;
    op.addr = {granules[index], 3'(word), asize ? 1'b0 : high, 2'b00};
    op.aop = aop;
    op.asize = asize;
    op.operand = operand;
    op.compare = compare;
    op.operand_poison = operand_poison;
    op.compare_poison = compare_poison;
    txn_busy[port][txn] = 1'b1;
    txn_granule[port][txn] = index;
    outstanding[port]++;
    adm_queue.push_back(op);
    return 1'b1;
  endfunction

  function automatic logic [63:0] edge_or_random();
    logic [63:0] edges[16];
    edges = '{
        64'd0,
        64'd1,
        64'h7FFF_FFFF,
        64'h8000_0000,
        64'hFFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        '1,
        64'h3F80_0000_3F80_0000,
        64'h3FF0_0000_0000_0000,
        64'h7F80_0000_FF80_0000,
        64'h7FF0_0000_0000_0000,
        64'h7F80_0001_7FC0_0000,
        64'hFFF0_0000_0000_0001,
        64'h0080_0000_8000_0001,
        64'h0010_0000_0000_0000
    };
    if (chance(20)) return edges[$urandom_range(15, 0)];
    // Floats of both sizes near 1.0, so that sums neither vanish nor overflow at once
    if (chance(15))
      return {1'($urandom()), 11'(11'h3F0 + 11'($urandom_range(31, 0))), 20'($urandom()), $urandom()};
    if (chance(15))
      return {1'($urandom()), 8'(8'h70 + 8'($urandom_range(31, 0))), 23'($urandom()),
              1'($urandom()), 8'(8'h70 + 8'($urandom_range(31, 0))), 23'($urandom())};
    return random_word();
  endfunction

  // HOME: ACQUISITIONS AND FILLS
  typedef struct {
    int         index;
    line_id_t   fill_line;
    atm_line_t  line;
    int         due;
    logic [1:0] beat_sent;
    bit         filled;
    bit         tmo_sent;
    bit         timed_out;
  } acq_t;

  acq_t        acqs                                                             [        $];

  // HOME: FAR ATOMICS
  typedef struct {
    int          index;
    atm_line_t   line;
    logic [63:0] result;
    logic        poison;
    int          due;
  } far_t;

  far_t        fars[$];
  int unsigned far_delay_max = 30;
  bit          fill_line_busy                                                   [NUM_LINES];
  int unsigned next_fill_line;
  int unsigned fill_delay_max;
  bit          tmo_next;  // time out the next acquisition instead of filling it

  function automatic int pick_fill_line();
    for (int step = 0; step < FILL_LINES; step++) begin
      int line;
      line = int'((next_fill_line + step) % FILL_LINES);
      if (!fill_line_busy[line]) return line;
    end
    return -1;
  endfunction

  // LINE BUFFER
  bit           lb_busy   [96];
  logic [255:0] lb_data   [96] [2];
  logic [  3:0] lb_poison [96] [2];
  bit           lb_written[96] [2];
  int           snp_offer;
  int           wb_offer;

  function automatic int pick_lb(int base);
    for (int step = 0; step < POOL_LINES; step++) if (!lb_busy[base+step]) return base + step;
    return -1;
  endfunction

  function automatic gdata_t lb_read(int line);
    gdata_t data;
    for (int word = 0; word < 8; word++) begin
      data.word[word]   = lb_data[line][word/4][64*(word%4)+:64];
      data.poison[word] = lb_poison[line][word/4][word%4];
    end
    return data;
  endfunction

  // DIRECTORY SLICE ROLE
  // A snoop or a slice request looks the granule up, sends its command the
  // next cycle, and a snoop looks again each cycle until the data waits.
  typedef enum int {
    DIR_IDLE,
    DIR_LOOKUP,
    DIR_COMMAND,
    DIR_POLL,
    DIR_TAKE
  } dir_step_e;

  dir_step_e dir_step[NUM_DIR_SLICES];
  int dir_index[NUM_DIR_SLICES];
  bit dir_snoop[NUM_DIR_SLICES];
  int unsigned dir_wait[NUM_DIR_SLICES];
  bit granule_busy[NUM_GRANULES];  // a snoop or request on it is in progress
  int wb_pending[NUM_GRANULES];  // directory slice waiting for the writeback offer

  // Fill and copy timing under full issue. One directory slice keeps looking up the filled
  // granule, and another sends the snoop the case asks for.
  bit watch_on;
  int watch_index;
  int fill_done_at;
  int held_at;
  int snoop_request = -1;
  bit dir_timed[NUM_DIR_SLICES];
  int snoop_cmd_at;
  int snoop_done_at;

  // COUNTS
  int unsigned count_admitted;
  int unsigned count_results;
  int unsigned count_poisoned_results;
  int unsigned count_losses;
  int unsigned count_loss_in_row_2;
  int unsigned count_writebacks;
  int unsigned count_acqs;
  int unsigned count_exec;
  int unsigned count_evt_near;
  int unsigned count_timeouts;
  int unsigned count_cpu_writes;
  int unsigned count_timeout_answers;
  int unsigned count_far_sent;
  int unsigned count_far_answers;
  bit tmo_due;

  // TRANSFERS OF THE CYCLE
  // The far flit's fields are read through the unit's registered lookup, whose line is given a
  // cycle ahead, so they are checked in the cycle after the offer is taken.
  bit   far_check_due = 1'b0;
  op_t  far_check_op;
  int   far_check_index;

  function automatic void observe();
    if (watch_on && held_at < 0 && fill_done_at >= 0 && o_cam[WATCH_SLICE].held) held_at = cycle;

    if (far_check_due) begin
      logic [63:0] mask;
      mask = far_check_op.asize ? '1 : 64'hFFFF_FFFF;
      if (o_far_lookup.addr != far_check_op.addr || o_far_lookup.aop != atomic_op_e'(far_check_op.aop)
          || o_far_lookup.asize != atomic_size_e'(far_check_op.asize)
          || o_far_lookup.operand != (far_check_op.operand & mask)
          || o_far_lookup.compare != (far_check_op.aop == 4'd9 ? far_check_op.compare & mask : 64'd0))
        fail($sformatf("far atomic to granule %0d does not carry the oldest atomic's fields",
                       far_check_index));
      far_check_due = 1'b0;
    end

    // Admission
    if (i_adm_valid && o_adm_ready) begin
      op_t op;
      op = adm_queue.pop_front();
      op.admitted = cycle;
      // A poisoned head is answered when it is picked, so a queue of poisoned atomics may
      // already have drained.
      if (far_mode[op.granule] && !far_exit_open[op.granule] && far_inflight[op.granule] == 0
          && only_poisoned(pending[op.granule])) begin
        far_exit_open[op.granule]  = 1'b1;
        far_exit_cycle[op.granule] = cycle;
      end
      pending[op.granule].push_back(op);
      if (timeout_answers_left[op.granule] != 0) timeout_drained[op.granule] = 1'b0;
      note($sformatf(
           "admit port %0d txn %0d granule %0d aop %0d", op.port, op.txn, op.granule, op.aop));
      count_admitted++;
    end

    // Near executions, named by their stamps
    if (o_fence_perf_valid && o_evt_near) begin
      int port;
      int txn;
      int index;
      port = int'(o_fence_perf[6:4]);
      txn  = int'(o_fence_perf[3:2]);
      if (!txn_busy[port][txn])
        fail($sformatf("execution of port %0d txn %0d, which is not outstanding", port, txn));
      else begin
        index = txn_granule[port][txn];
        if (pending[index].size() == 0 || pending[index][0].port != 3'(port)
            || pending[index][0].txn != 8'(txn))
          fail($sformatf("granule %0d: port %0d txn %0d executed out of admission order", index,
                         port, txn));
        else if (!held[index])
          fail($sformatf("granule %0d: port %0d txn %0d executed while the line is not held",
                         index, port, txn));
        else begin
          note($sformatf("execute port %0d txn %0d granule %0d", port, txn, index));
          place(index);
          // The queue drained near. Atomics admitted in the last three cycles may not have
          // joined it yet.
          if (pending[index].size() == 0) begin
            losses_in_row[index] = 0;
            losses_possible[index] = 0;
          end else if (pending[index][0].admitted + 3 >= cycle) begin
            losses_in_row[index] = 0;
          end
        end
      end
    end

    // Results, in admission order per granule
    if (o_rsp_valid && i_rsp_ready) begin
      int port;
      int txn;
      int index;
      result_t want;
      port = int'(o_rsp.port);
      txn  = int'(o_rsp.txn);
      note($sformatf(
           "result port %0d txn %0d data %016h poison %0d", port, txn, o_rsp.data, o_rsp.poison));
      if (o_rsp.op != SRSP_ATOMIC) fail($sformatf("result opcode %0d", o_rsp.op));
      if (!txn_busy[port][txn])
        fail($sformatf("result for port %0d txn %0d, which is not outstanding", port, txn));
      else begin
        index = txn_granule[port][txn];
        if (expected[index].size() == 0 && pending[index].size() > 0 && held[index]) place(index);
        // A poisoned atomic at the head of a far queue is answered without executing.
        if (expected[index].size() == 0 && pending[index].size() > 0 && far_mode[index]
            && pending[index][0].port == 3'(port) && pending[index][0].txn == 8'(txn)
            && (pending[index][0].operand_poison || pending[index][0].compare_poison)) begin
          op_t skipped;
          result_t answer;
          skipped = pending[index].pop_front();
          answer.port = skipped.port;
          answer.txn = skipped.txn;
          answer.data = '0;
          answer.poison = 1'b1;
          expected[index].push_back(answer);
          count_far_answers++;
        end
        if (expected[index].size() == 0)
          fail($sformatf(
               "granule %0d: result for port %0d txn %0d while the line is %s, %0d atomics pending",
               index,
               port,
               txn,
               held[index] ? "held" : "not held",
               pending[index].size()
               ));
        else begin
          want = expected[index].pop_front();
          if (want.port != o_rsp.port || want.txn != o_rsp.txn)
            fail($sformatf(
                 "granule %0d: result for port %0d txn %0d, admission order expects port %0d txn %0d",
                 index,
                 port,
                 txn,
                 want.port,
                 want.txn
                 ));
          else if (want.data != o_rsp.data || want.poison != o_rsp.poison)
            fail($sformatf(
                 "port %0d txn %0d: result %016h poison %0d, model %016h poison %0d",
                 port,
                 txn,
                 o_rsp.data,
                 o_rsp.poison,
                 want.data,
                 want.poison
                 ));
        end
        if (timeout_answers_left[index] != 0 && --timeout_answers_left[index] == 0
            && timeout_drained[index]) begin
          losses_possible[index] = 0;
        end
        if (far_mode[index] && pending[index].size() == 0 && expected[index].size() == 0
            && far_inflight[index] == 0) begin
          far_mode[index] = 1'b0;
          far_exit_open[index] = 1'b0;
          losses_in_row[index] = 0;
          losses_possible[index] = 0;
        end
        txn_busy[port][txn] = 1'b0;
        outstanding[port]--;
        count_results++;
        count_poisoned_results += o_rsp.poison;
      end
    end

    // Acquisitions
    if (o_acq_valid && i_acq_ready) begin
      acq_t acq;
      int   index;
      index = granule_index(o_acq.granule);
      if (index < 0)
        fail($sformatf("acquisition of granule %h that no atomic named", o_acq.granule));
      else begin
        if (held[index])
          fail($sformatf("acquisition of granule %0d while its line is held", index));
        // Two losses in a row switch the granule to far mode, which never acquires. An atomic
        // admitted while the far queue drained may find the granule near again.
        if (far_exit_open[index]) begin
          while (pending[index].size() != 0 && pending[index][0].admitted < far_exit_cycle[index])
          begin
            op_t skipped;
            result_t answer;
            skipped = pending[index].pop_front();
            answer.port = skipped.port;
            answer.txn = skipped.txn;
            answer.data = '0;
            answer.poison = 1'b1;
            expected[index].push_back(answer);
            count_far_answers++;
          end
          far_mode[index] = 1'b0;
          far_exit_open[index] = 1'b0;
          losses_in_row[index] = 0;
          losses_possible[index] = 0;
        end
        // The unit counted one loss fewer than it might have, so the last one is its first.
        if (far_mode[index] && losses_in_row[index] < 2) begin
          far_mode[index] = 1'b0;
          losses_possible[index] = 1;
        end
        if (losses_in_row[index] >= 2 && !far_reported[index]) begin
          fail($sformatf(
               "acquisition of granule %0d after %0d losses in a row with atomics queued, far mode expected",
               index,
               losses_in_row[index]
               ));
          far_reported[index] = 1'b1;
        end
        foreach (acqs[other])
        if (acqs[other].index == index && !acqs[other].timed_out && !acqs[other].filled)
          fail($sformatf("second acquisition of granule %0d outstanding", index));
        if (fill_line_busy[i_acq_fill_line]) fail("the testbench offered a busy fill line");
        fill_line_busy[i_acq_fill_line] = 1'b1;
        next_fill_line = int'(i_acq_fill_line) + 1;
        acq.index = index;
        acq.fill_line = i_acq_fill_line;
        acq.line = o_acq.line;
        acq.due = int'(cycle) + $urandom_range(fill_delay_max, 3);
        acq.beat_sent = 2'b00;
        acq.filled = 1'b0;
        acq.tmo_sent = 1'b0;
        acq.timed_out = tmo_next;
        tmo_next = 1'b0;
        acqs.push_back(acq);
        note($sformatf(
             "acquisition granule %0d line %0d fill line %0d%s",
             index,
             acq.line,
             acq.fill_line,
             acq.timed_out ? " to time out" : ""
             ));
        count_acqs++;
      end
    end

    // Far atomics, executed at the home in the order they arrive
    if (o_far_valid && i_far_ready) begin
      int index;
      index = granule_index(granule_of(o_far.addr));
      if (index < 0) fail($sformatf("far atomic to %h that no atomic named", o_far.addr));
      else if (!far_mode[index]) begin
        fail($sformatf("far atomic to granule %0d, which has not lost its line twice in a row",
                       index));
      end else if (pending[index].size() == 0) begin
        fail($sformatf("far atomic to granule %0d with no atomic pending", index));
      end else begin
        op_t op;
        far_exit_open[index] = 1'b0;
        // Poisoned atomics ahead of this one were answered without going to the home.
        while (pending[index].size() > 1
               && (pending[index][0].operand_poison || pending[index][0].compare_poison)) begin
          result_t answer;
          op = pending[index].pop_front();
          answer.port = op.port;
          answer.txn = op.txn;
          answer.data = '0;
          answer.poison = 1'b1;
          expected[index].push_back(answer);
          count_far_answers++;
        end
        op = pending[index][0];
        far_check_due = 1'b1;
        far_check_op = op;
        far_check_index = index;
        if (op.operand_poison || op.compare_poison)
          fail($sformatf("far atomic to granule %0d with a poisoned operand", index));
        if (far_inflight[index] != 0)
          fail($sformatf("second far atomic to granule %0d before the first one's Comp", index));
        place(index);
        home[index] = current[index];
        far_inflight[index]++;
        begin
          far_t far;
          far.index = index;
          far.line = o_far.line;
          far.result = expected[index][$].data;
          far.poison = expected[index][$].poison;
          far.due = int'(cycle) + $urandom_range(far_delay_max, 2);
          fars.push_back(far);
        end
        count_far_sent++;
        note($sformatf("far atomic granule %0d line %0d", index, o_far.line));
      end
    end

    // Fill beats in flight
    if (i_fill_valid) begin
      foreach (acqs[slot]) begin
        if (acqs[slot].fill_line == i_fill.line && !acqs[slot].timed_out && !acqs[slot].filled) begin
          acqs[slot].beat_sent[i_fill.beat] = 1'b1;
          if (acqs[slot].beat_sent == 2'b11) begin
            acqs[slot].filled = 1'b1;
            fill_line_busy[acqs[slot].fill_line] = 1'b0;
            current[acqs[slot].index] = home[acqs[slot].index];
            held[acqs[slot].index] = 1'b1;
            if (watch_on && acqs[slot].index == watch_index) fill_done_at = cycle;
            note($sformatf("fill granule %0d complete", acqs[slot].index));
          end
        end
      end
    end

    // First execution on a line
    if (o_exec_valid) begin
      int found;
      found = -1;
      foreach (acqs[slot]) if (acqs[slot].line == o_exec_line && acqs[slot].filled) found = slot;
      if (found < 0)
        fail($sformatf("o_exec for line %0d with no filled acquisition waiting for it", o_exec_line
             ));
      else begin
        note($sformatf("exec granule %0d line %0d", acqs[found].index, o_exec_line));
        acked[acqs[found].index] = 1'b1;
        acqs.delete(found);
      end
      count_exec++;
    end
    count_evt_near += o_evt_near;

    // Line buffer
    if (o_lb_snp_alloc) begin
      if (snp_offer < 0 || !i_lb_snp_ready) fail("snoop-class line taken while none was offered");
      else lb_busy[snp_offer] = 1'b1;
    end
    if (o_lb_wb_alloc) begin
      if (wb_offer < 0 || !i_lb_wb_ready) fail("writeback-class line taken while none was offered");
      else lb_busy[wb_offer] = 1'b1;
    end
    if (o_lb_wr_valid && i_lb_wr_ready) begin
      if (!lb_busy[o_lb_wr.line])
        fail($sformatf("line-buffer write to line %0d, which the unit did not take", o_lb_wr.line));
      lb_data[o_lb_wr.line][o_lb_wr.beat] = o_lb_wr.data;
      lb_poison[o_lb_wr.line][o_lb_wr.beat] = o_lb_wr.poison;
      lb_written[o_lb_wr.line][o_lb_wr.beat] = 1'b1;
    end

    // Claimed writeback of a line given up to a slice request or for room
    if (o_wb_valid && i_wb_ready) begin
      int index;
      int line;
      index = granule_index(o_wb.granule);
      line  = int'(o_wb.line);
      if (index < 0) fail($sformatf("writeback of granule %h that no atomic named", o_wb.granule));
      else if (!lb_written[line][0] || !lb_written[line][1])
        fail($sformatf(
             "writeback of granule %0d offered before both beats of line %0d were written",
             index,
             line
             ));
      else begin
        given_up(index, lb_read(line), "writeback");
        count_writebacks++;
      end
      lb_busy[line] = 1'b0;
      lb_written[line] = '{1'b0, 1'b0};
      if (index >= 0) begin
        if (wb_pending[index] >= 0) begin
          dir_step[wb_pending[index]] = DIR_IDLE;
          wb_pending[index] = -1;
        end
        granule_busy[index] = 1'b0;
      end
    end
  endfunction

  // DIRECTORY SLICE STEPS
  // Each step reads o_cam as it stands before the edge and sets the inputs for
  // the next cycle.
  function automatic void directory_step(int dslice);
    int index;
    index = dir_index[dslice];
    i_cmd_valid[dslice] <= 1'b0;
    case (dir_step[dslice])
      DIR_IDLE: begin
        int pick;
        bit snoop;
        dir_timed[dslice] = 1'b0;
        if (dslice == WATCH_SLICE && watch_on) begin
          i_cam_granule[dslice] <= granules[watch_index];
          return;
        end
        if (dslice == 0 && snoop_request >= 0) begin
          granule_busy[snoop_request] = 1'b1;
          dir_index[dslice] = snoop_request;
          dir_snoop[dslice] = 1'b1;
          dir_timed[dslice] = 1'b1;
          dir_step[dslice] = DIR_LOOKUP;
          i_cam_granule[dslice] <= granules[snoop_request];
          snoop_request = -1;
          return;
        end
        snoop = chance(snoop_pct);
        if (!snoop && !chance(writeback_pct)) return;
        pick = $urandom_range(NUM_GRANULES - 1, 0);
        // The home sends no snoop for a granule between its CompData and the CompAck.
        if (granule_busy[pick] || (snoop && held[pick] && !acked[pick])) return;
        granule_busy[pick] = 1'b1;
        dir_index[dslice]  = pick;
        dir_snoop[dslice]  = snoop;
        dir_step[dslice]   = DIR_LOOKUP;
        i_cam_granule[dslice] <= granules[pick];
      end
      DIR_LOOKUP: begin
        if (!o_cam[dslice].held || o_cam[dslice].surrendered) begin
          // Answered from the directory as it stands, or the request goes on
          granule_busy[index] = 1'b0;
          dir_step[dslice] = DIR_IDLE;
          return;
        end
        i_cmd_valid[dslice] <= 1'b1;
        i_cmd[dslice].cmd   <= dir_snoop[dslice] ? ACMD_SNOOP : ACMD_WRITEBACK;
        note($sformatf("granule %0d %s", index, dir_snoop[dslice] ? "ACMD_SNOOP" : "ACMD_WRITEBACK"
             ));
        i_cmd[dslice].granule <= granules[index];
        dir_step[dslice] = dir_snoop[dslice] ? DIR_POLL : DIR_COMMAND;
        dir_wait[dslice] = 0;
        if (dir_timed[dslice]) snoop_cmd_at = cycle;
        if (!dir_snoop[dslice]) wb_pending[index] = dslice;
      end
      DIR_COMMAND: begin
        // Waiting for the writeback offer, which observe() completes
        if (++dir_wait[dslice] > 2000)
          fail($sformatf("granule %0d: no writeback after ACMD_WRITEBACK", index));
      end
      DIR_POLL: begin
        if (o_cam[dslice].surrendered) begin
          int line;
          line = int'(o_cam[dslice].data_line);
          if (!lb_written[line][0] || !lb_written[line][1])
            fail($sformatf(
                 "granule %0d surrendered in line %0d before both beats were written", index, line
                 ));
          given_up(index, lb_read(line), "snoop");
          if (dir_timed[dslice]) snoop_done_at = cycle;
          if (pending[index].size() > 0) begin
            count_losses++;
            losses_possible[index]++;
            // Only an atomic admitted before the take's last three cycles is surely queued.
            if (pending[index][0].admitted + 3 < cycle) losses_in_row[index]++;
            else losses_in_row[index] = 0;
            if (losses_in_row[index] >= 2) count_loss_in_row_2++;
            if (losses_possible[index] >= 2) far_mode[index] = 1'b1;
            note($sformatf("granule %0d loss, %0d to %0d in a row", index, losses_in_row[index],
                           losses_possible[index]));
          end else begin
            losses_in_row[index] = 0;
            losses_possible[index] = 0;
          end
          i_cmd_valid[dslice] <= 1'b1;
          i_cmd[dslice].cmd <= ACMD_TAKEN;
          i_cmd[dslice].granule <= granules[index];
          lb_busy[line] = 1'b0;
          lb_written[line] = '{1'b0, 1'b0};
          // A CPU write may follow the snoop at the home
          if (chance(cpu_write_pct) && boundary_known(index)) begin
            for (int word = 0; word < 8; word++) home[index].word[word] = random_word();
            home[index].poison = chance(20) ? 8'(1 << $urandom_range(3, 0)) : 8'd0;
            current[index] = home[index];
            count_cpu_writes++;
          end
          granule_busy[index] = 1'b0;
          dir_step[dslice] = DIR_IDLE;
        end else if (!o_cam[dslice].held) begin
          fail($sformatf("granule %0d: line neither held nor surrendered after ACMD_SNOOP", index));
          granule_busy[index] = 1'b0;
          dir_step[dslice] = DIR_IDLE;
        end else if (++dir_wait[dslice] > 2000)
          fail($sformatf("granule %0d: never surrendered to the snoop", index));
      end
      default: ;
    endcase
  endfunction

  // INPUTS FOR THE NEXT CYCLE
  function automatic void drive();
    // Admission
    if (adm_queue.size() > 0) begin
      op_t op;
      rpf_xbar_pkg::xbar_adm_t adm;
      op = adm_queue[0];
      adm = '0;
      adm.port = op.port;
      adm.op = SREQ_ATOMIC;
      adm.txn = op.txn;
      adm.addr = op.addr;
      adm.aop = atomic_op_e'(op.aop);
      adm.asize = atomic_size_e'(op.asize);
      adm.operand = op.operand;
      adm.compare = op.compare;
      adm.operand_poison = op.operand_poison;
      adm.compare_poison = op.compare_poison;
      // The fence stamp names the atomic, so o_fence_perf shows which one executed.
      adm.stamp = fence_stamp_t'({op.port, op.txn[1:0], 2'b00});
      i_adm_valid <= 1'b1;
      i_adm <= adm;
    end else begin
      rpf_xbar_pkg::xbar_adm_t noise;
      noise = '0;
      noise.addr = addr_t'(random_word());
      noise.operand = random_word();
      i_adm_valid <= 1'b0;
      i_adm <= noise;
    end

    i_rsp_ready <= chance(rsp_ready_pct);
    i_acq_ready <= chance(acq_ready_pct);
    i_far_ready <= chance(acq_ready_pct);

    // One Comp a cycle, oldest first
    i_far_comp_valid <= 1'b0;
    if (fars.size() > 0 && int'(cycle) >= fars[0].due) begin
      atm_far_comp_t comp;
      comp.line = fars[0].line;
      comp.result = fars[0].result;
      comp.poison = fars[0].poison;
      i_far_comp_valid <= 1'b1;
      i_far_comp <= comp;
      far_inflight[fars[0].index]--;
      count_far_answers++;
      fars.delete(0);
    end
    i_wb_ready <= chance(lb_ready_pct);
    i_lb_wr_ready <= chance(lb_ready_pct);
    begin
      int fill_line;
      fill_line = pick_fill_line();
      i_acq_fill_line <= line_id_t'(fill_line < 0 ? 0 : fill_line);
      if (fill_line < 0) i_acq_ready <= 1'b0;
    end
    snp_offer = chance(lb_ready_pct) ? pick_lb(SNOOP_LINE_BASE) : -1;
    wb_offer  = chance(lb_ready_pct) ? pick_lb(WB_LINE_BASE) : -1;
    i_lb_snp_ready <= snp_offer >= 0;
    i_lb_snp_line <= line_id_t'(snp_offer < 0 ? SNOOP_LINE_BASE : snp_offer);
    i_lb_wb_ready <= wb_offer >= 0;
    i_lb_wb_line <= line_id_t'(wb_offer < 0 ? WB_LINE_BASE : wb_offer);

    // One fill beat per cycle, either beat first, with beats of idle lines as noise
    i_fill_valid <= 1'b0;
    i_tmo_valid <= 1'b0;
    tmo_due = 1'b0;
    begin
      bit sent;
      int done;
      sent = 1'b0;
      done = -1;
      foreach (acqs[slot]) begin
        if (!sent && !acqs[slot].filled && int'(cycle) >= acqs[slot].due) begin
          lb_wr_t beat;
          int first;
          first = $urandom_range(1, 0);
          beat.line = acqs[slot].fill_line;
          beat.beat = acqs[slot].beat_sent[first] ? 1'(1 - first) : 1'(first);
          for (int word = 0; word < 4; word++)
          beat.data[64*word+:64] = home[acqs[slot].index].word[4*beat.beat+word];
          beat.poison = home[acqs[slot].index].poison[4*beat.beat+:4];
          if (acqs[slot].timed_out && !acqs[slot].tmo_sent) begin
            // The tracker times the acquisition out instead, and its beats come late.
            i_tmo_valid <= 1'b1;
            i_tmo_line  <= acqs[slot].line;
            note($sformatf("timeout granule %0d line %0d", acqs[slot].index, acqs[slot].line));
            i_adm_valid <= 1'b0;
            tmo_due = 1'b1;
            acqs[slot].tmo_sent = 1'b1;
            acqs[slot].due = int'(cycle) + 40;
            timeout(slot);
          end else begin
            i_fill_valid <= 1'b1;
            i_fill <= beat;
            if (acqs[slot].timed_out) begin
              acqs[slot].beat_sent[beat.beat] = 1'b1;
              if (acqs[slot].beat_sent == 2'b11) done = slot;
            end
          end
          sent = 1'b1;
        end
      end
      if (done >= 0) begin
        fill_line_busy[acqs[done].fill_line] = 1'b0;
        acqs.delete(done);
      end
      if (!sent && chance(10)) begin
        lb_wr_t noise;
        noise.line   = line_id_t'(SNOOP_LINE_BASE + $urandom_range(31, 0));
        noise.beat   = 1'($urandom());
        noise.data   = {random_word(), random_word(), random_word(), random_word()};
        noise.poison = 4'($urandom());
        i_fill_valid <= 1'b1;
        i_fill <= noise;
      end
    end

    for (int dslice = 0; dslice < NUM_DIR_SLICES; dslice++) directory_step(dslice);
  endfunction

  // Every atomic queued on a line whose acquisition timed out is answered zero
  // and poisoned, and memory keeps its value.
  function automatic void timeout(int slot);
    int index;
    result_t result;
    index = acqs[slot].index;
    while (pending[index].size() > 0) begin
      op_t op;
      op = pending[index].pop_front();
      result.port = op.port;
      result.txn = op.txn;
      result.data = '0;
      result.poison = 1'b1;
      expected[index].push_back(result);
      count_timeout_answers++;
    end
    // The queue has drained near only if no atomic joins it before the last of these answers.
    losses_in_row[index] = 0;
    timeout_answers_left[index] = expected[index].size();
    timeout_drained[index] = 1'b1;
    count_timeouts++;
  endfunction

  // CLOCKED PROCESS
  bit running;

  always @(posedge clk) begin
    cycle++;
    if (running) begin
      observe();
      drive();
    end
  end

  // PHASES
  task automatic wait_results(int unsigned limit);
    int unsigned start;
    start = cycle;
    while (adm_queue.size() > 0 || count_admitted != count_results) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%0d atomics without a result after %0d cycles", count_admitted - count_results, limit
             ));
        return;
      end
    end
  endtask

  task automatic quiet_stimulus();
    snoop_pct = 0;
    writeback_pct = 0;
  endtask

  // Each case sets the field with a swap, runs the operation, and reads the
  // field back with an OR of zero.
  typedef struct {
    logic [3:0]  aop;
    logic        asize;
    logic [63:0] initial_value;
    logic [63:0] operand;
    logic [63:0] compare;
    logic        operand_poison;
    logic        compare_poison;
  } edge_t;

  task automatic edge_values(bit floats);
    edge_t cases[$];
    int    step;
    if (!floats) begin
      cases.push_back('{4'd0, 1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 64'd1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd0, 1'b1, '1, 64'd1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd0, 1'b0, 64'h7FFF_FFFF, 64'd1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd0, 1'b0, 64'hFFFF_FFFF, 64'hDEAD_BEEF_0000_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd1, 1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd1, 1'b1, 64'd0, '1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd1, 1'b0, 64'h7FFF_FFFF, 64'h8000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd1, 1'b0, 64'h8000_0000, 64'h1234_5678_7FFF_FFFF, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd2, 1'b1, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd2, 1'b1, '1, 64'd0, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd2, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd2, 1'b0, 64'hFFFF_FFFF, 64'hFFFF_FFFF_0000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd3, 1'b1, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd3, 1'b0, 64'h8000_0000, 64'h7FFF_FFFF, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd3, 1'b0, 64'h1, 64'hFFFF_FFFF_0000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd4, 1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd4, 1'b0, 64'h7FFF_FFFF, 64'h8000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd5, 1'b1, '1, 64'hA5A5_A5A5_5A5A_5A5A, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd5, 1'b0, 64'hFFFF_FFFF, 64'h0000_FFFF_FFFF_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd6, 1'b1, 64'd0, 64'h8000_0000_0000_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd6, 1'b0, 64'h0000_FFFF, 64'hFFFF_0000_FFFF_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd7, 1'b1, '1, '1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd7, 1'b0, 64'h8000_0001, '1, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd8, 1'b1, 64'h0123_4567_89AB_CDEF, 64'd0, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd8, 1'b0, 64'h89AB_CDEF, 64'hFFFF_FFFF_0000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd9, 1'b1, 64'h1122_3344_5566_7788, 64'hCAFE_F00D_CAFE_F00D,
                      64'h1122_3344_5566_7788, 1'b0, 1'b0});
      cases.push_back('{4'd9, 1'b1, 64'h1122_3344_5566_7788, 64'hCAFE_F00D_CAFE_F00D,
                      64'h1122_3344_5566_7789, 1'b0, 1'b0});
      cases.push_back('{4'd9, 1'b0, 64'h1234_5678, 64'h9ABC_DEF0, 64'hFFFF_FFFF_1234_5678, 1'b0, 1'b0
                      });
      cases.push_back('{4'd9, 1'b0, 64'h1234_5678, 64'h9ABC_DEF0, 64'h0000_0000_1234_5679, 1'b0, 1'b0
                      });
      cases.push_back('{4'd0, 1'b1, 64'd5, 64'd6, 64'd0, 1'b1, 1'b0});
      cases.push_back('{4'd9, 1'b1, 64'd7, 64'd8, 64'd7, 1'b0, 1'b1});
      cases.push_back('{4'd9, 1'b0, 64'd7, 64'd8, 64'd9, 1'b0, 1'b1});
      cases.push_back('{4'd7, 1'b1, 64'd7, 64'd8, 64'd0, 1'b0, 1'b1});
    end else begin
      // Float operations: ties, overflow, infinities, zeros, NaNs and subnormals
      cases.push_back('{4'd10, 1'b1, 64'h3FF0_0000_0000_0000, 64'h3CA0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h3FF0_0000_0000_0001, 64'h3CA0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h7FEF_FFFF_FFFF_FFFF, 64'h7FEF_FFFF_FFFF_FFFF, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h7FF0_0000_0000_0000, 64'hFFF0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h0000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h7FF0_0000_0000_0001, 64'h3FF0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h0000_0000_0000_0001, 64'h8010_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h3F80_0000, 64'h3380_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h3FFF_FFFF, 64'hFFFF_FFFF_3380_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h7F7F_FFFF, 64'h7F7F_FFFF, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'hFF80_0000, 64'h7F80_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h8000_0000, 64'h8000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h0080_0001, 64'h8080_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b0, 64'h3F80_0000, 64'h7F80_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd11, 1'b1, 64'h0000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd11, 1'b1, 64'h7FF8_0000_0000_0005, 64'hBFF0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd11, 1'b1, 64'h7FF0_0000_0000_0001, 64'hFFF8_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd12, 1'b1, 64'hFFF0_0000_0000_0000, 64'hBFF0_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd12, 1'b1, 64'h8000_0000_0000_0000, 64'h0000_0000_0000_0000, 64'd0, 1'b0,
                      1'b0});
      cases.push_back('{4'd11, 1'b0, 64'h7FC0_0000, 64'hC000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd11, 1'b0, 64'h0000_0000, 64'h8000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd12, 1'b0, 64'h8000_0000, 64'h0000_0000, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd12, 1'b0, 64'h3F80_0000, 64'h7F80_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd12, 1'b0, 64'h7F80_0001, 64'hFF80_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd12, 1'b0, 64'hBF80_0000, 64'hBF80_0001, 64'd0, 1'b0, 1'b0});
      cases.push_back('{4'd10, 1'b1, 64'h3FF0_0000_0000_0000, 64'h4000_0000_0000_0000, 64'd0, 1'b1,
                      1'b0});
    end
    step = 0;
    foreach (cases[index]) begin
      for (int high = 0; high < (cases[index].asize ? 1 : 2); high++) begin
        // Poisoned cases use words of their own, because poison stays.
        int word;
        int port;
        word = cases[index].operand_poison || cases[index].compare_poison ? 2 + step % 6 : 0;
        port = step % 8;
        step++;
        void'(queue_atomic(
            port,
            0,
            word,
            1'(high),
            4'd8,
            cases[index].asize,
            cases[index].initial_value,
            64'd0,
            1'b0,
            1'b0
        ));
        void'(queue_atomic(
            (port + 3) % 8,
            0,
            word,
            1'(high),
            cases[index].aop,
            cases[index].asize,
            cases[index].operand,
            cases[index].compare,
            cases[index].operand_poison,
            cases[index].compare_poison
        ));
        void'(queue_atomic(
            (port + 5) % 8, 0, word, 1'(high), 4'd6, cases[index].asize, 64'd0, 64'd0, 1'b0, 1'b0
        ));
        wait_results(3000);
      end
    end
    if (floats) $display("float edge cases: %0d operations on both halves where 32-bit", step);
    else $display("integer edge cases: %0d operations on both halves where 32-bit", step);
  endtask

  // All eight ports send four dependent atomics to one word at once, so each
  // needs the result of the one before.
  task automatic back_to_back(int unsigned top_aop);
    for (int round = 0; round < 4; round++) begin
      for (int count = 0; count < 4; count++)
      for (int port = 0; port < 8; port++)
      void'(queue_atomic(
          port,
          1,
          round % 2,
          1'(count % 2),
          4'($urandom_range(
              top_aop, 0
          )),
          1'(round < 2),
          random_word(),
          random_word(),
          1'b0,
          1'b0
      ));
      wait_results(3000);
    end
    $display("back to back: 128 dependent operations with codes up to %0d", top_aop);
  endtask

  // A stream to one granule with a snoop taking the line in its middle, twice
  // in a row, and a slice request in the middle of another
  task automatic loss_in_stream(int unsigned top_aop);
    int unsigned losses_before;
    losses_before = count_losses;
    for (int burst = 0; burst < 3; burst++) begin
      int unsigned stop;
      stop = cycle + 200;
      writeback_pct = burst == 2 ? 20 : 0;
      snoop_pct = burst == 2 ? 0 : 20;
      while (cycle < stop) begin
        for (int port = 0; port < 8; port++)
        if (outstanding[port] < SLOTS_PER_PORT && chance(50))
          void'(queue_atomic(
              port,
              2,
              $urandom_range(
                  3, 0
              ),
              1'($urandom()),
              4'($urandom_range(
                  top_aop, 0
              )),
              1'($urandom()),
              random_word(),
              random_word(),
              1'b0,
              1'b0
          ));
        @(posedge clk);
      end
      quiet_stimulus();
      wait_results(5000);
    end
    $display("loss in stream: %0d losses with atomics queued", count_losses - losses_before);
    if (count_losses == losses_before) fail("no snoop took the line while atomics were queued");
  endtask

  task automatic random_mix(int unsigned cycles, int unsigned top_aop);
    int unsigned stop;
    stop = cycle + cycles;
    rsp_ready_pct = 70;
    acq_ready_pct = 70;
    lb_ready_pct = 70;
    snoop_pct = 3;
    writeback_pct = 2;
    cpu_write_pct = 40;
    fill_delay_max = 60;
    while (cycle < stop) begin
      for (int port = 0; port < 8; port++)
      if (chance(40)) begin
        int index;
        logic [63:0] compare;
        index   = $urandom_range(NUM_GRANULES - 1, 0);
        compare = edge_or_random();
        if (chance(40))
          compare = current[index].word[$urandom_range(3, 0)] >> (32 * $urandom_range(1, 0));
        void'(queue_atomic(
            port,
            index,
            $urandom_range(
                3, 0
            ),
            1'($urandom()),
            4'($urandom_range(
                top_aop, 0
            )),
            1'($urandom()),
            edge_or_random(),
            compare,
            chance(
                2
            ),
            chance(
                2)
        ));
      end
      if (timeouts && chance(1) && !tmo_next) tmo_next = 1'b1;
      @(posedge clk);
    end
    quiet_stimulus();
    tmo_next = 1'b0;
    wait_results(20000);
  endtask

  // Snoops take every held line at the end, so its data is checked.
  task automatic take_all_lines();
    snoop_pct = 100;
    for (int step = 0; step < 400; step++) @(posedge clk);
    quiet_stimulus();
    for (int step = 0; step < 50; step++) @(posedge clk);
    foreach (held[index])
      if (held[index]) fail($sformatf("granule %0d still held after the final snoops", index));
  endtask

  // FLOAT CASES
  int unsigned next_port;

  // Queues on the next port with a free slot, so that consecutive atomics are admitted in
  // consecutive cycles.
  function automatic bit queue_next(int index, int word, logic high, logic [3:0] aop, logic asize,
                                    logic [63:0] operand, logic [63:0] compare);
    for (int step = 0; step < 8; step++) begin
      int port;
      port = int'((next_port + step) % 8);
      if (outstanding[port] < SLOTS_PER_PORT) begin
        next_port = port + 1;
        return queue_atomic(port, index, word, high, aop, asize, operand, compare, 1'b0, 1'b0);
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [3:0] float_heavy_aop();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 60) return 4'd10;
    if (pick < 70) return 4'd11;
    if (pick < 80) return 4'd12;
    return 4'($urandom_range(9, 0));
  endfunction

  // Binary32 operations on the two halves and 64-bit operations on the whole of one word,
  // admitted back to back
  task automatic float_halves();
    logic [3:0] aops[8];
    logic sizes[8];
    logic highs[8];
    aops  = '{4'd10, 4'd10, 4'd10, 4'd12, 4'd11, 4'd0, 4'd10, 4'd6};
    sizes = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1};
    highs = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
    for (int round = 0; round < 16; round++) begin
      for (int item = 0; item < 8; item++) begin
        int slot;
        slot = (item + round) % 8;
        void'(queue_next(0, 1, highs[slot], aops[slot], sizes[slot], edge_or_random(), 64'd0));
      end
      wait_results(3000);
    end
    $display("float halves: 128 operations on the halves and whole of one word");
  endtask

  // A float add followed at once by another operation on the same word, which must see the
  // sum. The compare-and-swap compares with the sum the model expects.
  task automatic add_then_next();
    int pairs;
    pairs = 0;
    for (int round = 0; round < 48; round++) begin
      logic asize, high, next_size, next_high;
      logic [3:0] next_aop;
      logic [63:0] operand, compare, old;
      int word;
      word = round % 8;
      asize = 1'(round % 3 == 0);
      high = 1'(round / 3 % 2);
      next_aop = 4'(round % 6 == 1 ? 9 : $urandom_range(12, 0));
      next_size = round % 4 == 0 ? ~asize : asize;
      next_high = round % 5 == 0 ? ~high : high;
      operand = edge_or_random();
      // Both atomics are still to be placed, so the model's value is the old one of the add.
      wait_results(3000);
      old = field_of(current[1].word[word], {granules[1], 3'(word), asize ? 1'b0 : high, 2'b00},
                     asize);
      compare = new_value(4'd10, asize, old, operand, 64'd0);
      if (next_size != asize) compare = edge_or_random();
      void'(queue_next(1, word, high, 4'd10, asize, operand, 64'd0));
      void'(queue_next(1, word, next_high, next_aop, next_size, edge_or_random(), compare));
      pairs++;
    end
    wait_results(3000);
    $display("add then next: %0d float adds each followed by an operation on the same word", pairs);
  endtask

  // A fill and a snoop copy while three held lines take an atomic every cycle, most of them
  // float adds. In the second round the copy is asked for as the fill is due.
  task automatic fill_and_copy_under_issue();
    int fill_granule, snoop_granule;
    int unsigned start, issued, fill_start, snoop_start;
    rsp_ready_pct = 100;
    acq_ready_pct = 100;
    lb_ready_pct = 100;
    fill_delay_max = 8;
    cpu_write_pct = 0;
    tmo_next = 1'b0;
    quiet_stimulus();
    for (int index = 0; index < 4; index++)
      void'(queue_next(index, 0, 1'b0, 4'd6, 1'b1, 64'd0, 64'd0));
    wait_results(3000);
    for (int round = 0; round < 2; round++) begin
      fill_granule = round == 0 ? 4 : 3;
      snoop_granule = round == 0 ? 3 : 4;
      if (held[fill_granule]) fail($sformatf("granule %0d is held before its fill", fill_granule));
      if (!acked[snoop_granule])
        fail($sformatf("granule %0d is not held for the snoop", snoop_granule));
      watch_on = 1'b1;
      watch_index = fill_granule;
      fill_done_at = -1;
      held_at = -1;
      snoop_cmd_at = -1;
      snoop_done_at = -1;
      fill_start = round == 0 ? 40 : 60;
      snoop_start = round == 0 ? 120 : 63;
      start = cycle;
      issued = count_evt_near;
      for (int step = 0; step < 240; step++) begin
        if (adm_queue.size() < 2)
          void'(queue_next($urandom_range(2, 0), $urandom_range(7, 0), 1'($urandom()),
                           float_heavy_aop(), 1'($urandom()), edge_or_random(), edge_or_random()));
        if (step == fill_start)
          void'(queue_next(fill_granule, 5, 1'b0, 4'd10, 1'b1, 64'h3FF8_0000_0000_0000, 64'd0));
        if (step == snoop_start) snoop_request = snoop_granule;
        @(posedge clk);
      end
      issued = count_evt_near - issued;
      $display(
          "fill and copy round %0d: %0d atomics executed in %0d cycles, line held %0d cycles after its fill, copy %0d cycles after ACMD_SNOOP",
          round, issued, cycle - start, held_at - fill_done_at, snoop_done_at - snoop_cmd_at);
      if (issued * 4 < (cycle - start) * 3)
        fail($sformatf("fill and copy round %0d: issue was busy in only %0d of %0d cycles", round,
                       issued, cycle - start));
      if (fill_done_at < 0 || held_at < 0)
        fail($sformatf("fill and copy round %0d: granule %0d never held after its fill", round,
                       fill_granule));
      else if (held_at - fill_done_at > FILL_BOUND)
        fail($sformatf("fill and copy round %0d: granule %0d held %0d cycles after its fill, bound %0d",
                       round, fill_granule, held_at - fill_done_at, FILL_BOUND));
      if (snoop_cmd_at < 0 || snoop_done_at < 0)
        fail($sformatf("fill and copy round %0d: the snoop of granule %0d took no line", round,
                       snoop_granule));
      else if (snoop_done_at - snoop_cmd_at > COPY_BOUND)
        fail($sformatf("fill and copy round %0d: granule %0d surrendered %0d cycles after ACMD_SNOOP, bound %0d",
                       round, snoop_granule, snoop_done_at - snoop_cmd_at, COPY_BOUND));
      watch_on = 1'b0;
      wait_results(5000);
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    timeouts = !$test$plusargs("no_timeouts");
    no_float = $test$plusargs("no_float");
    void'($urandom(seed));
    for (int index = 0; index < NUM_GRANULES; index++) begin
      granules[index] = granule_t'({30'h2400_0000 + 30'(index * 37), 12'h0a5});
      for (int word = 0; word < 8; word++) home[index].word[word] = random_word();
      home[index].poison = index == NUM_GRANULES - 1 ? 8'h02 : 8'd0;
      current[index] = home[index];
      held[index] = 1'b0;
      wb_pending[index] = -1;
    end
    for (int dslice = 0; dslice < NUM_DIR_SLICES; dslice++) dir_step[dslice] = DIR_IDLE;
    snp_offer = -1;
    wb_offer = -1;
    rsp_ready_pct = 100;
    acq_ready_pct = 100;
    lb_ready_pct = 100;
    fill_delay_max = 20;
    quiet_stimulus();
    i_adm_valid   = 1'b0;
    i_cmd_valid   = '0;
    i_fill_valid  = 1'b0;
    i_tmo_valid   = 1'b0;
    i_far_ready   = 1'b0;
    i_far_comp_valid = 1'b0;
    i_cam_granule = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (o_adm_ready) fail("o_adm_ready high in the cycle after reset");
    running = 1'b1;

    edge_values(1'b0);
    back_to_back(9);
    loss_in_stream(9);
    random_mix(6000, 9);
    take_all_lines();

    // Float operations, after the integer cases so that a float failure hides none of them
    edge_values(1'b1);
    back_to_back(12);
    float_halves();
    add_then_next();
    loss_in_stream(12);
    random_mix(4000, 12);
    take_all_lines();
    fill_and_copy_under_issue();
    take_all_lines();

    $display(
        "results %0d of %0d admitted, %0d poisoned, %0d acquisitions, %0d first executions, %0d near events",
        count_results, count_admitted, count_poisoned_results, count_acqs, count_exec,
        count_evt_near);
    $display(
        "line checks: %0d losses with atomics queued, %0d second losses in a row, %0d writebacks, %0d CPU writes, %0d timeouts",
        count_losses, count_loss_in_row_2, count_writebacks, count_cpu_writes, count_timeouts);
    $display("far mode: %0d far atomics sent, %0d answered far", count_far_sent,
             count_far_answers);
    if (count_far_sent == 0) fail("no granule went to far mode");
    if (count_evt_near != count_results - count_timeout_answers - count_far_answers)
      fail($sformatf(
           "%0d near events for %0d atomics executed",
           count_evt_near,
           count_results - count_timeout_answers - count_far_answers
           ));
    foreach (pending[index])
    if (pending[index].size() != 0 || expected[index].size() != 0)
      fail($sformatf("granule %0d has atomics left in the model", index));
    foreach (acqs[slot])
    if (acqs[slot].filled)
      fail($sformatf(
           "acquisition of granule %0d on line %0d filled but never reported by o_exec, so its CompAck would never leave",
           acqs[slot].index,
           acqs[slot].line
           ));
    if (failures == 0) $display("atomic unit test PASS seed %0d", seed);
    else $display("atomic unit test FAIL seed %0d, %0d failures", seed, failures);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk)
    if (cycle > WATCHDOG) begin
      fail("watchdog");
      $finish;
    end

endmodule
