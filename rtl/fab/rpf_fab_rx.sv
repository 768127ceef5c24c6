// Snoop and response channels from the home
module rpf_fab_rx
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_enable,
    // FABRIC RXSNP AND RXRSP
    input  logic       i_rxsnp_valid,
    input  fsnp_t      i_rxsnp,
    output logic       o_rxsnp_lcrd,
    input  logic       i_rxrsp_valid,
    input  frxrsp_t    i_rxrsp,
    output logic       o_rxrsp_lcrd,
    input  logic       i_snp_withhold,
    // SNOOP ENGINE
    output logic       o_snp_req_valid,
    input  logic       i_snp_req_ready,
    output snp_req_t   o_snp_req,
    // TRACKER AND RETRY BANK
    output logic       o_trk_rxrsp_valid,
    output trk_rxrsp_t o_trk_rxrsp,
    output logic       o_retry_valid,
    output pcrd_type_e o_retry_type,
    output trk_id_t    o_retry_entry,
    output logic       o_grant_valid,
    output pcrd_type_e o_grant_type,
    // ERRORS
    output err_event_t o_snp_err,
    output err_event_t o_rsp_err,
    output err_event_t o_rsp_id_err,
    output logic       o_evt_poison
);

  localparam logic [1:0] POISON_FROM_RXRSP = 2'd1;  // poison syndrome source

  // RXSNP PARITY CHECK
  // The check runs on the pins so that a good snoop is in the buffer, and
  // offered to the snoop engine, in the cycle after it arrives.
  logic     snp_hdr_ok;
  logic     snp_push;
  logic     snp_drop;
  logic     snp_op_reserved;
  snp_req_t snp_entry;

  assign snp_hdr_ok = parity_fsnp(i_rxsnp) == i_rxsnp.parity;
  assign snp_push = i_rxsnp_valid && snp_hdr_ok;
  assign snp_drop = i_rxsnp_valid && !snp_hdr_ok;
  assign snp_op_reserved = !(i_rxsnp.op inside {FSNP_SHARED, FSNP_UNIQUE, FSNP_CLEAN_INVALID});

  // A snoop with the reserved opcode goes on as SnpCleanInvalid.
  always_comb begin
    snp_entry.op = snp_op_reserved ? FSNP_CLEAN_INVALID : i_rxsnp.op;
    snp_entry.txn = i_rxsnp.txn;
    snp_entry.granule = i_rxsnp.granule;
  end

  // RXSNP BUFFER
  logic snp_push_ready;
  logic snp_pop;
  logic [RXSNP_COUNT_W-1:0] snp_count;

  rpf_fifo #(
      .WIDTH($bits(snp_req_t)),
      .DEPTH(RXSNP_CREDITS)
  ) u_snp_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(snp_push),
      .o_push_ready(snp_push_ready),
      .i_push_data (snp_entry),
      .o_pop_valid (o_snp_req_valid),
      .i_pop_ready (i_snp_req_ready),
      .o_pop_data  (o_snp_req),
      .o_count     (snp_count)
  );

  assign snp_pop = o_snp_req_valid && i_snp_req_ready;

  rpf_fab_rx_credit #(
      .CREDITS(RXSNP_CREDITS),
      .COUNT_W(RXSNP_COUNT_W)
  ) u_snp_credit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_return    ({1'b0, snp_pop} + {1'b0, snp_drop}),
      .i_withhold  (i_snp_withhold),
      .i_flit_valid(i_rxsnp_valid),
      .o_lcrd      (o_rxsnp_lcrd)
  );

  // RXRSP PARITY CHECK
  logic         rsp_hdr_ok;
  logic         rsp_push;
  logic         rsp_drop;
  rxrsp_entry_t rsp_entry;

  assign rsp_hdr_ok = parity_frxrsp(i_rxrsp) == i_rxrsp.parity;
  assign rsp_push   = i_rxrsp_valid && rsp_hdr_ok;
  assign rsp_drop   = i_rxrsp_valid && !rsp_hdr_ok;

  always_comb begin
    rsp_entry.op = i_rxrsp.op;
    rsp_entry.txn = i_rxrsp.txn;
    rsp_entry.dbid = i_rxrsp.dbid;
    rsp_entry.pcrd_type = i_rxrsp.pcrd_type;
    rsp_entry.result = i_rxrsp.result;
    rsp_entry.result_poison = i_rxrsp.result_poison;
  end

  // RXRSP BUFFER
  // Everything behind this buffer is always accepted, so it drains one flit
  // every cycle.
  logic                             rsp_push_ready;
  logic                             rsp_head_valid;
  rxrsp_entry_t                     rsp_head;
  logic         [RXRSP_COUNT_W-1:0] rsp_count;

  rpf_fifo #(
      .WIDTH($bits(rxrsp_entry_t)),
      .DEPTH(RXRSP_CREDITS)
  ) u_rsp_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rsp_push),
      .o_push_ready(rsp_push_ready),
      .i_push_data (rsp_entry),
      .o_pop_valid (rsp_head_valid),
      .i_pop_ready (1'b1),
      .o_pop_data  (rsp_head),
      .o_count     (rsp_count)
  );

  rpf_fab_rx_credit #(
      .CREDITS(RXRSP_CREDITS),
      .COUNT_W(RXRSP_COUNT_W)
  ) u_rsp_credit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_return    ({1'b0, rsp_head_valid} + {1'b0, rsp_drop}),
      .i_withhold  (1'b0),
      .i_flit_valid(i_rxrsp_valid),
      .o_lcrd      (o_rxrsp_lcrd)
  );

  // RXRSP DECODE
  // A PCrdGrant or RetryAck of credit type 3 is dropped here. Reserved
  // opcodes with a tracker index go on, and the tracker reports them.
  logic rsp_is_grant;
  logic rsp_id_ok;
  logic rsp_type_ok;
  logic rsp_to_tracker;
  logic rsp_unexpected;

  assign rsp_is_grant = rsp_head.op == FRXRSP_PCRD_GRANT;
  assign rsp_id_ok = txn_is_entry(rsp_head.txn);
  assign rsp_type_ok = !(rsp_head.op inside {FRXRSP_RETRY_ACK, FRXRSP_PCRD_GRANT})
      || 32'(rsp_head.pcrd_type) < NUM_PCRD_TYPES;
  assign rsp_to_tracker = rsp_head_valid && !rsp_is_grant && rsp_id_ok && rsp_type_ok;
  assign rsp_unexpected = rsp_head_valid && !(rsp_is_grant ? rsp_type_ok : rsp_to_tracker);

  assign o_grant_valid = rsp_head_valid && rsp_is_grant && rsp_type_ok;
  assign o_grant_type = rsp_head.pcrd_type;
  assign o_retry_valid = rsp_to_tracker && (rsp_head.op == FRXRSP_RETRY_ACK);
  assign o_retry_type = rsp_head.pcrd_type;
  assign o_retry_entry = entry_of_txn(rsp_head.txn);

  logic       trk_rxrsp_valid_r;
  trk_rxrsp_t trk_rxrsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_rxrsp_valid_r <= 1'b0;
    end else begin
      trk_rxrsp_valid_r <= rsp_to_tracker;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_to_tracker) begin
      trk_rxrsp_r.op <= rsp_head.op;
      trk_rxrsp_r.entry <= entry_of_txn(rsp_head.txn);
      trk_rxrsp_r.dbid <= rsp_head.dbid;
      trk_rxrsp_r.pcrd_type <= rsp_head.pcrd_type;
      trk_rxrsp_r.result <= rsp_head.result;
      trk_rxrsp_r.result_poison <= rsp_head.result_poison;
    end
  end

  assign o_trk_rxrsp_valid = trk_rxrsp_valid_r;
  assign o_trk_rxrsp = trk_rxrsp_r;

  // POISON EVENTS
  logic evt_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_poison_r <= 1'b0;
    end else begin
      evt_poison_r <= rsp_push && i_rxrsp.result_poison;
    end
  end

  assign o_evt_poison = evt_poison_r;

  // ERRORS
  // Each channel reports at most one record from its pins a cycle, because a
  // flit with a header parity error is neither decoded nor checked for poison.
  always_comb begin
    o_snp_err    = '0;
    o_rsp_err    = '0;
    o_rsp_id_err = '0;
    if (snp_drop) begin
      // The header is not trusted, so its granule is not reported.
      o_snp_err = fab_error(ERR_HDR_PARITY, '0, 8'(RX_CHAN_SNP));
    end
    if (snp_push && snp_op_reserved) begin
      o_snp_err = fab_error(ERR_UNKNOWN_ID, '0, '0);
      o_snp_err.syndrome = unexpected_syndrome(i_rxsnp.txn, 3'(i_rxsnp.op), RX_CHAN_SNP);
    end
    if (rsp_drop) begin
      o_rsp_err = fab_error(ERR_HDR_PARITY, '0, 8'(RX_CHAN_RSP));
    end
    if (rsp_push && i_rxrsp.result_poison) begin
      // The port does not know the granule of a far atomic, so none is reported.
      o_rsp_err = fab_error(ERR_POISON, '0, {2'd0, POISON_FROM_RXRSP, 4'b0001});
    end
    if (rsp_unexpected) begin
      o_rsp_id_err = fab_error(ERR_UNKNOWN_ID, '0, '0);
      o_rsp_id_err.syndrome = unexpected_syndrome(rsp_head.txn, rsp_head.op, RX_CHAN_RSP);
    end
  end

  // ASSERTIONS
  a_snp_buffer_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_push |-> snp_push_ready);

  a_rsp_buffer_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> rsp_push_ready);

  a_rsp_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_count <= RXRSP_COUNT_W'(1));

  a_snp_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snp_push |-> snp_entry.op inside {FSNP_SHARED, FSNP_UNIQUE, FSNP_CLEAN_INVALID});

  // Every response leaves the buffer for exactly one of the retry bank, the
  // tracker and the unexpected-response record. Reserved opcodes may arrive.
  a_rsp_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_head_valid |-> $onehot(
      {o_grant_valid, rsp_to_tracker, rsp_unexpected}
  ));

  a_snp_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snp_req_valid && !i_snp_req_ready |=> o_snp_req_valid && $stable(
      o_snp_req
  ));

  a_snp_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(snp_count) <= RXSNP_CREDITS);

endmodule
