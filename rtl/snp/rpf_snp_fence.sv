// Fence stamps of writebacks whose data a snoop took, carried beside the TXDAT answer
module rpf_snp_fence
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // directory results and their stamps one cycle later
    input  logic         [  NUM_DIR_SLICES-1:0] i_dir_res_valid,
    input  snp_id_t      [  NUM_DIR_SLICES-1:0] i_dir_res_tag,
    input  logic         [  NUM_DIR_SLICES-1:0] i_fence_take_valid,
    input  fence_stamp_t [  NUM_DIR_SLICES-1:0] i_fence_take_stamp,
    // trackers
    input  logic         [NUM_SNP_TRACKERS-1:0] i_free,
    input  logic         [NUM_SNP_TRACKERS-1:0] i_timed_out,
    // TXDAT answer
    input  logic                                i_txdat_load,
    input  snp_id_t                             i_txdat_idx,
    input  logic                                i_txdat_valid,
    // stamps out
    output logic                                o_fence_perf_valid,
    output fence_stamp_t                        o_fence_perf,
    output logic                                o_txdat_stamp_valid,
    output fence_stamp_t                        o_txdat_stamp
);

  localparam int unsigned T = NUM_SNP_TRACKERS;
  localparam int unsigned D = NUM_DIR_SLICES;

  // FENCE STAMPS
  // The tracker hands over a writeback's stamp one cycle after the directory result that took
  // its data. The stamp moves into the TXDAT register with the answer, taken straight from the
  // hand-over when both meet, and goes to the fabric port beside the flit, which reports the
  // write performed once the flit is on the link. A snoop that already timed out sends no data
  // for it, so its stamp is reported on its own.
  snp_id_t      [D-1:0] take_id_r;
  logic         [D-1:0] take_res_r;
  logic         [T-1:0] take_now;
  fence_stamp_t         take_stamp_now      [T];
  logic         [T-1:0] stamp_valid_r;
  logic         [T-1:0] stamp_valid_nxt;
  fence_stamp_t         stamp_r             [T];
  logic                 txdat_stamp_valid_r;
  fence_stamp_t         txdat_stamp_r;
  logic         [D-1:0] orphan_new;
  logic         [D-1:0] orphan_valid_r;
  logic         [D-1:0] orphan_valid_nxt;
  fence_stamp_t         orphan_stamp_r      [D];
  logic         [D-1:0] orphan_pick;
  logic                 fence_perf_valid_r;
  fence_stamp_t         fence_perf_r;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      take_now[t] = 1'b0;
      take_stamp_now[t] = i_fence_take_stamp[0];
      for (int unsigned d = 0; d < D; d++) begin
        if (i_fence_take_valid[d] && take_id_r[d] == SNP_ID_W'(t)) begin
          take_now[t] = 1'b1;
          take_stamp_now[t] = i_fence_take_stamp[d];
        end
      end
    end
  end

  always_comb begin
    stamp_valid_nxt = stamp_valid_r | (take_now & ~i_timed_out);
    if (i_txdat_load) begin
      stamp_valid_nxt[i_txdat_idx] = 1'b0;
    end
  end

  // Stamps of timed-out snoops wait per directory slice, because several can arrive in one cycle
  // and the fence engine takes one a cycle.
  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      orphan_new[d] = i_fence_take_valid[d] && i_timed_out[take_id_r[d]];
    end
    orphan_valid_nxt = (orphan_valid_r & ~orphan_pick) | orphan_new;
  end

  assign orphan_pick = orphan_valid_r & (~orphan_valid_r + 1'b1);

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      take_id_r[d] <= i_dir_res_tag[d];
    end
    for (int unsigned t = 0; t < T; t++) begin
      if (take_now[t]) begin
        stamp_r[t] <= take_stamp_now[t];
      end
    end
    if (i_txdat_load) begin
      txdat_stamp_r <= take_now[i_txdat_idx] ? take_stamp_now[i_txdat_idx] : stamp_r[i_txdat_idx];
    end
    for (int unsigned d = 0; d < D; d++) begin
      if (orphan_new[d]) begin
        orphan_stamp_r[d] <= i_fence_take_stamp[d];
      end
      if (orphan_pick[d]) begin
        fence_perf_r <= orphan_stamp_r[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_res_r <= '0;
      stamp_valid_r <= '0;
      txdat_stamp_valid_r <= 1'b0;
      fence_perf_valid_r <= 1'b0;
      orphan_valid_r <= '0;
    end else begin
      take_res_r <= i_dir_res_valid;
      stamp_valid_r <= stamp_valid_nxt;
      if (i_txdat_load) begin
        txdat_stamp_valid_r <= stamp_valid_r[i_txdat_idx] || take_now[i_txdat_idx];
      end
      fence_perf_valid_r <= |orphan_valid_r;
      orphan_valid_r <= orphan_valid_nxt;
    end
  end

  assign o_fence_perf_valid = fence_perf_valid_r;
  assign o_fence_perf = fence_perf_r;
  assign o_txdat_stamp_valid = i_txdat_valid && txdat_stamp_valid_r;
  assign o_txdat_stamp = txdat_stamp_r;

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_take_assert
    a_fence_take_follows_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_take_valid[d] |-> take_res_r[d] && !stamp_valid_r[take_id_r[d]] &&
          !i_free[take_id_r[d]]);
  end

  a_fence_stamp_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stamp_valid_r & i_free) == '0);

  a_fence_orphan_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (orphan_new & orphan_valid_r & ~orphan_pick) == '0);

endmodule
