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
    // Only the timeout flag of an entry is read here.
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
    output fence_stamp_t         o_perf
);

  // STAMPS
  logic         [        N-1:0] stamp_valid_r;
  logic         [        N-1:0] stamp_valid_nxt;
  fence_stamp_t                 stamp_r         [N];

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

  always_comb begin
    taken = '0;
    for (int unsigned slice = 0; slice < D; slice++) begin
      if (i_cmd_valid[slice] && i_cmd[slice].cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED}) begin
        taken[i_cmd[slice].entry] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      performed[index] = stamp_valid_r[index] && !taken[index] && (i_free[index] ||
          i_entry[index].timed_out || (i_res_hit[index] && i_res_code[index] == DRES_WB_TAKEN));
    end
  end

  always_comb begin
    stamp_valid_nxt = stamp_valid_r & ~performed & ~taken;
    pend_nxt = pend_r | performed;
    if (drain_valid) begin
      pend_nxt[drain_idx] = 1'b0;
    end
    for (int unsigned index = 0; index < N; index++) begin
      if (i_alloc[index]) begin
        stamp_valid_nxt[index] = i_alloc_wb;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < N; index++) begin
      if (i_alloc[index]) begin
        stamp_r[index] <= i_alloc_stamp;
      end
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
      take_stamp_r[slice] <= stamp_r[i_cmd[slice].entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_valid_r <= '0;
      pend_r        <= '0;
      perf_valid_r  <= 1'b0;
      take_valid_r  <= '0;
    end else begin
      stamp_valid_r <= stamp_valid_nxt;
      pend_r        <= pend_nxt;
      perf_valid_r  <= drain_valid;
      for (int unsigned slice = 0; slice < D; slice++) begin
        take_valid_r[slice] <= i_cmd_valid[slice] &&
            i_cmd[slice].cmd inside {TCMD_WB_TAKEN, TCMD_WB_SUPERSEDED} &&
            stamp_valid_r[i_cmd[slice].entry];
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
    (i_alloc & stamp_valid_r & ~performed & ~taken) == '0);

endmodule
