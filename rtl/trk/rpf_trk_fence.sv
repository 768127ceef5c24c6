// Fence stamps of the tracker's slice writebacks and their performed reports
module rpf_trk_fence
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned D = NUM_DIR_SLICES
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // allocation from the crossbar
    input  logic         [N-1:0] i_alloc,
    input  logic                 i_alloc_wb,
    input  fence_stamp_t         i_alloc_stamp,
    // entry events
    // Only the busy, kind, line and timeout fields of an entry are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_entry_t           i_entry      [N],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [N-1:0] i_free,
    input  logic         [N-1:0] i_res_hit,
    input  dir_res_e             i_res_code   [N],
    input  logic         [D-1:0] i_cmd_valid,
    input  trk_cmd_t     [D-1:0] i_cmd,
    // stamps handed to the snoop engine with the data a snoop took
    output logic         [D-1:0] o_take_valid,
    output fence_stamp_t [D-1:0] o_take_stamp,
    // performed writes
    output logic                 o_perf_valid,
    output fence_stamp_t         o_perf,
    // claimed writebacks of the recall engine and the snoop results that take claims
    input  logic         [N-1:0] i_alloc_rcl,
    input  line_id_t             i_alloc_rcl_line,
    input  logic         [D-1:0] i_snp_res_valid,
    // Only the op, result and line of a snoop result are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dir_res_t     [D-1:0] i_dir_res
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned L = NUM_LINES;

  // STAMPS
  logic         [        N-1:0] stamp_valid_r;
  logic         [        N-1:0] stamp_valid_nxt;
  fence_stamp_t                 stamp_r         [N];
  fence_stamp_t                 stamp_nxt       [N];

  // PERFORMED EVENTS
  // A writeback is performed at its Comp, at a check that finds its data already gone, or at
  // its timeout. Several entries can meet one of these in a cycle, so each waits in a flag.
  logic         [        N-1:0] performed;
  logic         [        N-1:0] taken;
  logic         [        N-1:0] pend_r;
  logic         [        N-1:0] pend_nxt;
  fence_stamp_t                 pend_stamp_r    [N];
  logic         [        N-1:0] drain_grant;
  logic         [$clog2(N)-1:0] drain_idx;
  logic                         drain_valid;

  // INHERITED STAMPS
  // A writeback whose check finds its data in a recall claim hands its stamp to that claim. The
  // claim is known by its line until the tracker takes it as a claimed writeback, so the stamp
  // waits under the line and moves into that entry at its allocation. A claim already in an
  // entry, or allocated in the same cycle, gets the stamp at once. A snoop that takes a claim
  // carries the stamp waiting under its line to the snoop engine. A claim the tracker holds
  // already is named by the directory's tracker lookup, with the line of that entry.
  //
  // A claimed writeback gives its line back once its data has gone to the fabric port, and it
  // then waits for its Comp under a line number that a new claim can reuse. Only entries that
  // still hold their line match, or the stamp of the new claim would be performed at the old
  // writeback's Comp.
  logic         [        D-1:0] inherit;
  fence_stamp_t                 inherit_stamp   [D];
  line_id_t                     inherit_line    [D];
  logic         [        N-1:0] inherit_entry   [D];
  logic         [        N-1:0] claim_match     [D];  // claims under the result's line
  logic         [        D-1:0] inherit_to_entry;
  logic         [        L-1:0] parked_valid_r;
  logic         [        L-1:0] parked_valid_nxt;
  fence_stamp_t                 parked_stamp_r  [L];
  logic         [        L-1:0] park;
  logic         [        L-1:0] park_write;
  fence_stamp_t                 park_stamp      [L];
  logic         [        D-1:0] parked_take;
  logic                         pickup;
  logic         [        N-1:0] claimed_wb;
  logic         [        N-1:0] line_holder;  // writebacks, claimed or not, still holding a line
  logic         [        N-1:0] freed_r;  // entries freed last cycle
  logic         [        D-1:0] inherit_held;

  // A claimed writeback that completes in the cycle its stamp arrives still takes the stamp, and
  // the stamp is performed a cycle later from the registered free. The free follows the fabric
  // response, so keeping it out of the hand-over keeps RXRSP off the parked stamps.
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      claimed_wb[index] = i_entry[index].busy && (i_entry[index].kind == KIND_CLAIMED_WB);
      line_holder[index] = i_entry[index].busy &&
          (claimed_wb[index] ||
           (!i_entry[index].wb_taken && ((i_entry[index].kind == KIND_WRITEBACK) ||
                                         (i_entry[index].giveback && !i_entry[index].gb_evict)))) &&
          (i_entry[index].phase inside {PH_SEND, PH_TXQ, PH_HOME, PH_RETRY, PH_WDATA, PH_WDATA_Q});
    end
    for (int unsigned slice = 0; slice < D; slice++) begin
      inherit_line[slice] = i_dir_res[slice].line;
      inherit_held[slice] = 1'b0;
      for (int unsigned index = 0; index < N; index++) begin
        inherit_held[slice] |= line_holder[index] && !claimed_wb[index] &&
            (i_entry[index].line == inherit_line[slice]);
      end
      inherit[slice] = i_cmd_valid[slice] && (i_cmd[slice].cmd == TCMD_WB_INHERITED) &&
          stamp_valid_r[i_cmd[slice].entry];
      inherit_stamp[slice] = stamp_r[i_cmd[slice].entry];
      for (int unsigned index = 0; index < N; index++) begin
        claim_match[slice][index] =
            (line_holder[index] && claimed_wb[index] &&
             (i_entry[index].line == inherit_line[slice])) ||
            (i_alloc_rcl[index] && (i_alloc_rcl_line == inherit_line[slice]));
        inherit_entry[slice][index] = inherit[slice] && claim_match[slice][index];
      end
      inherit_to_entry[slice] = |claim_match[slice];
      parked_take[slice] = i_snp_res_valid[slice] && (i_dir_res[slice].opc == DOP_SNP_LOOKUP) &&
          (i_dir_res[slice].res == DRES_TAKE_DATA) && parked_valid_r[i_dir_res[slice].line];
    end
    pickup = (|i_alloc_rcl) && parked_valid_r[i_alloc_rcl_line];
  end

  // The stamp is written under its line even when a claim takes it, because the claim match
  // missed the clock in front of the write enable. A line with a claim in an entry has no
  // parked stamp, so nothing valid is overwritten.
  always_comb begin
    park = '0;
    park_write = '0;
    for (int unsigned l = 0; l < L; l++) begin
      park_stamp[l] = inherit_stamp[0];
      for (int unsigned slice = 0; slice < D; slice++) begin
        if (inherit[slice] && (inherit_line[slice] == LINE_ID_W'(l))) begin
          park_write[l] = 1'b1;
          park_stamp[l] = inherit_stamp[slice];
          park[l] = !inherit_to_entry[slice];
        end
      end
    end
    parked_valid_nxt = parked_valid_r | park;
    for (int unsigned slice = 0; slice < D; slice++) begin
      if (parked_take[slice]) begin
        parked_valid_nxt[i_dir_res[slice].line] = 1'b0;
      end
    end
    if (pickup) begin
      parked_valid_nxt[i_alloc_rcl_line] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < L; l++) begin
      if (park_write[l]) begin
        parked_stamp_r[l] <= park_stamp[l];
      end
    end
  end

  // ENTRY STAMPS
  always_comb begin
    taken = '0;
    for (int unsigned slice = 0; slice < D; slice++) begin
      if ((i_cmd_valid[slice] && i_cmd[slice].cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}) ||
          inherit[slice]) begin
        taken[i_cmd[slice].entry] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      performed[index] = stamp_valid_r[index] && !taken[index] &&
          (i_free[index] || freed_r[index] || i_entry[index].timed_out ||
           (i_res_hit[index] && i_res_code[index] == DRES_WB_TAKEN));
    end
  end

  always_comb begin
    stamp_valid_nxt = stamp_valid_r & ~performed & ~taken;
    pend_nxt = pend_r | performed;
    if (drain_valid) begin
      pend_nxt[drain_idx] = 1'b0;
    end
    for (int unsigned index = 0; index < N; index++) begin
      stamp_nxt[index] = stamp_r[index];
      if (i_alloc[index]) begin
        stamp_valid_nxt[index] = i_alloc_wb;
        stamp_nxt[index] = i_alloc_stamp;
      end
      if (i_alloc_rcl[index]) begin
        stamp_valid_nxt[index] = pickup;
        stamp_nxt[index] = parked_stamp_r[i_alloc_rcl_line];
      end
      for (int unsigned slice = 0; slice < D; slice++) begin
        if (inherit_entry[slice][index]) begin
          stamp_valid_nxt[index] = 1'b1;
          stamp_nxt[index] = inherit_stamp[slice];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < N; index++) begin
      stamp_r[index] <= stamp_nxt[index];
      if (performed[index]) begin
        pend_stamp_r[index] <= stamp_r[index];
      end
    end
  end

  rpf_rr_arb #(
      .N(N)
  ) u_drain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (pend_r),
      .i_advance    (drain_valid),
      .o_grant      (drain_grant),
      .o_grant_idx  (drain_idx),
      .o_grant_valid(drain_valid)
  );

  // OUTPUTS
  logic                 perf_valid_r;
  fence_stamp_t         perf_r;
  logic         [D-1:0] take_valid_r;
  fence_stamp_t [D-1:0] take_stamp_r;

  always_ff @(posedge i_clk) begin
    if (drain_valid) begin
      perf_r <= pend_stamp_r[drain_idx];
    end
    for (int unsigned slice = 0; slice < D; slice++) begin
      take_stamp_r[slice] <= parked_take[slice] ? parked_stamp_r[i_dir_res[slice].line] :
          stamp_r[i_cmd[slice].entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_valid_r <= '0;
      parked_valid_r <= '0;
      freed_r       <= '0;
      pend_r        <= '0;
      perf_valid_r  <= 1'b0;
      take_valid_r  <= '0;
    end else begin
      stamp_valid_r <= stamp_valid_nxt;
      parked_valid_r <= parked_valid_nxt;
      freed_r       <= i_free;
      pend_r        <= pend_nxt;
      perf_valid_r  <= drain_valid;
      for (int unsigned slice = 0; slice < D; slice++) begin
        take_valid_r[slice] <= parked_take[slice] || (i_cmd_valid[slice] &&
            i_cmd[slice].cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED} &&
            stamp_valid_r[i_cmd[slice].entry]);
      end
    end
  end

  assign o_perf_valid = perf_valid_r;
  assign o_perf = perf_r;
  assign o_take_valid = take_valid_r;
  assign o_take_stamp = take_stamp_r;

  // ASSERTIONS
  no_event_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (performed & pend_r) == '0);

  drain_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(drain_grant));

  alloc_of_free_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_alloc | i_alloc_rcl) & stamp_valid_r & ~performed & ~taken) == '0);

  // A stamp handed on lands in exactly one place, which held none.
  park_into_free_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (park & parked_valid_r) == '0);

  park_write_keeps_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (park_write & parked_valid_r & parked_valid_nxt) == '0);

  for (genvar slice = 0; slice < D; slice++) begin : g_inherit_assert
    inherit_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inherit_entry[slice]));

    inherit_into_free_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inherit_entry[slice] & stamp_valid_r) == '0);

    inherit_has_stamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid[slice] && i_cmd[slice].cmd == TCMD_WB_INHERITED |->
          stamp_valid_r[i_cmd[slice].entry]);

    // A stamp handed on goes to exactly one place: an entry, a line, or the check's own report.
    inherit_lands_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid[slice] && i_cmd[slice].cmd == TCMD_WB_INHERITED |->
          inherit[slice] != performed[i_cmd[slice].entry]);

    // The chain keeps a second slice writeback of the granule from its check, so the tracker
    // lookup can only have found a claimed writeback, never a line a slice writeback holds.
    park_only_claim_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inherit[slice] |-> !inherit_held[slice]);

    parked_take_not_picked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parked_take[slice] && pickup |-> i_dir_res[slice].line != i_alloc_rcl_line);

    take_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(parked_take[slice] && i_cmd_valid[slice] &&
        i_cmd[slice].cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}));
  end

  // A stamp handed to a claimed writeback in the cycle of its free must not stay in the entry.
  for (genvar index = 0; index < N; index++) begin : g_handover_assert
    handover_at_free_performed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free[index] && stamp_valid_nxt[index] |=> performed[index]);
  end

  pickup_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pickup |-> !park[i_alloc_rcl_line] && $onehot0(i_alloc_rcl));

endmodule
