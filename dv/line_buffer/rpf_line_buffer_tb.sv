// Line buffer testbench with a reference model of lines, classes and banks
module rpf_line_buffer_tb;
  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned NUM_CLASSES = NUM_LINE_CLASSES;
  localparam int unsigned RESERVES = LB_SNOOP_RESERVE + LB_RECALL_RESERVE;
  localparam int unsigned STEADY = 3;  // cycles an offer may take to come back

  int unsigned seed;
  int unsigned test_cycles;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // DUT
  logic      [  NUM_CLASSES-1:0] o_alloc_ready;
  line_id_t  [  NUM_CLASSES-1:0] o_alloc_line;
  logic      [  NUM_CLASSES-1:0] i_alloc;
  logic      [LB_FREE_PORTS-1:0] i_free_valid;
  line_id_t  [LB_FREE_PORTS-1:0] i_free_line;
  logic      [     LB_PORTS-1:0] i_wr_valid;
  logic      [     LB_PORTS-1:0] o_wr_ready;
  lb_wr_t    [     LB_PORTS-1:0] i_wr;
  logic      [     LB_PORTS-1:0] i_rd_valid;
  logic      [     LB_PORTS-1:0] o_rd_ready;
  lb_rd_t    [     LB_PORTS-1:0] i_rd;
  logic      [     LB_PORTS-1:0] o_rdata_valid;
  lb_rdata_t [     LB_PORTS-1:0] o_rdata;
  logic      [      LINE_ID_W:0] o_free_count;

  rpf_line_buffer u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_alloc_ready(o_alloc_ready),
      .o_alloc_line (o_alloc_line),
      .i_alloc      (i_alloc),
      .i_free_valid (i_free_valid),
      .i_free_line  (i_free_line),
      .i_wr_valid   (i_wr_valid),
      .o_wr_ready   (o_wr_ready),
      .i_wr         (i_wr),
      .i_rd_valid   (i_rd_valid),
      .o_rd_ready   (o_rd_ready),
      .i_rd         (i_rd),
      .o_rdata_valid(o_rdata_valid),
      .o_rdata      (o_rdata),
      .o_free_count (o_free_count)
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

  function automatic beat_data_t random_beat();
    beat_data_t data;
    for (int word = 0; word < 2 * WORDS_PER_BEAT; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  // MODEL
  int           owner              [  NUM_LINES];  // class holding the line, -1 when free
  int unsigned  held               [NUM_CLASSES];
  beat_data_t   line_data          [  NUM_LINES]                                           [2];
  beat_poison_t line_poison        [  NUM_LINES]                                           [2];
  bit           written            [  NUM_LINES]                                           [2];
  int unsigned  limit              [NUM_CLASSES];  // lines a class may hold in this window
  int unsigned  alloc_percent      [NUM_CLASSES];
  int unsigned  free_percent;

  bit           read_due           [   LB_PORTS];
  beat_data_t   read_data          [   LB_PORTS];
  beat_poison_t read_poison        [   LB_PORTS];
  int unsigned  wr_lost            [   LB_PORTS];
  int unsigned  rd_lost            [   LB_PORTS];
  int unsigned  steady_ready       [NUM_CLASSES];

  int unsigned  count_conflicts;
  int unsigned  count_reads;
  int unsigned  count_allocs       [NUM_CLASSES];
  int unsigned  count_shared_snoop;

  function automatic int unsigned held_total();
    int unsigned total;
    total = 0;
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) total += held[class_idx];
    return total;
  endfunction

  function automatic int pick_owned(bit need_written, int beat);
    int start;
    start = $urandom_range(NUM_LINES - 1, 0);
    for (int step = 0; step < NUM_LINES; step++) begin
      int line;
      line = (start + step) % NUM_LINES;
      if (owner[line] >= 0 && (!need_written || written[line][beat])) return line;
    end
    return -1;
  endfunction

  // RESETS IN TRAFFIC
  localparam int unsigned NUM_RESETS = 4;

  int unsigned reset_at                                                      [NUM_RESETS];
  int unsigned reset_len                                                     [NUM_RESETS];
  int unsigned resets_done;
  int unsigned reset_end;
  int unsigned since_reset;  // cycles with i_rst_n high since the last reset
  bit          in_reset_r;  // an edge has sampled i_rst_n low
  int          probe_line;
  int unsigned count_first_access;

  function automatic void plan_resets();
    int unsigned slot;
    slot = (test_cycles - 1000) / NUM_RESETS;
    for (int index = 0; index < NUM_RESETS; index++) begin
      reset_at[index]  = 500 + index * slot + $urandom_range(slot - 100, 0);
      reset_len[index] = $urandom_range(6, 1);
    end
  endfunction

  function automatic void reset_model();
    for (int line = 0; line < NUM_LINES; line++) begin
      owner[line] = -1;
      written[line][0] = 1'b0;
      written[line][1] = 1'b0;
    end
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
      held[class_idx] = 0;
      steady_ready[class_idx] = 0;
    end
    for (int port = 0; port < LB_PORTS; port++) begin
      read_due[port] = 1'b0;
      wr_lost[port]  = 0;
      rd_lost[port]  = 0;
    end
  endfunction

  // Nothing may be offered, accepted or returned once an edge has sampled
  // the reset, and the ports refuse from the first cycle it is low.
  function automatic void check_in_reset();
    if (o_wr_ready != '0 || o_rd_ready != '0) fail("a port is ready during reset");
    if (!in_reset_r) return;
    if (o_alloc_ready != '0) fail("a line is offered during reset");
    if (o_rdata_valid != '0) fail("read data valid during reset");
    if (32'(o_free_count) != NUM_LINES)
      fail($sformatf("free count %0d during reset", o_free_count));
  endfunction

  // Random requests on every input while reset is low
  function automatic void drive_reset_noise();
    for (int port = 0; port < LB_FREE_PORTS; port++) begin
      i_free_valid[port] <= chance(50);
      i_free_line[port]  <= line_id_t'($urandom_range(NUM_LINES - 1, 0));
    end
    for (int port = 0; port < LB_PORTS; port++) begin
      i_wr_valid[port]  <= chance(70);
      i_wr[port].line   <= line_id_t'($urandom_range(NUM_LINES - 1, 0));
      i_wr[port].beat   <= 1'($urandom());
      i_wr[port].data   <= random_beat();
      i_wr[port].poison <= beat_poison_t'($urandom());
      i_rd_valid[port]  <= chance(70);
      i_rd[port].line   <= line_id_t'($urandom_range(NUM_LINES - 1, 0));
      i_rd[port].beat   <= 1'($urandom());
    end
  endfunction

  // The first cycle after reset writes both beats of one line, one on each
  // port, and the next cycle reads them back.
  function automatic void drive_first_access();
    probe_line = $urandom_range(NUM_LINES - 1, 0);
    i_free_valid <= '0;
    for (int port = 0; port < LB_PORTS; port++) begin
      lb_wr_t wr;
      wr.line   = line_id_t'(probe_line);
      wr.beat   = port[0];
      wr.data   = random_beat();
      wr.poison = beat_poison_t'($urandom());
      i_wr_valid[port] <= 1'b1;
      i_wr[port] <= wr;
      i_rd_valid[port] <= 1'b0;
    end
  endfunction

  function automatic void drive_probe_read();
    for (int port = 0; port < LB_PORTS; port++) begin
      if (!written[probe_line][port]) fail("first write after reset was not taken");
      i_rd_valid[port] <= 1'b1;
      i_rd[port].line  <= line_id_t'(probe_line);
      i_rd[port].beat  <= port[0];
    end
    count_first_access++;
  endfunction

  // ONE CYCLE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check_in_reset();
      in_reset_r <= 1'b1;
      if (cycle == reset_end) begin
        rst_n <= 1'b1;
        since_reset = 0;
        drive_first_access();
      end else begin
        drive_reset_noise();
      end
    end else begin
      in_reset_r <= 1'b0;
      since_reset++;
      check_outputs();
      if (since_reset == 2 && o_alloc_ready != '1)
        fail("a class is not offered a line in the second cycle after reset");
      apply_handshakes();
      if (since_reset == 1) begin
        drive_probe_read();
      end else begin
        drive_inputs();
      end
      if (resets_done < NUM_RESETS && cycle == reset_at[resets_done]) begin
        rst_n <= 1'b0;
        reset_end = cycle + reset_len[resets_done];
        resets_done++;
        reset_model();
      end else if (cycle >= test_cycles) begin
        finish_test();
      end
    end
  end

  function automatic void check_outputs();
    // Offers
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
      if (!o_alloc_ready[class_idx]) continue;
      if (owner[o_alloc_line[class_idx]] >= 0) begin
        fail($sformatf(
             "class %0d offered line %0d that is in use", class_idx, o_alloc_line[class_idx]));
      end
      if (!offer_in_pool(class_idx, 32'(o_alloc_line[class_idx]))) begin
        fail($sformatf(
             "class %0d offered line %0d outside its pools", class_idx, o_alloc_line[class_idx]));
      end
      for (int other = class_idx + 1; other < NUM_CLASSES; other++) begin
        if (o_alloc_ready[other] && o_alloc_line[other] == o_alloc_line[class_idx]) begin
          fail($sformatf("classes %0d and %0d offered the same line", class_idx, other));
        end
      end
    end
    if (32'(o_free_count) != NUM_LINES - held_total()) begin
      fail($sformatf("free count %0d, model %0d", o_free_count, NUM_LINES - held_total()));
    end

    // Reserves: fill and writeback lines never reach into the reserves, and a
    // class below its reserve is offered a line.
    if (held[LCLASS_FILL] + held[LCLASS_WB] > NUM_LINES - RESERVES)
      fail("fill and writeback took reserved lines");
    check_steady(int'(LCLASS_SNOOP), held[LCLASS_SNOOP] < LB_SNOOP_RESERVE,
                 "snoop class below its reserve");
    check_steady(int'(LCLASS_RECALL), held[LCLASS_RECALL] < LB_RECALL_RESERVE,
                 "recall class below its reserve");
    check_steady(int'(LCLASS_FILL), NUM_LINES - held_total() >= RESERVES + 4,
                 "fill class with shared lines free");
    check_steady(int'(LCLASS_WB), NUM_LINES - held_total() >= RESERVES + 4,
                 "writeback class with shared lines free");

    // Read data the cycle after each accepted read
    for (int port = 0; port < LB_PORTS; port++) begin
      if (o_rdata_valid[port] != read_due[port])
        fail($sformatf("read data valid wrong on port %0d", port));
      if (read_due[port] && (o_rdata[port].data != read_data[port]
                             || o_rdata[port].poison != read_poison[port])) begin
        fail($sformatf("read data mismatch on port %0d", port));
      end
    end

    // Banks: one write and one read per bank a cycle, and ports alternate
    check_banks(i_wr_valid, o_wr_ready, {i_wr[1].beat, i_wr[0].beat}, wr_lost, "write");
    check_banks(i_rd_valid, o_rd_ready, {i_rd[1].beat, i_rd[0].beat}, rd_lost, "read");
  endfunction

  // Fill and writeback use the shared lines, and each reserve serves one class
  function automatic bit offer_in_pool(int class_idx, int unsigned line);
    bit in_snoop;
    bit in_recall;
    in_snoop  = line < LB_SNOOP_RESERVE;
    in_recall = line >= LB_SNOOP_RESERVE && line < RESERVES;
    case (class_idx)
      int'(LCLASS_SNOOP): return !in_recall;
      int'(LCLASS_RECALL): return !in_snoop;
      default: return !in_snoop && !in_recall;
    endcase
  endfunction

  function automatic void check_steady(int class_idx, bit entitled, string what);
    if (entitled) steady_ready[class_idx]++;
    else steady_ready[class_idx] = 0;
    if (steady_ready[class_idx] > STEADY && !o_alloc_ready[class_idx])
      fail($sformatf("%s is not offered a line", what));
    if (o_alloc_ready[class_idx] && i_alloc[class_idx]) steady_ready[class_idx] = 0;
  endfunction

  function automatic void check_banks(logic [1:0] valid, logic [1:0] ready, logic [1:0] beat,
                                      ref int unsigned lost[LB_PORTS], input string what);
    if (valid == 2'b11 && beat[0] == beat[1]) begin
      count_conflicts++;
      if (ready != 2'b01 && ready != 2'b10)
        fail($sformatf("%s conflict did not grant exactly one port", what));
      for (int port = 0; port < LB_PORTS; port++) begin
        if (!ready[port]) begin
          lost[port]++;
          if (lost[port] > 1)
            fail($sformatf("%s port %0d lost two bank conflicts in a row", what, port));
        end else begin
          lost[port] = 0;
        end
      end
    end else begin
      for (int port = 0; port < LB_PORTS; port++) begin
        if (valid[port] && !ready[port])
          fail($sformatf("%s port %0d refused without a conflict", what, port));
        if (valid[port]) lost[port] = 0;
      end
    end
  endfunction

  function automatic void apply_handshakes();
    // Reads see the buffer before this cycle's writes
    for (int port = 0; port < LB_PORTS; port++) begin
      read_due[port] = i_rd_valid[port] && o_rd_ready[port];
      if (read_due[port]) begin
        read_data[port]   = line_data[i_rd[port].line][i_rd[port].beat];
        read_poison[port] = line_poison[i_rd[port].line][i_rd[port].beat];
        count_reads++;
      end
    end
    for (int port = 0; port < LB_PORTS; port++) begin
      if (i_wr_valid[port] && o_wr_ready[port]) begin
        line_data[i_wr[port].line][i_wr[port].beat] = i_wr[port].data;
        line_poison[i_wr[port].line][i_wr[port].beat] = i_wr[port].poison;
        written[i_wr[port].line][i_wr[port].beat] = 1'b1;
      end
    end
    for (int port = 0; port < LB_FREE_PORTS; port++) begin
      if (i_free_valid[port]) begin
        held[owner[i_free_line[port]]]--;
        owner[i_free_line[port]] = -1;
      end
    end
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
      if (i_alloc[class_idx]) begin
        if (class_idx == int'(LCLASS_SNOOP) && 32'(o_alloc_line[class_idx]) >= RESERVES)
          count_shared_snoop++;
        owner[o_alloc_line[class_idx]] = class_idx;
        held[class_idx]++;
        count_allocs[class_idx]++;
      end
    end
  endfunction

  function automatic void drive_inputs();
    // Windows with different pressure on each class
    if (cycle % 500 == 0) begin
      for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
        limit[class_idx] = $urandom_range(NUM_LINES, 0);
        alloc_percent[class_idx] = $urandom_range(100, 0);
      end
      free_percent = $urandom_range(60, 5);
    end

    // Frees: distinct held lines
    begin
      bit chosen[NUM_LINES];
      for (int port = 0; port < LB_FREE_PORTS; port++) begin
        int line;
        line = pick_owned(1'b0, 0);
        if (line >= 0 && !chosen[line] && chance(free_percent)) begin
          chosen[line] = 1'b1;
          i_free_valid[port] <= 1'b1;
          i_free_line[port]  <= line_id_t'(line);
        end else begin
          i_free_valid[port] <= 1'b0;
        end
      end
    end

    // Writes and reads hold until accepted
    for (int port = 0; port < LB_PORTS; port++) begin
      if (!i_wr_valid[port] || o_wr_ready[port]) begin
        int line;
        int beat;
        beat = $urandom_range(1, 0);
        line = pick_owned(1'b0, beat);
        if (line >= 0 && chance(70)) begin
          lb_wr_t wr;
          wr.line   = line_id_t'(line);
          wr.beat   = beat[0];
          wr.data   = random_beat();
          wr.poison = beat_poison_t'($urandom());
          i_wr_valid[port] <= 1'b1;
          i_wr[port] <= wr;
        end else begin
          i_wr_valid[port] <= 1'b0;
        end
      end
      if (!i_rd_valid[port] || o_rd_ready[port]) begin
        int line;
        int beat;
        beat = $urandom_range(1, 0);
        line = pick_owned(1'b1, beat);
        if (line >= 0 && chance(70)) begin
          i_rd_valid[port] <= 1'b1;
          i_rd[port].line  <= line_id_t'(line);
          i_rd[port].beat  <= beat[0];
        end else begin
          i_rd_valid[port] <= 1'b0;
        end
      end
    end
  endfunction

  // Allocation is decided on the settled offers of the cycle, because
  // i_alloc may only be raised where o_alloc_ready is already high.
  // While reset is low the requests are random and ignored, and in the
  // second cycle after it every class takes its first offer.
  always @(negedge clk) begin
    if (!rst_n) begin
      i_alloc = NUM_CLASSES'($urandom());
    end else if (since_reset == 1) begin
      i_alloc = o_alloc_ready;
    end else begin
      for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
        i_alloc[class_idx] = o_alloc_ready[class_idx] && held[class_idx] < limit[class_idx]
            && chance(alloc_percent[class_idx]);
      end
    end
  end

  function automatic void finish_test();
    $display("allocations fill %0d writeback %0d snoop %0d (%0d shared) recall %0d, %s",
             count_allocs[LCLASS_FILL], count_allocs[LCLASS_WB], count_allocs[LCLASS_SNOOP],
             count_shared_snoop, count_allocs[LCLASS_RECALL],
             $sformatf("reads %0d, bank conflicts %0d", count_reads, count_conflicts));
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
      if (count_allocs[class_idx] == 0) fail($sformatf("class %0d never allocated", class_idx));
    end
    if (count_conflicts == 0 || count_reads == 0 || count_shared_snoop == 0)
      fail("a case the test must reach was never exercised");
    if (resets_done != NUM_RESETS || count_first_access != NUM_RESETS + 1)
      fail($sformatf(
           "%0d resets in traffic and %0d first accesses, expected %0d and %0d",
           resets_done,
           count_first_access,
           NUM_RESETS,
           NUM_RESETS + 1
           ));
    $display("resets in traffic %0d, first accesses after reset %0d", resets_done,
             count_first_access);
    if (failures != 0) $fatal(1, "line buffer test FAILED with %0d failures", failures);
    $display("line buffer test PASSED");
    $finish;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", test_cycles)) test_cycles = 20000;
    void'($urandom(seed));
    $display("line buffer test: seed %0d, %0d cycles", seed, test_cycles);
    cycle = 0;
    reset_model();
    plan_resets();
    resets_done = 0;
    reset_end = 6;
    in_reset_r = 1'b0;
    count_first_access = 0;
    for (int class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin
      limit[class_idx] = NUM_LINES;
      alloc_percent[class_idx] = 50;
    end
    free_percent = 20;
    i_alloc = '0;
    i_free_valid = '0;
    i_free_line = '0;
    i_wr_valid = '0;
    i_wr = '0;
    i_rd_valid = '0;
    i_rd = '0;
  end

endmodule
