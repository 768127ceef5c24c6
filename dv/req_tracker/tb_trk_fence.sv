// Directed testbench of the tracker's fence stamps handed from a writeback's check to a recall claim
module tb_trk_fence;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned PERF_LIMIT = 4 * N;  // cycles allowed for a queued performed report
  localparam trk_phase_e REUSE_PHASE[2] = '{PH_WCOMP, PH_DONE};  // claims that gave their line back
  localparam trk_phase_e HELD_PHASE[3] = '{PH_HOME, PH_SEND, PH_WDATA_Q};  // claims holding it

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic         [N-1:0] alloc;
  logic                 alloc_wb;
  fence_stamp_t         alloc_stamp;
  trk_entry_t           entry        [N];
  logic         [N-1:0] free;
  logic         [N-1:0] res_hit;
  dir_res_e             res_code     [N];
  logic         [D-1:0] cmd_valid;
  trk_cmd_t     [D-1:0] cmd;
  logic         [D-1:0] take_valid;
  fence_stamp_t [D-1:0] take_stamp;
  logic                 perf_valid;
  fence_stamp_t         perf;
  logic         [N-1:0] alloc_rcl;
  line_id_t             alloc_rcl_line;
  logic         [D-1:0] snp_res_valid;
  dir_res_t     [D-1:0] dir_res;

  rpf_trk_fence #(
      .N(N),
      .D(D)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_alloc         (alloc),
      .i_alloc_wb      (alloc_wb),
      .i_alloc_stamp   (alloc_stamp),
      .i_entry         (entry),
      .i_free          (free),
      .i_res_hit       (res_hit),
      .i_res_code      (res_code),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_take_valid    (take_valid),
      .o_take_stamp    (take_stamp),
      .o_perf_valid    (perf_valid),
      .o_perf          (perf),
      .i_alloc_rcl     (alloc_rcl),
      .i_alloc_rcl_line(alloc_rcl_line),
      .i_snp_res_valid (snp_res_valid),
      .i_dir_res       (dir_res)
  );

  // RESULTS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle;

  task automatic fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endtask

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Every stamp the outputs report, with the cycle it was seen
  typedef struct {
    int unsigned  cycle;
    int           slice;  // -1 for a performed report
    fence_stamp_t stamp;
  } event_t;

  event_t seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < D; slice++) begin
        if (take_valid[slice]) seen.push_back('{cycle: cycle, slice: slice, stamp: take_stamp[slice]});
      end
      if (perf_valid) seen.push_back('{cycle: cycle, slice: -1, stamp: perf});
    end
  end

  // DRIVE HELPERS
  // Inputs change after the rising edge and hold for the whole next cycle.
  task automatic idle();
    alloc = '0;
    alloc_wb = 1'b0;
    alloc_stamp = '0;
    free = '0;
    res_hit = '0;
    cmd_valid = '0;
    cmd = '0;
    alloc_rcl = '0;
    alloc_rcl_line = '0;
    snp_res_valid = '0;
    dir_res = '0;
    for (int index = 0; index < N; index++) res_code[index] = DRES_DONE;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle();
  endtask

  function automatic trk_entry_t entry_of(trk_kind_e kind, line_id_t line, trk_phase_e phase);
    trk_entry_t value;
    value = '0;
    value.busy = 1'b1;
    value.kind = kind;
    value.line = line;
    value.phase = phase;
    return value;
  endfunction

  // Slice writeback e admitted with stamp s, then checked
  task automatic admit_writeback(trk_id_t e, fence_stamp_t s, line_id_t own_line);
    alloc[e] = 1'b1;
    alloc_wb = 1'b1;
    alloc_stamp = s;
    step();
    entry[e] = entry_of(KIND_WRITEBACK, own_line, PH_CHECK);
  endtask

  // The check finds the data in the claim on line l (DRES_WB_TAKEN with TCMD_WB_INHERITED). The
  // entry is freed in the next cycle, as the tracker does after DRES_WB_TAKEN.
  task automatic check_inherits(trk_id_t e, int slice, line_id_t l, int claim_entry);
    res_hit[e] = 1'b1;
    res_code[e] = DRES_WB_TAKEN;
    cmd_valid[slice] = 1'b1;
    cmd[slice] = '{cmd: TCMD_WB_INHERITED, entry: e};
    dir_res[slice] = '{opc: DOP_CHECK, tag: 8'(e), res: DRES_WB_TAKEN, state: GS_I,
                       fwd_op: SSNP_SHARED, line: l, ue: 1'b0};
    if (claim_entry >= 0) begin
      alloc_rcl[claim_entry] = 1'b1;
      alloc_rcl_line = l;
    end
    step();
    free[e] = 1'b1;
    entry[e] = '0;
  endtask

  // Claimed writeback c allocated on line l, in the given phase from the next cycle
  task automatic allocate_claim(trk_id_t c, line_id_t l, trk_phase_e phase);
    alloc_rcl[c] = 1'b1;
    alloc_rcl_line = l;
    step();
    entry[c] = entry_of(KIND_CLAIMED_WB, l, phase);
  endtask

  // Entry c frees, and a stamp it performs has time to be reported
  task automatic free_and_drain(trk_id_t c);
    free[c] = 1'b1;
    entry[c] = '0;
    step();
    repeat (PERF_LIMIT) step();
  endtask

  task automatic snoop_takes(int slice, line_id_t l);
    snp_res_valid[slice] = 1'b1;
    dir_res[slice] = '{opc: DOP_SNP_LOOKUP, tag: '0, res: DRES_TAKE_DATA, state: GS_I,
                       fwd_op: SSNP_SHARED, line: l, ue: 1'b0};
    step();
  endtask

  // Checks one expected stamp in the events seen since start, and no other
  task automatic expect_only(string name, int unsigned start, int slice, fence_stamp_t s,
                             int unsigned by_cycle);
    int found;
    found = 0;
    checks++;
    foreach (seen[index]) begin
      if (seen[index].cycle < start) continue;
      if ((seen[index].slice == slice) && (seen[index].stamp == s) && (seen[index].cycle <= by_cycle))
      begin
        found++;
      end else begin
        fail($sformatf("%s: unexpected %s of stamp %0d/%0d on %0d in cycle %0d", name,
                       (seen[index].slice < 0) ? "performed report" : "take",
                       seen[index].stamp.stream, seen[index].stamp.epoch, seen[index].slice,
                       seen[index].cycle));
      end
    end
    if (found != 1) begin
      fail($sformatf("%s: stamp %0d/%0d seen %0d times on %0d by cycle %0d, expected once", name,
                     s.stream, s.epoch, found, slice, by_cycle));
    end
  endtask

  task automatic expect_none(string name, int unsigned start);
    checks++;
    foreach (seen[index]) begin
      if (seen[index].cycle >= start) begin
        fail($sformatf("%s: unexpected stamp %0d/%0d on %0d in cycle %0d", name,
                       seen[index].stamp.stream, seen[index].stamp.epoch, seen[index].slice,
                       seen[index].cycle));
      end
    end
  endtask

  // CASES
  // A snoop takes the claim after the check parked the writeback's stamp under the claim's line.
  // The stamp goes to the snoop engine one cycle after the snoop's result, and is never reported
  // performed here.
  task automatic case_parked_take(int gap, int slice, trk_id_t e, line_id_t l, fence_stamp_t s);
    int unsigned start;
    int unsigned take_cycle;
    start = cycle;
    admit_writeback(e, s, l + line_id_t'(1));
    check_inherits(e, slice, l, -1);
    repeat (gap - 1) step();
    take_cycle = cycle;
    snoop_takes(slice, l);
    repeat (PERF_LIMIT) step();
    expect_only($sformatf("parked stamp taken %0d cycles after the check", gap), start, slice, s,
                take_cycle + 2);
  endtask

  // The claim reaches the tracker after the check, takes the parked stamp, and performs it at its
  // own free.
  task automatic case_pickup(int gap, int slice, trk_id_t e, trk_id_t c, line_id_t l, fence_stamp_t s);
    int unsigned start;
    int unsigned free_cycle;
    start = cycle;
    admit_writeback(e, s, l + line_id_t'(1));
    check_inherits(e, slice, l, (gap == 0) ? int'(c) : -1);
    if (gap > 0) begin
      repeat (gap - 1) step();
      alloc_rcl[c] = 1'b1;
      alloc_rcl_line = l;
      step();
    end
    entry[c] = entry_of(KIND_CLAIMED_WB, l, PH_SEND);
    repeat (20) step();
    expect_none($sformatf("stamp of a claim picked up %0d cycles after the check", gap), start);
    free_cycle = cycle;
    free_and_drain(c);
    expect_only($sformatf("stamp performed at the free of a claim picked up after %0d cycles", gap),
                start, -1, s, free_cycle + PERF_LIMIT);
  endtask

  // A claim in the tracker, taken by a snoop after the check handed it the stamp
  task automatic case_entry_take(int slice, trk_id_t e, trk_id_t c, line_id_t l, fence_stamp_t s);
    int unsigned start;
    start = cycle;
    allocate_claim(c, l, PH_SEND);
    admit_writeback(e, s, l + line_id_t'(1));
    check_inherits(e, slice, l, -1);
    cmd_valid[slice] = 1'b1;
    cmd[slice] = '{cmd: TCMD_WB_TAKEN, entry: c};
    snp_res_valid[slice] = 1'b1;
    dir_res[slice] = '{opc: DOP_SNP_LOOKUP, tag: '0, res: DRES_TAKE_DATA, state: GS_I,
                       fwd_op: SSNP_SHARED, line: l, ue: 1'b0};
    step();
    entry[c].wb_taken = 1'b1;
    repeat (4) step();
    free[c] = 1'b1;
    entry[c] = '0;
    step();
    repeat (PERF_LIMIT) step();
    expect_only("stamp of a claimed writeback taken by a snoop", start, slice, s, cycle);
  endtask

  // A snoop that takes data from a line without a parked stamp hands nothing over.
  task automatic case_take_without_stamp(int slice, line_id_t l);
    int unsigned start;
    start = cycle;
    snoop_takes(slice, l);
    repeat (4) step();
    expect_none("take of a line without a parked stamp", start);
  endtask

  // A check that finds the data gone performs the write itself.
  task automatic case_performed_at_check(int slice, trk_id_t e, fence_stamp_t s);
    int unsigned start;
    start = cycle;
    admit_writeback(e, s, line_id_t'(3));
    res_hit[e] = 1'b1;
    res_code[e] = DRES_WB_TAKEN;
    dir_res[slice] = '{opc: DOP_CHECK, tag: 8'(e), res: DRES_WB_TAKEN, state: GS_I,
                       fwd_op: SSNP_SHARED, line: '0, ue: 1'b0};
    step();
    free[e] = 1'b1;
    entry[e] = '0;
    step();
    repeat (PERF_LIMIT) step();
    expect_only("write performed at its check", start, -1, s, cycle);
  endtask

  // A claimed writeback that has sent its data gives its line back, and a new claim can reuse the
  // line while the old entry waits for its Comp. The stamp of a check that finds its data in the
  // new claim must be performed at the new claim's free, never at the old entry's. The new claim
  // is allocated with the check (gap 0) or gap cycles after the check or the old entry's free.
  task automatic case_reused_line(trk_phase_e old_phase, int gap, bit old_free_first, int slice,
                                  trk_id_t e, trk_id_t old_claim, trk_id_t new_claim, line_id_t l,
                                  fence_stamp_t s);
    int unsigned start;
    int unsigned free_cycle;
    string order;
    string name;
    if (gap == 0) order = "with the check";
    else if (old_free_first) order = "after the old claim's free";
    else order = "before the old claim's free";
    name = $sformatf("line %0d reused after %s, new claim %s (gap %0d)", l, old_phase.name(), order,
                     gap);
    start = cycle;

    // old claim, allocated without a stamp
    allocate_claim(old_claim, l, old_phase);
    step();

    // check of the slice writeback whose data the new claim carries
    admit_writeback(e, s, l + line_id_t'(1));
    check_inherits(e, slice, l, (gap == 0) ? int'(new_claim) : -1);
    if (gap == 0) entry[new_claim] = entry_of(KIND_CLAIMED_WB, l, PH_SEND);
    repeat (3) step();

    if (old_free_first) begin
      free_and_drain(old_claim);
      expect_none($sformatf("%s: old claim's free", name), start);
      start = cycle;
    end
    if (gap > 0) begin
      repeat (gap - 1) step();
      allocate_claim(new_claim, l, PH_SEND);
      repeat (4) step();
    end
    if (!old_free_first) begin
      free_and_drain(old_claim);
      expect_none($sformatf("%s: old claim's free", name), start);
      start = cycle;
    end

    // new claim sends its data and completes
    entry[new_claim].phase = PH_WCOMP;
    repeat (4) step();
    expect_none($sformatf("%s: before the new claim's free", name), start);
    free_cycle = cycle;
    free_and_drain(new_claim);
    expect_only($sformatf("%s: new claim's free", name), free_cycle, -1, s,
                free_cycle + PERF_LIMIT);
  endtask

  // A claimed writeback that has not sent its data still holds its line and takes the stamp at
  // the check. The stamp is performed at its free, and a later claim on the same line finds
  // nothing parked.
  task automatic case_line_held(trk_phase_e phase, int slice, trk_id_t e, trk_id_t c,
                                trk_id_t later_claim, line_id_t l, fence_stamp_t s);
    int unsigned start;
    int unsigned free_cycle;
    string name;
    name = $sformatf("claim on line %0d in phase %s", l, phase.name());
    start = cycle;

    allocate_claim(c, l, phase);
    step();
    admit_writeback(e, s, l + line_id_t'(1));
    check_inherits(e, slice, l, -1);
    repeat (3) step();
    entry[c].phase = PH_WCOMP;
    repeat (4) step();
    expect_none($sformatf("%s: before its free", name), start);

    free_cycle = cycle;
    free_and_drain(c);

    allocate_claim(later_claim, l, PH_SEND);
    repeat (4) step();
    free_and_drain(later_claim);
    expect_only($sformatf("%s: its free", name), free_cycle, -1, s, free_cycle + PERF_LIMIT);
  endtask

  initial begin
    int unsigned count;
    rst_n = 1'b0;
    for (int index = 0; index < N; index++) entry[index] = '0;
    idle();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    step();

    count = 0;
    for (int gap = 1; gap <= 8; gap++) begin
      for (int slice = 0; slice < D; slice += D - 1) begin
        fence_stamp_t s;
        s = '{stream: STREAM_W'(count), epoch: FENCE_EPOCH_W'(gap)};
        case_parked_take(gap, slice, trk_id_t'((5 * count) % N), line_id_t'(8 + 2 * count), s);
        count++;
      end
    end
    for (int gap = 0; gap <= 3; gap++) begin
      fence_stamp_t s;
      s = '{stream: STREAM_W'(gap + 4), epoch: FENCE_EPOCH_W'(gap + 1)};
      case_pickup(gap, gap % D, trk_id_t'(2 * gap), trk_id_t'(2 * gap + 1), line_id_t'(40 + 2 * gap), s);
    end
    case_entry_take(1, trk_id_t'(10), trk_id_t'(11), line_id_t'(60), '{stream: STREAM_W'(9), epoch: FENCE_EPOCH_W'(2)});
    case_take_without_stamp(0, line_id_t'(8));
    case_take_without_stamp(D - 1, line_id_t'(70));
    case_performed_at_check(2, trk_id_t'(12), '{stream: STREAM_W'(11), epoch: FENCE_EPOCH_W'(5)});

    // reused line, with gap 2 after the free taking the old entry itself
    count = 0;
    for (int phase_index = 0; phase_index < 2; phase_index++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        for (int order = 0; order < 2; order++) begin
          fence_stamp_t s;
          if ((gap == 0) && (order == 1)) continue;
          s = '{stream: STREAM_W'(count), epoch: FENCE_EPOCH_W'(gap + 1)};
          case_reused_line(REUSE_PHASE[phase_index], gap, order == 1, count % D,
                           trk_id_t'(count % N), trk_id_t'((count + 1) % N),
                           ((gap == 2) && (order == 1)) ? trk_id_t'((count + 1) % N) :
                               trk_id_t'((count + 2) % N),
                           line_id_t'(72 + 2 * count), s);
          count++;
        end
      end
    end
    // line still held by the claim
    for (int phase_index = 0; phase_index < 3; phase_index++) begin
      case_line_held(HELD_PHASE[phase_index], phase_index % D, trk_id_t'(3), trk_id_t'(4),
                     trk_id_t'(5), line_id_t'(48 + 2 * phase_index),
                     '{stream: STREAM_W'(phase_index + 1), epoch: FENCE_EPOCH_W'(3)});
    end

    $display("tb_trk_fence: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_trk_fence failed");
    end
    $finish;
  end

endmodule
