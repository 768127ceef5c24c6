// Response channel to the home: snoop responses and CompAck
module rpf_fab_txrsp
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // FABRIC TXRSP
    output logic                           o_txrsp_valid,
    output ftxrsp_t                        o_txrsp,
    input  logic                           i_txrsp_lcrd,
    // SNOOP ENGINE AND TRACKER
    input  logic                           i_snp_rsp_valid,
    output logic                           o_snp_rsp_ready,
    input  snp_txrsp_t                     i_snp_rsp,
    input  logic                           i_trk_ack_valid,
    output logic                           o_trk_ack_ready,
    input  fab_txn_t                       i_trk_ack_dbid,
    // ORDER AGAINST WRITE DATA
    input  logic                           i_write_accept,
    input  order_t                         i_write_accept_count,
    input  order_t                         i_write_sent_count,
    output order_t                         o_fwd_accept_count,
    output order_t                         o_fwd_sent_count,
    // RXSNP CREDITS TO WITHHOLD
    output logic       [RXSNP_COUNT_W-1:0] o_waiting
);

  logic credit_avail;
  logic dir_valid;
  logic fwd_valid;

  assign dir_valid = i_snp_rsp_valid && i_snp_rsp.from_dir;
  assign fwd_valid = i_snp_rsp_valid && !i_snp_rsp.from_dir;

  // QUEUE OF FORWARDED RESPONSES AND COMPACKS
  logic                             push_fwd;
  logic                             push_ack;
  logic                             push_valid;
  logic                             push_ready;
  txrsp_entry_t                     push_entry;
  logic                             ack_first_r;
  logic                             head_valid;
  logic                             pop;
  txrsp_entry_t                     head;
  logic         [TXRSP_COUNT_W-1:0] count;

  assign push_fwd   = fwd_valid && (!i_trk_ack_valid || !ack_first_r);
  assign push_ack   = i_trk_ack_valid && (!fwd_valid || ack_first_r);
  assign push_valid = push_fwd || push_ack;

  // A forwarded response leaves after every write transfer accepted before
  // it, including one accepted in the same cycle.
  always_comb begin
    push_entry.is_ack = !push_fwd;
    push_entry.txn = push_fwd ? i_snp_rsp.txn : i_trk_ack_dbid;
    push_entry.state = push_fwd ? i_snp_rsp.state : GS_I;
    push_entry.order = i_write_accept_count + order_t'(i_write_accept);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_first_r <= 1'b0;
    end else if (push_valid && push_ready) begin
      ack_first_r <= push_fwd;
    end
  end

  rpf_fifo #(
      .WIDTH($bits(txrsp_entry_t)),
      .DEPTH(TXRSP_QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_entry),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head),
      .o_count     (count)
  );

  // ARBITRATION
  // Directory answers go straight to the pins and never queue.
  logic send_dir;
  logic head_eligible;

  assign head_eligible = head.is_ack || (head.order == i_write_sent_count);
  assign send_dir = dir_valid && credit_avail;
  assign pop = !dir_valid && head_valid && head_eligible && credit_avail;

  assign o_snp_rsp_ready = i_snp_rsp.from_dir ? credit_avail : (push_ready && push_fwd);
  assign o_trk_ack_ready = push_ready && push_ack;

  rpf_fab_tx_credit u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lcrd (i_txrsp_lcrd),
      .i_take (send_dir || pop),
      .o_avail(credit_avail)
  );

  // PIN REGISTER
  logic    txrsp_valid_r;
  ftxrsp_t txrsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txrsp_valid_r <= 1'b0;
    end else begin
      txrsp_valid_r <= send_dir || pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_dir) begin
      txrsp_r <= make_txrsp(FTXRSP_SNP_RESP, i_snp_rsp.txn, i_snp_rsp.state);
    end else if (pop) begin
      txrsp_r <= make_txrsp(head.is_ack ? FTXRSP_COMP_ACK : FTXRSP_SNP_RESP, head.txn, head.state);
    end
  end

  assign o_txrsp_valid = txrsp_valid_r;
  assign o_txrsp = txrsp_r;

  // ORDER COUNTS
  order_t fwd_accept_count_r;
  order_t fwd_sent_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_accept_count_r <= '0;
      fwd_sent_count_r   <= '0;
    end else begin
      fwd_accept_count_r <= fwd_accept_count_r + order_t'(push_fwd && push_ready);
      fwd_sent_count_r   <= fwd_sent_count_r + order_t'(pop && !head.is_ack);
    end
  end

  assign o_fwd_accept_count = fwd_accept_count_r;
  assign o_fwd_sent_count = fwd_sent_count_r;

  // WAITING FLITS
  assign o_waiting = RXSNP_COUNT_W'(count)
      + RXSNP_COUNT_W'(fwd_valid && !o_snp_rsp_ready)
      + RXSNP_COUNT_W'(i_trk_ack_valid && !o_trk_ack_ready);

  // ASSERTIONS
  a_snp_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_rsp_valid && !o_snp_rsp_ready |=> i_snp_rsp_valid && $stable(
      i_snp_rsp
  ));

  a_ack_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_ack_valid && !o_trk_ack_ready |=> i_trk_ack_valid && $stable(
      i_trk_ack_dbid
  ));

  a_one_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_dir && pop));

  a_order_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(order_t'(i_write_accept_count - i_write_sent_count)) < (1 << ORDER_W) - 1);

endmodule
