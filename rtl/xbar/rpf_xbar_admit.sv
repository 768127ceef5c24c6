// Admission of the ports' queue heads to the tracker, the atomic unit and the fence engine
module rpf_xbar_admit
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // queue heads
    input  logic         [NUM_SLICES-1:0] i_head_valid,
    input  req_entry_t   [NUM_SLICES-1:0] i_head,
    output logic         [NUM_SLICES-1:0] o_head_pop,
    // tracker
    output logic                          o_trk_adm_valid,
    input  logic                          i_trk_adm_ready_read,
    input  logic                          i_trk_adm_ready_wb,
    output trk_adm_t                      o_trk_adm,
    output fence_stamp_t                  o_trk_adm_stamp,
    // atomic unit and fence engine
    output logic                          o_atm_adm_valid,
    input  logic                          i_atm_adm_ready,
    output xbar_adm_t                     o_atm_adm,
    output logic                          o_fence_adm_valid,
    input  logic                          i_fence_adm_ready,
    output xbar_adm_t                     o_fence_adm
);

  // ROUND ROBIN
  // Round robin over the ports whose head may go. Each destination first picks its own
  // candidate port from the heads alone, so the payload muxes never wait on a ready. The readies
  // only choose among the four candidates, the one that comes first after the last port served.
  localparam int unsigned NUM_DESTS = 4;

  logic       [NUM_SLICES-1:0] adm_above_r;  // ports after the last one admitted
  logic       [NUM_SLICES-1:0] adm_above_nxt;
  logic       [ NUM_DESTS-1:0] cand_high;
  logic       [ NUM_DESTS-1:0] cand_valid;
  logic       [ NUM_DESTS-1:0] dest_ready;
  logic       [ NUM_DESTS-1:0] dest_go;
  logic       [ NUM_DESTS-1:0] dest_first;
  adm_dest_e                   adm_dest;
  logic       [   SLICE_W-1:0] adm_idx;
  logic                        adm_any;

  logic       [NUM_SLICES-1:0] dest_req                                          [NUM_DESTS];
  logic       [   SLICE_W-1:0] cand_high_idx                                     [NUM_DESTS];
  logic       [   SLICE_W-1:0] cand_any_idx                                      [NUM_DESTS];
  logic       [   SLICE_W-1:0] cand_idx                                          [NUM_DESTS];

  // The winner already names the destination.
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t                  trk_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dest_ready = {
    i_fence_adm_ready, i_atm_adm_ready, i_trk_adm_ready_wb, i_trk_adm_ready_read
  };

  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_dest
    always_comb begin
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        dest_req[dest][port] = i_head_valid[port] && i_head[port].dest == adm_dest_e'(dest);
      end
    end

    rpf_pick_first #(
        .N(NUM_SLICES)
    ) u_pick_high (
        .i_vec  (dest_req[dest] & adm_above_r),
        .o_idx  (cand_high_idx[dest]),
        .o_valid(cand_high[dest])
    );

    rpf_pick_first #(
        .N(NUM_SLICES)
    ) u_pick_any (
        .i_vec  (dest_req[dest]),
        .o_idx  (cand_any_idx[dest]),
        .o_valid(cand_valid[dest])
    );

    assign cand_idx[dest] = cand_high[dest] ? cand_high_idx[dest] : cand_any_idx[dest];
  end

  // A candidate after the last port served goes ahead of every wrapped one, and the lowest
  // port goes first within either group. Two destinations never name the same port.
  always_comb begin
    dest_go = dest_ready & (|(dest_ready & cand_high) ? cand_high : cand_valid);
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      dest_first[dest] = dest_go[dest];
      for (int unsigned other = 0; other < NUM_DESTS; other++) begin
        if (dest_go[other] && cand_idx[other] < cand_idx[dest]) begin
          dest_first[dest] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    adm_dest = DEST_READ;
    for (int unsigned dest = 0; dest < NUM_DESTS; dest++) begin
      if (dest_first[dest]) begin
        adm_dest = adm_dest_e'(dest);
      end
    end
  end

  assign adm_any = |dest_go;
  assign adm_idx = cand_idx[adm_dest];

  always_comb begin
    o_head_pop = '0;
    o_head_pop[adm_idx] = adm_any;
    adm_above_nxt = adm_above_r;
    if (adm_any) begin
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        adm_above_nxt[port] = SLICE_W'(port) > adm_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_above_r <= '0;
    end else begin
      adm_above_r <= adm_above_nxt;
    end
  end

  // Only the tracker's payload follows a ready, through one two-way mux.
  assign trk_head = dest_first[DEST_WB] ? i_head[cand_idx[DEST_WB]] : i_head[cand_idx[DEST_READ]];

  assign o_trk_adm_valid = dest_first[DEST_READ] || dest_first[DEST_WB];
  assign o_trk_adm.port = trk_head.req.port;
  assign o_trk_adm.op = trk_head.req.op;
  assign o_trk_adm.txn = trk_head.req.txn;
  assign o_trk_adm.granule = granule_of(trk_head.req.addr);
  assign o_trk_adm.wb_line = trk_head.wb_line;
  assign o_trk_adm.rsp_seen = trk_head.rsp_seen;
  assign o_trk_adm_stamp = trk_head.req.stamp;

  assign o_atm_adm_valid = dest_first[DEST_ATOMIC];
  assign o_atm_adm = i_head[cand_idx[DEST_ATOMIC]].req;
  assign o_fence_adm_valid = dest_first[DEST_FENCE];
  assign o_fence_adm = i_head[cand_idx[DEST_FENCE]].req;

  // ASSERTIONS
  adm_class_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_adm_valid |->
      (o_trk_adm.op inside {SREQ_WRITEBACK, SREQ_EVICT} ?
       i_trk_adm_ready_wb : i_trk_adm_ready_read));

  adm_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_trk_adm_valid, o_atm_adm_valid, o_fence_adm_valid}
  ));

  atm_adm_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_atm_adm_valid |-> i_atm_adm_ready);

  fence_adm_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_adm_valid |-> i_fence_adm_ready);

  adm_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      dest_first
  ) && adm_any == |dest_first);

  adm_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_head_pop));

endmodule
