// Fence engine testbench with a stamping model, admission, performed writes and slice acceptance
module tb_fence_engine;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned COUNT_W = 6;  // small, so random traffic reaches the write block
  localparam int unsigned PERF_PORTS = 4;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned BLOCK_LEVEL = COUNT_MAX - 3 * NUM_SLICES;
  localparam int unsigned EPOCHS = 1 << FENCE_EPOCH_W;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned DRAIN_LIMIT = 2000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic         [ NUM_SLICES-1:0]               write_valid;
  fence_stamp_t [ NUM_SLICES-1:0]               write;
  logic         [ NUM_SLICES-1:0]               open_valid;
  fence_open_t  [ NUM_SLICES-1:0]               open;
  logic         [NUM_STREAMS-1:0]               write_block;
  logic                                         adm_valid;
  logic                                         adm_ready;
  slice_id_t                                    adm_port;
  logic         [SLICE_TXN_W-1:0]               adm_txn;
  fence_stamp_t                                 adm_stamp;
  logic         [ PERF_PORTS-1:0]               perf_valid;
  fence_stamp_t [ PERF_PORTS-1:0]               perf;
  logic                                         rsp_valid;
  logic                                         rsp_ready;
  srsp_short_t                                  rsp;
  logic         [ NUM_SLICES-1:0]               taken;
  logic         [ NUM_SLICES-1:0]               done_valid;
  logic         [ NUM_SLICES-1:0][STREAM_W-1:0] done_stream;

  // INPUTS FOR THE NEXT CYCLE
  logic         [ NUM_SLICES-1:0]               write_valid_n;
  fence_stamp_t [ NUM_SLICES-1:0]               write_n;
  logic         [ NUM_SLICES-1:0]               open_valid_n;
  fence_open_t  [ NUM_SLICES-1:0]               open_n;
  logic                                         adm_valid_n;
  slice_id_t                                    adm_port_n;
  logic         [SLICE_TXN_W-1:0]               adm_txn_n;
  fence_stamp_t                                 adm_stamp_n;
  logic         [ PERF_PORTS-1:0]               perf_valid_n;
  fence_stamp_t [ PERF_PORTS-1:0]               perf_n;
  logic                                         rsp_ready_n;
  logic         [ NUM_SLICES-1:0]               taken_n;
  logic                                         rst_n_n;

  initial begin
    forever begin
      @(negedge clk);
      write_valid = write_valid_n;
      write = write_n;
      open_valid = open_valid_n;
      open = open_n;
      adm_valid = adm_valid_n;
      adm_port = adm_port_n;
      adm_txn = adm_txn_n;
      adm_stamp = adm_stamp_n;
      perf_valid = perf_valid_n;
      perf = perf_n;
      rsp_ready = rsp_ready_n;
      taken = taken_n;
      rst_n = rst_n_n;
    end
  end

  rpf_fence_engine #(
      .COUNT_W   (COUNT_W),
      .PERF_PORTS(PERF_PORTS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_write_valid(write_valid),
      .i_write      (write),
      .i_open_valid (open_valid),
      .i_open       (open),
      .o_write_block(write_block),
      .i_adm_valid  (adm_valid),
      .o_adm_ready  (adm_ready),
      .i_adm_port   (adm_port),
      .i_adm_txn    (adm_txn),
      .i_adm_stamp  (adm_stamp),
      .i_perf_valid (perf_valid),
      .i_perf       (perf),
      .o_rsp_valid  (rsp_valid),
      .i_rsp_ready  (rsp_ready),
      .o_rsp        (rsp),
      .i_taken      (taken),
      .o_done_valid (done_valid),
      .o_done_stream(done_stream)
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

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[47:16] % 32'(range));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // STREAM MODEL
  // Epochs are counted without wrapping here, so coverage is judged on whole numbers.
  typedef struct {
    int unsigned stream;
    int unsigned epoch;
    longint      reported;  // cycle its report was applied
  } write_t;

  typedef struct {
    int unsigned seq;
    bit          closes;
    int unsigned epoch;
    bit          admitted;
    int unsigned port;
    int unsigned txn;
    longint      opened;
  } fence_t;

  int unsigned epoch_now[NUM_STREAMS];
  int unsigned tail[NUM_STREAMS];
  int unsigned open_count[NUM_STREAMS];  // from its report until the slice took it
  fence_t fences[NUM_STREAMS][$];
  write_t writes[$];
  int unsigned count[NUM_STREAMS][EPOCHS];  // what the engine has been told
  int unsigned accept_q[NUM_SLICES][$];  // streams of completions not yet taken
  int done_exp[NUM_SLICES];
  int unsigned next_txn = 0;

  // STIMULUS SETTINGS
  int unsigned write_pct;
  int unsigned fence_pct;
  int unsigned release_pct;
  int unsigned adm_pct;
  int unsigned perf_pct;
  int unsigned rsp_ready_pct;
  int unsigned taken_pct;
  int unsigned hot_streams;  // streams that carry traffic
  bit reverse_admission;

  // STATISTICS
  int unsigned completed = 0;
  int unsigned releases_done = 0;
  int unsigned releases_waited = 0;  // releases that saw a covered write outstanding
  int unsigned block_cycles = 0;
  int unsigned max_count = 0;

  function automatic bit expected_block(int unsigned stream);
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      if (count[stream][epoch] > BLOCK_LEVEL) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit covered_outstanding(int unsigned stream, int unsigned epoch);
    foreach (writes[index]) begin
      if (writes[index].stream == stream && writes[index].epoch <= epoch) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ONE CYCLE OF THE MODELS
  // Outputs are sampled before the edge and inputs driven after it.
  task automatic tick();
    cycle++;

    // Inputs of the cycle just ended reach the model
    for (int port = 0; port < NUM_SLICES; port++) begin
      if (write_valid[port]) begin
        write_t item;
        item.stream = write[port].stream;
        item.epoch = epoch_now[item.stream];
        item.reported = longint'(cycle);
        check(write[port].epoch == FENCE_EPOCH_W'(item.epoch), "stimulus epoch");
        writes.push_back(item);
        count[item.stream][item.epoch%EPOCHS]++;
        check(count[item.stream][item.epoch%EPOCHS] <= COUNT_MAX, $sformatf(
              "stream %0d epoch %0d holds %0d writes, more than the counter",
              item.stream,
              item.epoch,
              count[item.stream][item.epoch%EPOCHS]
              ));
        if (count[item.stream][item.epoch%EPOCHS] > max_count) begin
          max_count = count[item.stream][item.epoch%EPOCHS];
        end
      end
    end
    for (int port = 0; port < NUM_SLICES; port++) begin
      if (open_valid[port]) begin
        fence_t item;
        int unsigned stream = open[port].stamp.stream;
        item.seq = tail[stream];
        item.closes = open[port].closes;
        item.epoch = epoch_now[stream];
        item.admitted = 1'b0;
        item.opened = longint'(cycle);
        check(open[port].stamp.epoch == FENCE_EPOCH_W'(item.seq), "stimulus sequence");
        tail[stream]++;
        if (item.closes) begin
          epoch_now[stream]++;
        end
        fences[stream].push_back(item);
      end
    end
    if (adm_valid) begin
      check(adm_ready, "admission refused");
      foreach (fences[adm_stamp.stream][index]) begin
        if (FENCE_EPOCH_W'(fences[adm_stamp.stream][index].seq) == adm_stamp.epoch) begin
          fences[adm_stamp.stream][index].admitted = 1'b1;
          fences[adm_stamp.stream][index].port = adm_port;
          fences[adm_stamp.stream][index].txn = adm_txn;
        end
      end
    end
    for (int source = 0; source < PERF_PORTS; source++) begin
      if (perf_valid[source]) begin
        count[perf[source].stream][perf[source].epoch]--;
      end
    end

    // Completions
    if (rsp_valid && rsp_ready) begin
      int found_stream = -1;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (fences[stream].size() > 0 && fences[stream][0].admitted &&
            fences[stream][0].port == int'(rsp.port) && fences[stream][0].txn == int'(rsp.txn)) begin
          found_stream = stream;
        end
      end
      check(rsp.op == SRSP_FENCE && rsp.data == '0 && !rsp.poison, $sformatf(
            "completion fields %p", rsp));
      check(found_stream >= 0, $sformatf(
            "completion port %0d txn %0h is not the oldest fence of any stream", rsp.port, rsp.txn
            ));
      if (found_stream >= 0) begin
        fence_t item = fences[found_stream].pop_front();
        if (item.closes) begin
          check(!covered_outstanding(found_stream, item.epoch), $sformatf(
                "release of stream %0d epoch %0d completed with a covered write outstanding",
                found_stream,
                item.epoch
                ));
          releases_done++;
        end
        accept_q[rsp.port].push_back(found_stream);
        completed++;
      end
    end

    // Slice acceptance reports
    for (int port = 0; port < NUM_SLICES; port++) begin
      check(
          done_valid[port] == (done_exp[port] >= 0) &&
                (done_exp[port] < 0 || int'(done_stream[port]) == done_exp[port]),
          $sformatf(
          "port %0d done %0d stream %0d, expected %0d",
          port,
          done_valid[port],
          done_stream[port],
          done_exp[port]
          ));
      if (done_valid[port]) begin
        check(open_count[done_stream[port]] > 0, "done with no fence open");
        open_count[done_stream[port]]--;
      end
      done_exp[port] = -1;
      if (taken[port]) begin
        done_exp[port] = int'(accept_q[port].pop_front());
      end
    end

    // DRIVE NEXT CYCLE
    // Writes performed, oldest report at least one cycle old
    perf_valid_n = '0;
    perf_n = '0;
    for (int source = 0; source < PERF_PORTS; source++) begin
      if (writes.size() > 0 && chance(perf_pct)) begin
        int index = int'(rnd(writes.size()));
        if (writes[index].reported < longint'(cycle)) begin
          perf_valid_n[source]  = 1'b1;
          perf_n[source].stream = STREAM_W'(writes[index].stream);
          perf_n[source].epoch  = FENCE_EPOCH_W'(writes[index].epoch);
          if (covered_by_open(writes[index])) begin
            releases_waited++;
          end
          writes.delete(index);
        end
      end
    end

    // Writes and fences taken at the ports
    write_valid_n = '0;
    open_valid_n  = '0;
    begin
      int unsigned closes_now[NUM_STREAMS];
      int unsigned fences_now[NUM_STREAMS];
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        closes_now[stream] = 0;
        fences_now[stream] = 0;
      end
      for (int port = 0; port < NUM_SLICES; port++) begin
        int unsigned stream = rnd(hot_streams);
        if (chance(fence_pct) && open_count[stream] + fences_now[stream] < FENCE_SLOTS) begin
          open_valid_n[port] = 1'b1;
          open_n[port].stamp.stream = STREAM_W'(stream);
          open_n[port].stamp.epoch = FENCE_EPOCH_W'(tail[stream] + fences_now[stream]);
          open_n[port].closes = chance(release_pct);
          open_n[port].epoch = FENCE_EPOCH_W'(epoch_now[stream] + closes_now[stream]);
          closes_now[stream] += int'(open_n[port].closes);
          fences_now[stream]++;
        end else if (chance(write_pct) && !write_block[stream]) begin
          write_valid_n[port]  = 1'b1;
          write_n[port].stream = STREAM_W'(stream);
          write_n[port].epoch  = FENCE_EPOCH_W'(epoch_now[stream]);
        end
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        open_count[stream] += fences_now[stream];
      end
    end

    // Admission of one fence whose report has been applied
    adm_valid_n = 1'b0;
    if (chance(adm_pct)) begin
      int pick_stream = -1;
      int pick_index = -1;
      int start = int'(rnd(NUM_STREAMS));
      for (int offset = 0; offset < NUM_STREAMS && pick_stream < 0; offset++) begin
        int stream = (start + offset) % NUM_STREAMS;
        for (int index = 0; index < fences[stream].size(); index++) begin
          int pos = reverse_admission ? fences[stream].size() - 1 - index : index;
          if (!fences[stream][pos].admitted && pick_stream < 0) begin
            pick_stream = stream;
            pick_index  = pos;
          end
        end
      end
      if (pick_stream >= 0) begin
        adm_valid_n = 1'b1;
        adm_port_n  = SLICE_W'(rnd(NUM_SLICES));
        adm_txn_n   = SLICE_TXN_W'(next_txn);
        next_txn++;
        adm_stamp_n.stream = STREAM_W'(pick_stream);
        adm_stamp_n.epoch  = FENCE_EPOCH_W'(fences[pick_stream][pick_index].seq);
      end
    end

    // Slice side
    rsp_ready_n = chance(rsp_ready_pct);
    for (int port = 0; port < NUM_SLICES; port++) begin
      int unsigned pending = accept_q[port].size();
      if (done_exp[port] >= 0) begin
        pending = 0;
      end
      taken_n[port] = pending > 0 && chance(taken_pct);
    end
  endtask

  function automatic bit covered_by_open(write_t item);
    foreach (fences[item.stream][index]) begin
      if (fences[item.stream][index].closes && fences[item.stream][index].epoch >= item.epoch) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Block check
  // The engine's block register at cycle t reflects the counters at the end of cycle t-2 as
  // the model holds them, because the model applies a cycle's reports at its tick.
  bit block_model[NUM_STREAMS][$];

  task automatic check_block();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      block_model[stream].push_back(expected_block(stream));
      if (block_model[stream].size() > 2) begin
        void'(block_model[stream].pop_front());
      end
      if (block_model[stream].size() == 2) begin
        check(write_block[stream] == block_model[stream][0], $sformatf(
              "stream %0d block %0d, expected %0d",
              stream,
              write_block[stream],
              block_model[stream][0]
              ));
      end
      block_cycles += int'(write_block[stream]);
    end
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      check_block();
      tick();
    end
  endtask

  function automatic bit idle();
    bit busy = writes.size() > 0 || rsp_valid || perf_valid_n != '0 || perf_valid != '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      busy |= fences[stream].size() > 0 || open_count[stream] > 0;
    end
    for (int port = 0; port < NUM_SLICES; port++) begin
      busy |= accept_q[port].size() > 0 || done_exp[port] >= 0;
    end
    return !busy;
  endfunction

  task automatic set_quiet();
    write_pct = 0;
    fence_pct = 0;
    adm_pct = 100;
    perf_pct = 60;
    rsp_ready_pct = 100;
    taken_pct = 100;
  endtask

  task automatic set_random(int unsigned streams);
    write_pct = 40;
    fence_pct = 8;
    release_pct = 60;
    adm_pct = 70;
    perf_pct = 50;
    rsp_ready_pct = 70;
    taken_pct = 60;
    hot_streams = streams;
    reverse_admission = 1'b0;
  endtask

  task automatic drain(string phase);
    int unsigned waited = 0;
    set_quiet();
    while (!idle() && waited < DRAIN_LIMIT) begin
      run(1);
      waited++;
    end
    check(idle(), $sformatf(
          "%s: fences or writes did not drain within %0d cycles", phase, DRAIN_LIMIT));
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        check(count[stream][epoch] == 0, "model count left over");
      end
    end
    run(4);
  endtask

  task automatic clear_models();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      epoch_now[stream]  = 0;
      tail[stream]       = 0;
      open_count[stream] = 0;
      fences[stream].delete();
      block_model[stream].delete();
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        count[stream][epoch] = 0;
      end
    end
    writes.delete();
    for (int port = 0; port < NUM_SLICES; port++) begin
      accept_q[port].delete();
      done_exp[port] = -1;
    end
    write_valid_n = '0;
    open_valid_n = '0;
    adm_valid_n = 1'b0;
    perf_valid_n = '0;
    taken_n = '0;
    rsp_ready_n = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n_n = 1'b0;
    clear_models();
    repeat (4) @(posedge clk);
    rst_n_n = 1'b1;
  endtask

  // DIRECTED: FOUR FENCES OF ONE STREAM ADMITTED NEWEST FIRST
  // Release and acquire on stream 5, writes in the next epoch, then release and acquire again.
  // The writes are performed newest epoch first, so only the stream order and the counters keep
  // the completions right.
  task automatic step();
    @(posedge clk);
    check_block();
    tick();
  endtask

  task automatic test_window();
    int unsigned done_before = completed;
    set_quiet();
    perf_pct = 0;
    adm_pct = 0;
    hot_streams = 1;
    step();
    for (int port = 0; port < 4; port++) begin
      write_valid_n[port] = 1'b1;
      write_n[port] = '{stream: 4'd5, epoch: FENCE_EPOCH_W'(epoch_now[5])};
    end
    step();
    for (int port = 0; port < 2; port++) begin
      open_valid_n[port]  = 1'b1;
      open_n[port].stamp  = '{stream: 4'd5, epoch: FENCE_EPOCH_W'(tail[5] + port)};
      open_n[port].closes = port == 0;
      open_n[port].epoch  = FENCE_EPOCH_W'(epoch_now[5]);
    end
    open_count[5] += 2;
    step();
    for (int port = 4; port < NUM_SLICES; port++) begin
      write_valid_n[port] = 1'b1;
      write_n[port] = '{stream: 4'd5, epoch: FENCE_EPOCH_W'(epoch_now[5])};
    end
    step();
    for (int port = 2; port < 4; port++) begin
      open_valid_n[port]  = 1'b1;
      open_n[port].stamp  = '{stream: 4'd5, epoch: FENCE_EPOCH_W'(tail[5] + port - 2)};
      open_n[port].closes = port == 2;
      open_n[port].epoch  = FENCE_EPOCH_W'(epoch_now[5]);
    end
    open_count[5] += 2;
    step();
    // admit newest first, with every write outstanding
    reverse_admission = 1'b1;
    adm_pct = 100;
    run(12);
    check(completed == done_before, "window: a fence completed before its writes were performed");
    perf_pct = 100;
    run(40);
    check(completed == done_before + 4, $sformatf(
          "window: %0d of 4 fences completed", completed - done_before));
    reverse_admission = 1'b0;
    drain("window");
  endtask

  // DIRECTED: FULL COUNTERS
  // Every port writes stream 2 each cycle with nothing performed until the block stops them.
  task automatic test_full_counter();
    int unsigned held = 0;
    set_quiet();
    perf_pct = 0;
    write_pct = 100;
    hot_streams = 1;
    fence_pct = 0;
    run(COUNT_MAX);
    for (int cycle_count = 0; cycle_count < 20; cycle_count++) begin
      run(1);
      held += int'(write_block[0]);
    end
    check(held == 20, "full counter: stream 0 not held at the block level");
    check(max_count <= COUNT_MAX && max_count > BLOCK_LEVEL, $sformatf(
          "full counter: highest count %0d", max_count));
    write_pct = 0;
    perf_pct  = 100;
    drain("full counter");
    check(write_block == '0, "full counter: block left on after the writes were performed");
  endtask

  // DIRECTED: FIRST CYCLE AFTER RESET
  // A fence and a write arrive in the first cycle after reset and the fence still waits.
  task automatic test_first_cycle();
    int unsigned done_before = completed;
    set_quiet();
    perf_pct = 0;
    rst_n_n  = 1'b0;
    clear_models();
    repeat (4) @(posedge clk);
    rst_n_n = 1'b1;
    write_valid_n[0] = 1'b1;
    write_n[0] = '{stream: 4'd9, epoch: 3'd0};
    open_valid_n[1] = 1'b1;
    open_n[1] = '{stamp: '{stream: 4'd9, epoch: 3'd0}, closes: 1'b1, epoch: 3'd0};
    open_count[9] = 1;
    @(posedge clk);
    check(rst_n, "reset still applied");
    tick();
    run(20);
    check(completed == done_before, "first cycle: release completed before its write");
    perf_pct = 100;
    drain("first cycle");
    check(completed == done_before + 1, "first cycle: release did not complete");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state ^= longint'(seed) * 64'hD1B5_4A32_D192_ED03;
    void'(rnd(2));

    rst_n = 1'b0;
    hot_streams = 1;
    release_pct = 50;
    reverse_admission = 1'b0;
    write_n = '0;
    open_n = '0;
    adm_port_n = '0;
    adm_txn_n = '0;
    adm_stamp_n = '0;
    perf_n = '0;
    set_quiet();
    reset_dut();
    run(4);

    test_window();
    test_full_counter();
    test_first_cycle();

    set_random(3);
    run(RANDOM_CYCLES);
    drain("random, three streams");

    set_random(NUM_STREAMS);
    run(RANDOM_CYCLES / 2);
    drain("random, all streams");

    // reset with fences and writes open, then traffic again
    set_random(4);
    run(RANDOM_CYCLES / 8);
    reset_dut();
    set_random(4);
    run(RANDOM_CYCLES / 4);
    drain("after reset");

    check(completed > 100 && releases_done > 50 && releases_waited > 20 && block_cycles > 0,
          $sformatf(
          "coverage: %0d completed, %0d releases, %0d waited on writes, %0d block cycles",
          completed,
          releases_done,
          releases_waited,
          block_cycles
          ));
    $display(
        "tb_fence_engine seed %0d: %0d cycles, %0d checks, %0d errors, %0d fences, %0d releases",
        seed, cycle, checks, errors, completed, releases_done);
    if (errors != 0) begin
      $fatal(1, "tb_fence_engine failed");
    end
    $finish;
  end

endmodule
