// Atomic unit testbench with a memory model, a tracker model and snoops that take lines
module tb_atm_unit;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // Floating-point reference on the host's arithmetic
  import "DPI-C" function int unsigned tb_fadd32(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function longint unsigned tb_fadd64(
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function int unsigned tb_fminmax32(
    input int unsigned a,
    input int unsigned b,
    input int max
  );
  import "DPI-C" function longint unsigned tb_fminmax64(
    input longint unsigned a,
    input longint unsigned b,
    input int max
  );

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int WATCHDOG = 4000;
  localparam int NUM_GRANULES_SMALL = 3;
  localparam int NUM_GRANULES_WIDE = 80;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                            adm_valid;
  logic                            adm_ready;
  rpf_xbar_pkg::xbar_adm_t         adm;
  logic                            rsp_valid;
  logic                            rsp_ready;
  srsp_short_t                     rsp;
  logic                            acq_valid;
  logic                            acq_ready;
  atm_acq_t                        acq;
  logic                            acq_pending;
  logic                            fence_perf_valid;
  fence_stamp_t                    fence_perf;
  line_id_t                        acq_fill_line;
  logic                            fill_valid;
  lb_wr_t                          fill;
  logic                            exec_valid;
  atm_line_t                       exec_line;
  logic                            tmo_valid;
  atm_line_t                       tmo_line;
  logic                            wb_valid;
  logic                            wb_ready;
  rcl_wb_t                         wb;
  granule_t                [D-1:0] cam_granule;
  atm_cam_t                [D-1:0] cam;
  logic                    [D-1:0] cmd_valid;
  atm_cmd_t                [D-1:0] cmd;
  logic                            lb_snp_ready;
  line_id_t                        lb_snp_line;
  logic                            lb_snp_alloc;
  logic                            lb_wb_ready;
  line_id_t                        lb_wb_line;
  logic                            lb_wb_alloc;
  logic                            lb_wr_valid;
  logic                            lb_wr_ready;
  lb_wr_t                          lb_wr;
  logic                            evt_near;
  logic                            far_valid;
  logic                            far_ready;
  atm_far_t                        far;
  logic                            far_comp_valid;
  atm_far_comp_t                   far_comp;
  atm_far_t                        far_lookup;

  rpf_atomic_unit u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_adm_valid       (adm_valid),
      .o_adm_ready       (adm_ready),
      .i_adm             (adm),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .o_rsp             (rsp),
      .o_acq_valid       (acq_valid),
      .i_acq_ready       (acq_ready),
      .o_acq             (acq),
      .o_acq_pending     (acq_pending),
      .i_acq_fill_line   (acq_fill_line),
      .i_fill_valid      (fill_valid),
      .i_fill            (fill),
      .o_exec_valid      (exec_valid),
      .o_exec_line       (exec_line),
      .i_tmo_valid       (tmo_valid),
      .i_tmo_line        (tmo_line),
      .o_wb_valid        (wb_valid),
      .i_wb_ready        (wb_ready),
      .o_wb              (wb),
      .o_far_valid       (far_valid),
      .i_far_ready       (far_ready),
      .o_far             (far),
      .i_far_comp_valid  (far_comp_valid),
      .i_far_comp        (far_comp),
      .i_far_lookup_line (far.line),
      .o_far_lookup      (far_lookup),
      .i_cam_granule     (cam_granule),
      .o_cam             (cam),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_lb_snp_ready    (lb_snp_ready),
      .i_lb_snp_line     (lb_snp_line),
      .o_lb_snp_alloc    (lb_snp_alloc),
      .i_lb_wb_ready     (lb_wb_ready),
      .i_lb_wb_line      (lb_wb_line),
      .o_lb_wb_alloc     (lb_wb_alloc),
      .o_lb_wr_valid     (lb_wr_valid),
      .i_lb_wr_ready     (lb_wr_ready),
      .o_lb_wr           (lb_wr),
      .o_fence_perf_valid(fence_perf_valid),
      .o_fence_perf      (fence_perf),
      .o_evt_near        (evt_near)
  );

  // MODEL STATE
  // The memory model is the one value of each granule, wherever it is held.
  typedef struct {
    logic [63:0] word[8];
    logic poison[8];
  } granule_data_t;

  typedef struct {
    int port;
    int txn;
    granule_t granule;
    int word;
    bit high;
    atomic_op_e aop;
    atomic_size_e asize;
    logic [63:0] operand;
    logic [63:0] compare;
    bit operand_poison;
    bit compare_poison;
    int admitted;
    int tag;  // per port, named in the fence stamp
  } op_t;

  granule_data_t memory[granule_t];
  op_t queue[granule_t][$];
  int outstanding[NUM_SLICES];
  bit tag_busy[NUM_SLICES][4];
  bit near_done[NUM_SLICES][4];  // executed near, result not yet checked
  int errors = 0;
  int results = 0;
  int acquisitions = 0;
  int snoops_taken = 0;
  int writebacks = 0;
  int cycle = 0;
  int seed = 1;
  int next_txn = 0;
  bit trace = 1'b0;  // +trace prints every admission, result, take and far flit
  int fastest_result = 1000000;  // cycles from admission to result
  int float_results = 0;
  int float_special = 0;

  // acquisitions and fills in flight
  typedef struct {
    atm_line_t line;
    granule_t granule;
    line_id_t fill_line;
    int due;
    int first_beat;
    int sent;
  } fill_t;

  typedef struct {
    granule_t granule;
    granule_data_t data;
    int filled;
    string what;
  } check_t;

  granule_data_t home[granule_t];
  int filled[granule_t];
  check_t checks[$];
  int skipped_checks = 0;

  fill_t fills[$];
  bit exec_owed[NUM_ATM_LINES];

  // far atomics at the home, answered in order
  typedef struct {
    atm_line_t line;
    logic [63:0] result;
    bit poison;
    int due;
  } far_t;

  far_t fars[$];
  bit        far_taken = 1'b0;
  atm_line_t far_taken_line;
  granule_t  far_taken_granule;
  int        far_taken_due;
  int far_sent = 0;
  int far_skipped = 0;
  int takes_in_row[granule_t];  // snoops that took a line with atomics outstanding
  op_t far_done[granule_t][$];  // executed at the home, result not yet checked

  // line-buffer lines written by the unit
  bit lb_used[NUM_LINES];

  function automatic line_id_t free_lb_line(int skip_first, int skip_second);
    int start = $urandom_range(0, NUM_LINES - 1);
    for (int step = 0; step < NUM_LINES; step++) begin
      int line = (start + step) % NUM_LINES;
      if (!lb_used[line] && line != skip_first && line != skip_second) return line_id_t'(line);
    end
    return '0;
  endfunction

  beat_data_t   lb_data  [NUM_LINES][2];
  beat_poison_t lb_poison[NUM_LINES][2];

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic granule_data_t fresh_data();
    granule_data_t data;
    for (int word = 0; word < 8; word++) begin
      data.word[word]   = {$urandom, $urandom};
      data.poison[word] = ($urandom_range(0, 19) == 0);
    end
    return data;
  endfunction

  function automatic granule_t granule_number(int index);
    return granule_t'(42'h100 + 42'(index) * 42'h3);
  endfunction

  // Expected old value and new word of one atomic, computed independently of the ALU
  function automatic granule_data_t apply(granule_data_t data, op_t op, output logic [63:0] old,
                                          output bit old_poison);
    logic [63:0] word;
    longint unsigned a;
    longint unsigned b;
    longint signed sa;
    longint signed sb;
    longint unsigned value;
    word = data.word[op.word];
    old_poison = data.poison[op.word];
    if (op.asize == ASIZE_64) begin
      a  = word;
      b  = op.operand;
      sa = signed'(word);
      sb = signed'(op.operand);
    end else begin
      a  = op.high ? {32'b0, word[63:32]} : {32'b0, word[31:0]};
      b  = {32'b0, op.operand[31:0]};
      sa = longint'(signed'(a[31:0]));
      sb = longint'(signed'(b[31:0]));
    end
    old = a;
    case (op.aop)
      AOP_ADD:  value = a + b;
      AOP_SMIN: value = (sa < sb) ? a : b;
      AOP_SMAX: value = (sa < sb) ? b : a;
      AOP_UMIN: value = (a < b) ? a : b;
      AOP_UMAX: value = (a < b) ? b : a;
      AOP_AND:  value = a & b;
      AOP_OR:   value = a | b;
      AOP_XOR:  value = a ^ b;
      AOP_SWAP: value = b;
      AOP_CAS: begin
        logic [63:0] compare;
        compare = (op.asize == ASIZE_64) ? op.compare : {32'b0, op.compare[31:0]};
        value   = (a == compare) ? b : a;
      end
      AOP_FADD: begin
        if (op.asize == ASIZE_64) value = tb_fadd64(a, b);
        else value = {32'b0, tb_fadd32(a[31:0], b[31:0])};
      end
      AOP_FMIN, AOP_FMAX: begin
        if (op.asize == ASIZE_64) value = tb_fminmax64(a, b, int'(op.aop == AOP_FMAX));
        else value = {32'b0, tb_fminmax32(a[31:0], b[31:0], int'(op.aop == AOP_FMAX))};
      end
      default: begin
        fail($sformatf("atomic with the reserved code %0d admitted", op.aop));
        value = a;
      end
    endcase
    if (op.asize == ASIZE_64) begin
      word = value;
    end else if (op.high) begin
      word[63:32] = value[31:0];
    end else begin
      word[31:0] = value[31:0];
    end
    data.word[op.word] = word;
    data.poison[op.word] = old_poison || op.operand_poison
        || ((op.aop == AOP_CAS) && op.compare_poison);
    return data;
  endfunction

  // STIMULUS KNOBS
  int granule_count = NUM_GRANULES_SMALL;
  int word_count = 8;
  bit snoops_on = 1'b0;
  int adm_chance = 80;
  int ready_chance = 80;
  atomic_op_e aop_choice[$];  // empty for every code
  int size_choice = -1;  // 0 or 1 for one size, -1 for both

  // Float operands: special values, values that cancel or nearly cancel the word's current value,
  // and values within the alignment range of it, in the format of the atomic. Infinities and NaNs
  // are kept rare, because a word that holds one stays so under further adds.
  function automatic logic [63:0] float_operand(bit double, logic [63:0] current);
    logic [63:0] bits;
    logic [63:0] sign;
    logic [63:0] exponent;
    logic [63:0] mantissa;
    int shift;
    bits = {$urandom, $urandom};
    sign = double ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
    exponent = double ? 64'h7ff0_0000_0000_0000 : 64'h7f80_0000;
    mantissa = double ? 64'h000f_ffff_ffff_ffff : 64'h007f_ffff;
    shift = double ? 52 : 23;
    unique case ($urandom_range(0, 31))
      0: bits = bits & sign;
      1: bits = (bits & sign) | exponent;
      2: bits = (bits & (sign | mantissa)) | exponent | 64'd1;
      3: bits = bits & (sign | mantissa);
      4: bits = current ^ sign;
      5: bits = (current ^ sign) ^ (bits & 64'h7);
      6: bits = (current ^ sign) + (bits[0] ? (64'd1 << shift) : -(64'd1 << shift));
      7: bits = (bits & sign) | (exponent - (64'd1 << shift)) | (bits & mantissa);
      8: bits = (bits & sign) | (64'd1 << shift) | (bits & 64'h3);
      9: bits = current;
      10: bits = current ^ (bits & 64'hff);
      11: begin
        bits = (bits & (sign | mantissa)) | (current & exponent);
        bits = bits + ((64'($urandom_range(0, 2 * shift + 6)) - 64'(shift + 3)) << shift);
      end
      default: ;
    endcase
    return double ? bits : {$urandom, bits[31:0]};
  endfunction

  // DRIVE
  // Inputs change on the falling edge and the model samples on the rising edge.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    rst_n = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    rsp_ready = 1'b0;
    acq_ready = 1'b0;
    acq_fill_line = '0;
    fill_valid = 1'b0;
    fill = '0;
    tmo_valid = 1'b0;
    tmo_line = '0;
    far_ready = 1'b0;
    far_comp_valid = 1'b0;
    far_comp = '0;
    wb_ready = 1'b0;
    cam_granule = '0;
    cmd_valid = '0;
    cmd = '0;
    lb_snp_ready = 1'b0;
    lb_snp_line = '0;
    lb_wb_ready = 1'b0;
    lb_wb_line = '0;
    lb_wr_ready = 1'b0;
    for (int port = 0; port < NUM_SLICES; port++) outstanding[port] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_phase(3000, NUM_GRANULES_SMALL, 1'b0, 100, 100);
    run_phase(3000, NUM_GRANULES_SMALL, 1'b1, 80, 70);
    run_phase(4000, NUM_GRANULES_WIDE, 1'b1, 60, 80);
    run_phase(2000, 1, 1'b0, 100, 100);

    // Back-to-back atomics of both sizes on the halves and the whole of one word
    word_count = 1;
    run_phase(2000, 1, 1'b0, 100, 100);
    run_phase(2000, 1, 1'b1, 100, 90);
    word_count = 2;
    run_phase(2000, NUM_GRANULES_SMALL, 1'b1, 90, 80);

    // Float operations alone, with fills, copies and far mode around them
    word_count = 8;
    aop_choice = '{AOP_FADD, AOP_FMIN, AOP_FMAX};
    run_phase(3000, NUM_GRANULES_SMALL, 1'b1, 90, 80);
    run_phase(3000, NUM_GRANULES_WIDE, 1'b1, 70, 80);
    aop_choice.delete();
    drain();

    // Atomic rate on one 64-bit word, results taken at once
    rate_phase(AOP_ADD, 1, "add, 64 bits");
    rate_phase(AOP_FADD, 1, "float add, binary64");
    rate_phase(AOP_FADD, 0, "float add, binary32 on both halves");
    rate_phase(AOP_FMAX, 1, "float maximum, binary64");

    $display("results %0d, acquisitions %0d, snoops %0d, writebacks %0d, far %0d, far skipped %0d",
             results, acquisitions, snoops_taken, writebacks, far_sent, far_skipped);
    $display("earliest result %0d cycles after the admission", fastest_result);
    $display("float results %0d, float results with a NaN or infinite old value %0d",
             float_results, float_special);
    $display("line checks skipped after a new fill: %0d", skipped_checks);
    if (results == 0 || acquisitions == 0 || snoops_taken == 0 || writebacks == 0
        || float_results == 0 || far_sent == 0) begin
      fail("a part of the test did not run");
    end
    if (errors != 0) begin
      $display("atomic unit test: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("atomic unit test: PASS");
    $finish;
  end

  task automatic run_phase(int cycles, int granules, bit snoops, int adm_pct, int ready_pct);
    granule_count = granules;
    snoops_on = snoops;
    adm_chance = adm_pct;
    ready_chance = ready_pct;
    repeat (cycles) @(negedge clk);
  endtask

  // The specification's limit is one completion every two cycles, over a 1,000-cycle window
  task automatic rate_phase(atomic_op_e aop, int size, string what);
    int first;
    real rate;
    aop_choice = '{aop};
    size_choice = size;
    word_count = 1;
    granule_count = 1;
    snoops_on = 1'b0;
    adm_chance = 100;
    ready_chance = 100;
    repeat (300) @(negedge clk);
    first = results;
    repeat (1000) @(negedge clk);
    rate = real'(results - first) / 1000.0;
    $display("rate %s: %0.3f results per cycle (limit 0.5)", what, rate);
    if (rate < 0.5) fail($sformatf("rate of %s on one word is %0.3f results per cycle", what, rate));
    aop_choice.delete();
    size_choice = -1;
    word_count = 8;
    drain();
  endtask

  task automatic drain();
    int waited = 0;
    int busy;
    adm_chance = 0;
    snoops_on = 1'b0;
    ready_chance = 100;
    do begin
      @(negedge clk);
      waited++;
      busy = 0;
      for (int port = 0; port < NUM_SLICES; port++) busy += outstanding[port];
    end while (busy != 0 && waited < WATCHDOG);
    if (busy != 0) fail($sformatf("%0d atomics still outstanding after the drain", busy));
    foreach (far_done[granule]) begin
      if (far_done[granule].size() != 0)
        fail($sformatf("far atomic of granule %h executed at the home and never answered",
                       granule));
    end
  endtask

  // Admission, backpressure, tracker and line-buffer models
  op_t pending;
  bit snoop_busy = 1'b0;
  granule_t snoop_granule;
  int snoop_state = 0;
  int snoop_wait = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      // admission holds its offer until taken
      if (!adm_valid && ($urandom_range(1, 100) <= adm_chance)) begin
        automatic int port = $urandom_range(0, NUM_SLICES - 1);
        if (outstanding[port] < 4) begin
          automatic op_t op;
          op.port = port;
          op.tag = 0;
          while (tag_busy[port][op.tag]) op.tag++;
          op.txn = next_txn;
          next_txn = (next_txn + 1) % 256;
          op.granule = granule_number($urandom_range(0, granule_count - 1));
          op.word = $urandom_range(0, word_count - 1);
          op.asize = (size_choice < 0) ? atomic_size_e'($urandom_range(0, 1))
                                       : atomic_size_e'(size_choice);
          op.high = (op.asize == ASIZE_32) ? 1'($urandom_range(0, 1)) : 1'b0;
          op.aop = (aop_choice.size() == 0) ? atomic_op_e'($urandom_range(0, 12))
              : aop_choice[$urandom_range(0, aop_choice.size() - 1)];
          op.operand = {$urandom, $urandom};
          op.compare = {$urandom, $urandom};
          if (op.aop inside {AOP_FADD, AOP_FMIN, AOP_FMAX}) begin
            automatic logic [63:0] current = '0;
            if (memory.exists(op.granule)) current = memory[op.granule].word[op.word];
            if (op.high) current = current >> 32;
            op.operand = float_operand(op.asize == ASIZE_64, current);
          end
          if (memory.exists(op.granule) && $urandom_range(0, 2) == 0) begin
            op.compare = memory[op.granule].word[op.word];
            if (op.high) op.compare = op.compare >> 32;
          end
          op.operand_poison = ($urandom_range(0, 29) == 0);
          op.compare_poison = ($urandom_range(0, 29) == 0);
          pending = op;
          adm_valid = 1'b1;
          adm = '0;
          adm.port = slice_id_t'(port);
          adm.op = SREQ_ATOMIC;
          adm.txn = 8'(op.txn);
          adm.addr = {op.granule, 6'(op.word * 8 + (op.high ? 4 : 0))};
          adm.aop = op.aop;
          adm.asize = op.asize;
          adm.operand = op.operand;
          adm.compare = op.compare;
          adm.operand_poison = op.operand_poison;
          adm.compare_poison = op.compare_poison;
          adm.stamp = fence_stamp_t'({3'(port), 2'(op.tag), 2'b00});
        end
      end

      rsp_ready = ($urandom_range(1, 100) <= ready_chance);
      acq_ready = ($urandom_range(1, 100) <= ready_chance);
      acq_fill_line = free_lb_line(-1, -1);
      wb_ready = ($urandom_range(1, 100) <= ready_chance);
      lb_snp_ready = ($urandom_range(1, 100) <= ready_chance);
      lb_snp_line = free_lb_line(int'(acq_fill_line), -1);
      lb_wb_ready = ($urandom_range(1, 100) <= ready_chance);
      lb_wb_line = free_lb_line(int'(acq_fill_line), int'(lb_snp_line));
      lb_wr_ready = ($urandom_range(1, 100) <= ready_chance);
      far_ready = ($urandom_range(1, 100) <= ready_chance);

      far_comp_valid = 1'b0;
      if (fars.size() != 0 && fars[0].due <= cycle) begin
        far_comp_valid = 1'b1;
        far_comp.line = fars[0].line;
        far_comp.result = fars[0].result;
        far_comp.poison = fars[0].poison;
        fars.delete(0);
      end

      // one fill beat a cycle, beats of a fill in either order
      fill_valid = 1'b0;
      foreach (fills[index]) begin
        if (fills[index].due <= cycle) begin
          automatic fill_t entry = fills[index];
          automatic int beat = (entry.sent == 0) ? entry.first_beat : 1 - entry.first_beat;
          fill_valid = 1'b1;
          fill.line  = entry.fill_line;
          fill.beat  = beat[0];
          for (int word = 0; word < 4; word++) begin
            fill.data[64*word+:64] = home[entry.granule].word[4*beat+word];
            fill.poison[word] = home[entry.granule].poison[4*beat+word];
          end
          filled[entry.granule]++;
          if (entry.sent == 1) begin
            lb_used[entry.fill_line] = 1'b0;
            fills.delete(index);
          end else begin
            fills[index].sent = 1;
            fills[index].due  = cycle + $urandom_range(1, 6);
          end
          break;
        end
      end

      // line checks wait until every executed atomic has returned its result
      if (!rsp_valid) begin
        foreach (checks[index]) run_check(checks[index]);
        checks.delete();
      end

      // snoops on slice 0: command, wait for the surrender, take
      cmd_valid = '0;
      if (snoops_on && !snoop_busy && $urandom_range(0, 39) == 0) begin
        snoop_granule = granule_number($urandom_range(0, granule_count - 1));
        snoop_busy = 1'b1;
        snoop_state = 0;
        snoop_wait = 0;
      end
      cam_granule[0] = snoop_granule;
      #1;
      snoop_step();
    end
  end

  // SCOREBOARD
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (adm_valid && adm_ready) begin
        if (!memory.exists(pending.granule)) begin
          memory[pending.granule] = fresh_data();
          home[pending.granule]   = memory[pending.granule];
          filled[pending.granule] = 0;
        end
        pending.admitted = cycle;
        if (trace)
          $display("%0d: admit granule %h port %0d txn %0d word %0d aop %0d poison %0d%0d", cycle,
                   pending.granule, pending.port, pending.txn, pending.word, pending.aop,
                   pending.operand_poison, pending.compare_poison);
        queue[pending.granule].push_back(pending);
        tag_busy[pending.port][pending.tag] = 1'b1;
        outstanding[pending.port]++;
        adm_valid <= 1'b0;
      end

      // A near atomic reports its stamp no later than its result leaves.
      if (fence_perf_valid && evt_near) begin
        if (!tag_busy[fence_perf[6:4]][fence_perf[3:2]])
          fail($sformatf("near execution of port %0d tag %0d, which is not outstanding",
                         fence_perf[6:4], fence_perf[3:2]));
        near_done[fence_perf[6:4]][fence_perf[3:2]] = 1'b1;
      end

      if (rsp_valid && rsp_ready) check_result();

      if (acq_valid && acq_ready) begin
        fill_t entry;
        entry.line = acq.line;
        entry.granule = acq.granule;
        entry.fill_line = acq_fill_line;
        if (lb_used[acq_fill_line]) fail("fill line in use");
        lb_used[acq_fill_line] = 1'b1;
        entry.due = cycle + $urandom_range(4, 40);
        entry.first_beat = $urandom_range(0, 1);
        entry.sent = 0;
        if (!memory.exists(acq.granule)) fail("acquisition of a granule no atomic named");
        fills.push_back(entry);
        exec_owed[acq.line] = 1'b1;
        acquisitions++;
      end

      // The home executes a far atomic on its own copy, which equals the model's memory once
      // every earlier result is in. The unit's lookup is registered, so the flit's fields are
      // read in the cycle after the offer is taken.
      if (far_taken) begin
        automatic granule_t granule = granule_of(far_lookup.addr);
        automatic op_t op;
        automatic far_t entry;
        automatic logic [63:0] old;
        automatic bit old_poison;
        op.word = int'(far_lookup.addr[5:3]);
        op.high = far_lookup.addr[2];
        op.aop = far_lookup.aop;
        op.asize = far_lookup.asize;
        op.operand = far_lookup.operand;
        op.compare = far_lookup.compare;
        op.operand_poison = 1'b0;
        op.compare_poison = 1'b0;
        far_done[granule].push_back(op);
        if (trace) $display("%0d: far atomic granule %h aop %0d", cycle, granule, op.aop);
        if (far_lookup.line != far_taken_line) fail("far lookup names another line");
        if (granule != far_taken_granule) fail("far lookup names another granule than the offer");
        if (!home.exists(granule)) fail("far atomic to a granule no atomic named");
        home[granule] = apply(home[granule], op, old, old_poison);
        entry.line = far_lookup.line;
        entry.result = old;
        entry.poison = old_poison;
        entry.due = far_taken_due;
        fars.push_back(entry);
        far_sent++;
      end
      far_taken = far_valid && far_ready;
      if (far_taken) begin
        far_taken_line = far.line;
        far_taken_granule = granule_of(far.addr);
        far_taken_due = cycle + $urandom_range(2, 30);
      end

      if (exec_valid) begin
        if (!exec_owed[exec_line])
          fail($sformatf("CompAck release for line %0d not owed", exec_line));
        exec_owed[exec_line] = 1'b0;
      end

      if (lb_snp_alloc || lb_wb_alloc) begin
        automatic line_id_t line = lb_snp_alloc ? lb_snp_line : lb_wb_line;
        if (lb_snp_alloc && lb_wb_alloc) fail("two line-buffer lines taken in one cycle");
        if (lb_used[line]) fail($sformatf("line-buffer line %0d taken twice", line));
        lb_used[line] = 1'b1;
      end

      if (lb_wr_valid && lb_wr_ready) begin
        if (!lb_used[lb_wr.line])
          fail($sformatf("write to line-buffer line %0d not taken", lb_wr.line));
        lb_data[lb_wr.line][lb_wr.beat]   = lb_wr.data;
        lb_poison[lb_wr.line][lb_wr.beat] = lb_wr.poison;
      end

      if (wb_valid && wb_ready) begin
        take_line(wb.granule, wb.line, "writeback");
        writebacks++;
      end

    end
  end

  function automatic void check_result();
    granule_t granule;
    op_t op;
    logic [63:0] old;
    bit old_poison;
    bit found = 1'b0;
    bit far_mode;
    bit near;
    bit went_far;
    foreach (queue[key]) begin
      if (queue[key].size() != 0 && queue[key][0].port == int'(rsp.port)
          && queue[key][0].txn == int'(rsp.txn)) begin
        granule = key;
        found   = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf(
           "result port %0d txn %0d is not the oldest atomic of any granule", rsp.port, rsp.txn));
      return;
    end
    op = queue[granule].pop_front();
    near = near_done[op.port][op.tag];
    went_far = 1'b0;
    near_done[op.port][op.tag] = 1'b0;
    tag_busy[op.port][op.tag] = 1'b0;
    if (trace)
      $display("%0d: result granule %h port %0d txn %0d data %h poison %0d, %0d left, takes %0d",
               cycle, granule, op.port, op.txn, rsp.data, rsp.poison, queue[granule].size(),
               takes_in_row.exists(granule) ? takes_in_row[granule] : 0);
    outstanding[op.port]--;
    results++;
    if (cycle - op.admitted < fastest_result) fastest_result = cycle - op.admitted;

    // The last answer of a far-mode queue is still given in far mode.
    far_mode = takes_in_row.exists(granule) && takes_in_row[granule] >= 2;
    if (queue[granule].size() == 0) takes_in_row[granule] = 0;

    // The first far result of a granule comes after every result of the line a snoop took, and
    // the model must not yet include the far atomics when it is compared with the snoop's copy.
    if (!near && far_done.exists(granule) && far_done[granule].size() != 0
        && same_far(far_done[granule][0], op)) begin
      void'(far_done[granule].pop_front());
      settle_checks(granule);
      went_far = 1'b1;
    end

    // A poisoned atomic at the head of a far queue is answered zero and poisoned, unexecuted.
    if (!near && !went_far) begin
      if (!(op.operand_poison || op.compare_poison)) begin
        fail($sformatf("result of port %0d txn %0d, executed neither near nor at the home",
                       op.port, op.txn));
      end else if (rsp.data != '0 || !rsp.poison || !far_mode) begin
        fail($sformatf("poisoned atomic of port %0d txn %0d answered %h poison %0d unexecuted%s",
                       op.port, op.txn, rsp.data, rsp.poison, far_mode ? "" : " in near mode"));
      end
      settle_checks(granule);
      far_skipped++;
      return;
    end
    memory[granule] = apply(memory[granule], op, old, old_poison);
    if (op.aop inside {AOP_FADD, AOP_FMIN, AOP_FMAX}) begin
      float_results++;
      if (op.asize == ASIZE_64 ? (old[62:52] == '1) : (old[30:23] == '1)) float_special++;
    end
    if (rsp.op != SRSP_ATOMIC) fail("result opcode is not SRSP_ATOMIC");
    if (rsp.data != old || rsp.poison != old_poison) begin
      fail($sformatf(
           "granule %h word %0d aop %0d size %0d: result %h poison %0d, expected %h %0d",
           granule,
           op.word,
           op.aop,
           op.asize,
           rsp.data,
           rsp.poison,
           old,
           old_poison
           ));
    end
  endfunction

  // Far flits carry only the operand bits the size uses.
  function automatic bit same_far(op_t far_op, op_t op);
    logic [63:0] mask;
    mask = (op.asize == ASIZE_64) ? '1 : 64'hffff_ffff;
    return far_op.word == op.word && far_op.high == op.high && far_op.aop == op.aop
        && far_op.asize == op.asize && far_op.operand == (op.operand & mask);
  endfunction

  function automatic void run_check(check_t entry);
    if (filled[entry.granule] == entry.filled) compare_line(entry);
    else skipped_checks++;
  endfunction

  function automatic void settle_checks(granule_t granule);
    check_t waiting[$];
    foreach (checks[index]) begin
      if (checks[index].granule == granule) run_check(checks[index]);
      else waiting.push_back(checks[index]);
    end
    checks = waiting;
  endfunction

  // The home takes the line's data, and the model compares it once the results are all in.
  function automatic void take_line(granule_t granule, line_id_t line, string what);
    check_t entry;
    lb_used[line] = 1'b0;
    entry.granule = granule;
    entry.what = what;
    entry.filled = filled[granule];
    for (int word = 0; word < 8; word++) begin
      entry.data.word[word]   = lb_data[line][word/4][64*(word%4)+:64];
      entry.data.poison[word] = lb_poison[line][word/4][word%4];
    end
    home[granule] = entry.data;
    checks.push_back(entry);
  endfunction

  function automatic void compare_line(check_t entry);
    for (int word = 0; word < 8; word++) begin
      if (entry.data.word[word] != memory[entry.granule].word[word]
          || entry.data.poison[word] != memory[entry.granule].poison[word]) begin
        fail($sformatf(
             "%s of granule %h: word %0d is %h poison %0d, expected %h %0d",
             entry.what,
             entry.granule,
             word,
             entry.data.word[word],
             entry.data.poison[word],
             memory[entry.granule].word[word],
             memory[entry.granule].poison[word]
             ));
      end
    end
  endfunction

  // A line surrendered to a snoop is taken in a later cycle, as the snoop's next lookup would.
  function automatic void snoop_step();
    if (!snoop_busy) return;
    unique case (snoop_state)
      0: begin
        if (cam[0].held && !cam[0].surrendered) begin
          cmd_valid[0] = 1'b1;
          cmd[0] = '{cmd: ACMD_SNOOP, granule: snoop_granule};
          snoop_state = 1;
        end else begin
          snoop_busy = 1'b0;
        end
      end
      // A line already on its way to a writeback ignores the command and leaves, and the
      // snoop would then find the tracker's claim instead.
      1: begin
        if (cam[0].surrendered) snoop_state = 2;
        if (!cam[0].held) snoop_busy = 1'b0;
        if (++snoop_wait > WATCHDOG) begin
          fail("line never surrendered to a snoop");
          snoop_busy = 1'b0;
        end
      end
      default: begin
        take_line(snoop_granule, cam[0].data_line, "snoop");
        if (trace)
          $display("%0d: snoop takes granule %h with %0d outstanding", cycle, snoop_granule,
                   queue.exists(snoop_granule) ? queue[snoop_granule].size() : 0);
        if (queue.exists(snoop_granule) && queue[snoop_granule].size() != 0) begin
          takes_in_row[snoop_granule] = takes_in_row.exists(snoop_granule)
              ? takes_in_row[snoop_granule] + 1 : 1;
        end
        cmd_valid[0] = 1'b1;
        cmd[0] = '{cmd: ACMD_TAKEN, granule: snoop_granule};
        snoops_taken++;
        snoop_busy = 1'b0;
      end
    endcase
  endfunction

  // WATCHDOG
  int idle_cycles = 0;

  always @(posedge clk) begin
    if (rsp_valid && rsp_ready) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles > WATCHDOG) begin
      automatic int busy = 0;
      for (int port = 0; port < NUM_SLICES; port++) busy += outstanding[port];
      if (busy != 0) begin
        $display("ERROR cycle %0d: no result for %0d cycles with %0d atomics outstanding", cycle,
                 WATCHDOG, busy);
        $fatal(1);
      end
      idle_cycles = 0;
    end
  end

endmodule
