// Directed testbench of the tracker's fence stamps handed from a writeback's check to a recall claim
module tb_trk_fence;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned PERF_LIMIT = 4 * N;  // cycles allowed for a queued performed report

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
    free[c] = 1'b1;
    entry[c] = '0;
    step();
    repeat (PERF_LIMIT) step();
    expect_only($sformatf("stamp performed at the free of a claim picked up after %0d cycles", gap),
                start, -1, s, free_cycle + PERF_LIMIT);
  endtask

  // A claim in the tracker, taken by a snoop after the check handed it the stamp
  task automatic case_entry_take(int slice, trk_id_t e, trk_id_t c, line_id_t l, fence_stamp_t s);
    int unsigned start;
    start = cycle;
    alloc_rcl[c] = 1'b1;
    alloc_rcl_line = l;
    step();
    entry[c] = entry_of(KIND_CLAIMED_WB, l, PH_SEND);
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

    $display("tb_trk_fence: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_trk_fence failed");
    end
    $finish;
  end

endmodule
