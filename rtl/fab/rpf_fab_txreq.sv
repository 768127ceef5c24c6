// Request channel to the home with the AllowRetry choice
module rpf_fab_txreq
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_enable,
    // FABRIC TXREQ
    output logic                            o_txreq_valid,
    output freq_t                           o_txreq,
    input  logic                            i_txreq_lcrd,
    // TRACKER
    input  logic                            i_trk_txreq_valid,
    output logic                            o_trk_txreq_ready,
    input  trk_txreq_t                      i_trk_txreq,
    // RETRY BANK
    input  logic       [NUM_PCRD_TYPES-1:0] i_banked,
    output logic                            o_spend_valid,
    output pcrd_type_e                      o_spend_type
);

  logic credit_avail;
  logic send;

  assign o_trk_txreq_ready = i_enable && credit_avail;
  assign send = i_trk_txreq_valid && o_trk_txreq_ready;

  rpf_fab_tx_credit u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lcrd (i_txreq_lcrd),
      .i_take (send),
      .o_avail(credit_avail)
  );

  // ALLOWRETRY
  // A reissue spends the grant that named it. A new request spends a
  // banked grant of its type when there is one.
  pcrd_type_e pcrd;
  logic       banked;

  assign pcrd = pcrd_type_of(i_trk_txreq.op);

  always_comb begin
    banked = 1'b0;
    for (int unsigned index = 0; index < NUM_PCRD_TYPES; index++) begin
      if (pcrd == pcrd_type_e'(index)) banked = i_banked[index];
    end
  end

  assign o_spend_valid = send && !i_trk_txreq.reissue && banked;
  assign o_spend_type  = pcrd;

  // FLIT
  freq_t flit;

  always_comb begin
    flit.op = i_trk_txreq.op;
    flit.txn = txn_of_entry(i_trk_txreq.entry);
    flit.addr = i_trk_txreq.addr;
    flit.allow_retry = !(i_trk_txreq.reissue || banked);
    flit.aop = i_trk_txreq.aop;
    flit.asize = i_trk_txreq.asize;
    flit.operand = i_trk_txreq.operand;
    flit.compare = i_trk_txreq.compare;
    flit.parity = 1'b0;
    flit.parity = parity_freq(flit);
  end

  logic  txreq_valid_r;
  freq_t txreq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_valid_r <= 1'b0;
    end else begin
      txreq_valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      txreq_r <= flit;
    end
  end

  assign o_txreq_valid = txreq_valid_r;
  assign o_txreq = txreq_r;

  // ASSERTIONS
  a_txreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_txreq_valid && !o_trk_txreq_ready |=> i_trk_txreq_valid && $stable(
      i_trk_txreq
  ));

endmodule
