// Unit testbench of the RAS unit: scrub pacing, injection sequencing and the uncorrectable queue
module tb_ras;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                  init_done;
  logic                  scrub_enable;
  logic     [      23:0] scrub_interval;
  inj_t                  inj_in;
  logic                  inj_done;
  inj_t                  inj_out;
  dir_ras_t [D-1:0]      dir_in;
  ras_dir_t [D-1:0]      dir_out;
  logic                  ue_busy;
  logic                  ue_done;

  rpf_ras #(
      .UE_DEPTH(DEPTH)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_init_done     (init_done),
      .i_scrub_enable  (scrub_enable),
      .i_scrub_interval(scrub_interval),
      .i_inj           (inj_in),
      .o_inj_done      (inj_done),
      .o_inj           (inj_out),
      .i_dir           (dir_in),
      .o_dir           (dir_out),
      .o_ue_busy       (ue_busy),
      .o_ue_done       (ue_done)
  );

  // CHECKS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $fatal(1, "tb_ras: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // SLICE SIDE
  // Each slice accepts a scrub read with its own probability. Every accepted read is logged.
  int unsigned ready_percent;
  int unsigned reads        [D][$];  // sets read, in order
  int unsigned read_cycles  [D][$];

  always @(negedge clk) begin
    cycle++;
    for (int dslice = 0; dslice < D; dslice++) begin
      dir_in[dslice].scrub_ready = dir_out[dslice].scrub_valid && init_done
          && ($urandom_range(99) < ready_percent);
    end
  end

  // Exactly one request leaves for the slices, one cycle after each request that arrives,
  // including the first cycle after reset.
  logic inj_in_before;

  always @(posedge clk) begin
    if (rst_n) begin
      check(inj_out.valid == inj_in_before, "injection request to the slices without a request");
    end
    inj_in_before = rst_n && inj_in.valid;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int dslice = 0; dslice < D; dslice++) begin
        if (dir_in[dslice].scrub_ready) begin
          reads[dslice].push_back(int'(dir_out[dslice].scrub_set));
          read_cycles[dslice].push_back(cycle);
        end
      end
    end
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_logs();
    for (int dslice = 0; dslice < D; dslice++) begin
      reads[dslice].delete();
      read_cycles[dslice].delete();
    end
  endtask

  task automatic reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(5);
    init_done = 1'b1;
    clear_logs();
  endtask

  // SCRUB PACING
  // With every read accepted at once, each slice reads one set per interval and walks the sets in
  // order. With backpressure the walk keeps its order and never runs ahead of the interval.
  task automatic test_pacing(int unsigned interval, int unsigned percent);
    int unsigned window;
    int unsigned enabled_cycle;
    reset();
    ready_percent = percent;
    scrub_interval = 24'(interval);
    idle(20);
    check(reads[0].size() == 0 && reads[3].size() == 0, "scrub read while disabled");
    scrub_enable = 1'b1;
    enabled_cycle = cycle;
    // Long intervals run for two reads, enough to time the gap between them.
    window = (interval > 1000 ? 2 : 130) * (interval == 0 ? 1 : interval) + 50;
    idle(window);
    scrub_enable = 1'b0;
    idle(4);
    for (int dslice = 0; dslice < D; dslice++) begin
      int unsigned expected;
      expected = window / (interval == 0 ? 1 : interval);
      for (int index = 0; index < reads[dslice].size(); index++) begin
        check(reads[dslice][index] == index % NUM_SETS,
              $sformatf("slice %0d read %0d is set %0d", dslice, index, reads[dslice][index]));
      end
      check(reads[dslice].size() <= expected + 1,
            $sformatf("slice %0d: %0d reads in %0d cycles at interval %0d", dslice,
                      reads[dslice].size(), window, interval));
      if (percent == 100) begin
        // The timer starts when scrub is enabled, so the first read waits one whole interval
        // and the cycle in which the request is registered.
        check(read_cycles[dslice].size() > 0
              && read_cycles[dslice][0] - enabled_cycle == (interval == 0 ? 1 : interval) + 1,
              $sformatf("slice %0d: first read %0d cycles after enabling, interval %0d", dslice,
                        read_cycles[dslice].size() > 0 ? read_cycles[dslice][0] - enabled_cycle : 0,
                        interval));
        check(reads[dslice].size() + 2 >= expected,
              $sformatf("slice %0d: only %0d reads in %0d cycles at interval %0d", dslice,
                        reads[dslice].size(), window, interval));
        for (int index = 1; index < read_cycles[dslice].size(); index++) begin
          int unsigned gap;
          gap = read_cycles[dslice][index] - read_cycles[dslice][index-1];
          check(gap == (interval == 0 ? 1 : interval),
                $sformatf("slice %0d: %0d cycles between reads at interval %0d", dslice, gap,
                          interval));
        end
      end
    end
    clear_logs();
    idle(3 * (interval + 2));
    check(reads[1].size() == 0, "scrub read after disabling");
  endtask

  // Reads are held through initialisation.
  task automatic test_no_read_during_init();
    rst_n = 1'b0;
    init_done = 1'b0;
    scrub_enable = 1'b1;
    scrub_interval = 24'd1;
    ready_percent = 100;
    idle(3);
    rst_n = 1'b1;
    clear_logs();
    for (int spin = 0; spin < 50; spin++) begin
      @(negedge clk);
      for (int dslice = 0; dslice < D; dslice++) begin
        check(!dir_out[dslice].scrub_valid, "scrub read offered during initialisation");
      end
    end
    init_done = 1'b1;
    idle(10);
    check(reads[2].size() >= 8, "scrub did not start after initialisation");
    scrub_enable = 1'b0;
  endtask

  // INJECTION
  // The request is passed on one cycle later, the set is read at once, and after the slice
  // reports the corrupting write the set is read again ahead of the walk.
  task automatic test_injection(int unsigned target, int unsigned set, int unsigned land_after);
    inj_t request;
    int unsigned count_before;
    int unsigned done_seen;
    reset();
    ready_percent = 100;
    scrub_enable = 1'b1;
    scrub_interval = 24'd3;
    idle(40);
    request = '0;
    request.valid = 1'b1;
    request.dslice = dslice_id_t'(target);
    request.set = set_t'(set);
    request.way = way_t'(set % NUM_WAYS);
    request.tag_copies = 2'(set);
    request.mask = {8'($urandom), 32'($urandom), 32'($urandom)};
    inj_in = request;
    @(negedge clk);
    inj_in = '0;
    check(inj_out == request, "injection request not passed on one cycle later");
    count_before = reads[target].size();
    idle(2);
    check(reads[target].size() > count_before && reads[target][count_before] == set,
          "set not read at once after the injection request");
    done_seen = 0;
    for (int spin = 0; spin < land_after; spin++) begin
      check(!inj_done, "injection done before the write");
      @(negedge clk);
    end
    dir_in[target].inj_land = 1'b1;
    #1;
    check(inj_done, "injection done not reported with the write");
    @(negedge clk);
    dir_in[target].inj_land = 1'b0;
    count_before = reads[target].size();
    idle(2);
    check(reads[target].size() > count_before && reads[target][count_before] == set,
          "set not read again after the corrupting write");
    for (int spin = 0; spin < 20; spin++) begin
      @(negedge clk);
      done_seen += inj_done;
    end
    check(done_seen == 0, "injection done reported twice");
    scrub_enable = 1'b0;
  endtask

  // UNCORRECTABLE QUEUE
  // The model keeps the queue's entries as the design note states them: slice p inserts into the
  // (p+1)-th free entry counted from entry 0, and each slice hands off its lowest queued entry.
  typedef struct {
    bit          used;
    int unsigned dslice;
    region_t     region;
    way_t        way;
    bit          handed;
  } ue_entry_t;

  ue_entry_t model[DEPTH];

  function automatic int free_entries();
    int count;
    count = 0;
    for (int entry = 0; entry < DEPTH; entry++) count += !model[entry].used;
    return count;
  endfunction

  function automatic int nth_free(int unsigned rank);
    int seen;
    seen = 0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (!model[entry].used) begin
        if (seen == rank) return entry;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic bit queued(int unsigned dslice, set_t set, way_t way);
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (model[entry].used && model[entry].dslice == dslice
          && set_of_region(model[entry].region) == set && model[entry].way == way) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_clear();
    for (int entry = 0; entry < DEPTH; entry++) model[entry].used = 0;
  endfunction

  task automatic quiet_slices();
    for (int dslice = 0; dslice < D; dslice++) begin
      dir_in[dslice].ue_insert = 1'b0;
      dir_in[dslice].ue_handoff = 1'b0;
      dir_in[dslice].ue_release = 1'b0;
      dir_in[dslice].inj_land = 1'b0;
    end
  endtask

  // Random inserts, hand-offs and releases from all four slices, against the model
  task automatic test_ue_queue(int unsigned rounds);
    int unsigned done_expected;
    int unsigned done_count;
    reset();
    model_clear();
    done_expected = 0;
    done_count = 0;
    for (int round = 0; round < rounds; round++) begin
      bit insert[D];
      bit handoff[D];
      bit release_now[D];
      region_t region[D];
      way_t way[D];
      int free_before;
      int pending_index[D];
      int insert_index[D];
      free_before = free_entries();

      // outputs of the queue against the model
      for (int dslice = 0; dslice < D; dslice++) begin
        check(dir_out[dslice].ue_full == (free_before < dslice + 1),
              $sformatf("slice %0d full %0d with %0d free", dslice, dir_out[dslice].ue_full,
                        free_before));
        pending_index[dslice] = -1;
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (pending_index[dslice] < 0 && model[entry].used && model[entry].dslice == dslice
              && !model[entry].handed) pending_index[dslice] = entry;
        end
        check(dir_out[dslice].ue_pending == (pending_index[dslice] >= 0),
              $sformatf("slice %0d pending flag", dslice));
        insert_index[dslice] = nth_free(dslice);
      end
      check(ue_busy == (free_before != DEPTH), "UE_BUSY against the queue");
      done_count += ue_done;

      // stimulus
      for (int dslice = 0; dslice < D; dslice++) begin
        set_t set;
        set = set_t'($urandom_range(3));
        region[dslice] = {30'($urandom_range(7)), set};
        way[dslice] = way_t'($urandom_range(3));
        dir_in[dslice].ue_lookup_set = set;
        #1;
        for (int check_way = 0; check_way < NUM_WAYS; check_way++) begin
          check(dir_out[dslice].ue_known[check_way] == queued(dslice, set, way_t'(check_way)),
                $sformatf("slice %0d known way %0d of set %0d", dslice, check_way, set));
        end
        insert[dslice] = !dir_out[dslice].ue_full && !queued(dslice, set, way[dslice])
            && $urandom_range(2) == 0;
        handoff[dslice] = dir_out[dslice].ue_pending && $urandom_range(3) == 0;
        release_now[dslice] = $urandom_range(3) == 0;
        dir_in[dslice].ue_insert = insert[dslice];
        dir_in[dslice].ue_insert_region = region[dslice];
        dir_in[dslice].ue_insert_way = way[dslice];
        dir_in[dslice].ue_handoff = handoff[dslice];
        if (handoff[dslice]) begin
          check(dir_out[dslice].ue_pending_region == model[pending_index[dslice]].region
                && dir_out[dslice].ue_pending_way == model[pending_index[dslice]].way,
                $sformatf("slice %0d hands off another region", dslice));
        end
        // a release names a queued way of the slice half of the time
        dir_in[dslice].ue_release = release_now[dslice];
        dir_in[dslice].ue_release_set = set_t'($urandom_range(3));
        dir_in[dslice].ue_release_way = way_t'($urandom_range(3));
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (model[entry].used && model[entry].dslice == dslice && model[entry].handed
              && $urandom_range(1) == 0) begin
            dir_in[dslice].ue_release_set = set_of_region(model[entry].region);
            dir_in[dslice].ue_release_way = model[entry].way;
          end
        end
      end
      @(negedge clk);

      // model update: hand-offs, releases, then inserts into entries free before the cycle
      for (int dslice = 0; dslice < D; dslice++) begin
        if (handoff[dslice]) model[pending_index[dslice]].handed = 1;
      end
      begin
        bit any_release;
        any_release = 0;
        for (int entry = 0; entry < DEPTH; entry++) begin
          int unsigned owner;
          owner = model[entry].dslice;
          if (model[entry].used && release_now[owner]
              && set_of_region(model[entry].region) == dir_in[owner].ue_release_set
              && model[entry].way == dir_in[owner].ue_release_way) begin
            model[entry].used = 0;
            any_release = 1;
          end
        end
        done_expected += any_release;
      end
      for (int dslice = 0; dslice < D; dslice++) begin
        if (insert[dslice]) begin
          model[insert_index[dslice]].used = 1;
          model[insert_index[dslice]].dslice = dslice;
          model[insert_index[dslice]].region = region[dslice];
          model[insert_index[dslice]].way = way[dslice];
          model[insert_index[dslice]].handed = 0;
        end
      end
      quiet_slices();
    end
    done_count += ue_done;
    check(done_count == done_expected,
          $sformatf("UE_DONE pulses %0d, cycles with a release %0d", done_count, done_expected));
  endtask

  // The queue fills, all four slices insert in one cycle, and it empties with a pulse per release.
  task automatic test_ue_fill();
    reset();
    model_clear();
    for (int dslice = 0; dslice < D; dslice++) begin
      dir_in[dslice].ue_insert = 1'b1;
      dir_in[dslice].ue_insert_region = {30'd5, set_t'(dslice)};
      dir_in[dslice].ue_insert_way = way_t'(1);
      dir_in[dslice].ue_lookup_set = set_t'(dslice);
    end
    #1;
    for (int dslice = 0; dslice < D; dslice++) check(!dir_out[dslice].ue_full, "full when empty");
    @(negedge clk);
    for (int dslice = 0; dslice < D; dslice++) begin
      dir_in[dslice].ue_insert_region = {30'd6, set_t'(dslice)};
      dir_in[dslice].ue_insert_way = way_t'(2);
    end
    @(negedge clk);
    quiet_slices();
    #1;
    for (int dslice = 0; dslice < D; dslice++) begin
      check(dir_out[dslice].ue_full, $sformatf("slice %0d not full with eight queued", dslice));
      check(dir_out[dslice].ue_known == 8'b0000_0110, "both ways of the slice's set known");
    end
    check(ue_busy, "UE_BUSY with a full queue");
    // hand off and release one region per slice
    for (int dslice = 0; dslice < D; dslice++) begin
      check(dir_out[dslice].ue_pending && dir_out[dslice].ue_pending_way == way_t'(1),
            "the first queued region is handed off first");
      dir_in[dslice].ue_handoff = 1'b1;
    end
    @(negedge clk);
    quiet_slices();
    dir_in[2].ue_release = 1'b1;
    dir_in[2].ue_release_set = set_t'(2);
    dir_in[2].ue_release_way = way_t'(1);
    @(negedge clk);
    quiet_slices();
    #1;
    check(ue_done, "UE_DONE after a release");
    check(!dir_out[0].ue_full && dir_out[1].ue_full, "one free entry lets only slice 0 insert");
    // drain everything
    for (int round = 0; round < 2; round++) begin
      for (int dslice = 0; dslice < D; dslice++) dir_in[dslice].ue_handoff = dir_out[dslice].ue_pending;
      @(negedge clk);
      quiet_slices();
    end
    for (int dslice = 0; dslice < D; dslice++) begin
      for (int way = 1; way <= 2; way++) begin
        dir_in[dslice].ue_release = 1'b1;
        dir_in[dslice].ue_release_set = set_t'(dslice);
        dir_in[dslice].ue_release_way = way_t'(way);
        @(negedge clk);
        quiet_slices();
      end
    end
    idle(2);
    check(!ue_busy, "UE_BUSY after every region is released");
  endtask

  // MAIN
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    scrub_enable = 1'b0;
    scrub_interval = 24'd1024;
    inj_in = '0;
    dir_in = '0;
    ready_percent = 100;

    test_no_read_during_init();
    test_pacing(1, 100);
    test_pacing(0, 100);
    test_pacing(7, 100);
    test_pacing(5, 40);
    test_pacing(70000, 100);
    for (int target = 0; target < D; target++) begin
      test_injection(target, 17 * target + 3, target * 5);
    end
    test_ue_fill();
    test_ue_queue(3000);

    $display("tb_ras: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_ras failed");
    end
    $finish;
  end

endmodule
