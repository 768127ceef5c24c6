// Response channel to the home: snoop responses and CompAck
module rpf_fab_txrsp
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_enable,
    // FABRIC TXRSP
    output logic       o_txrsp_valid,
    output ftxrsp_t    o_txrsp,
    input  logic       i_txrsp_lcrd,
    // SNOOP ENGINE AND TRACKER
    input  logic       i_snp_rsp_valid,
    output logic       o_snp_rsp_ready,
    input  snp_txrsp_t i_snp_rsp,
    input  logic       i_trk_ack_valid,
    output logic       o_trk_ack_ready,
    input  fab_txn_t   i_trk_ack_dbid,
    input  trk_id_t    i_trk_ack_entry,
    output logic       o_trk_acked_valid,
    output trk_id_t    o_trk_acked_entry,
    // ORDER AGAINST WRITE DATA
    input  logic       i_write_accept,
    input  order_t     i_write_accept_count,
    input  order_t     i_write_sent_count,
    output order_t     o_fwd_accept_count,
    output order_t     o_fwd_sent_count,
    // STARVATION
    input  starve_t    i_starve_limit,
    output logic       o_starved
);

  localparam int unsigned SLOT_W = $clog2(TXRSP_QUEUE_DEPTH);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(TXRSP_QUEUE_DEPTH - 1);

  function automatic starve_t age_step(starve_t age);
    return (age == '1) ? age : age + starve_t'(1);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_step(logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + SLOT_W'(1);
  endfunction

  logic credit_avail;
  logic dir_valid;
  logic fwd_valid;

  assign dir_valid = i_snp_rsp_valid && i_snp_rsp.from_dir;
  assign fwd_valid = i_snp_rsp_valid && !i_snp_rsp.from_dir;

  // QUEUE OF FORWARDED RESPONSES AND COMPACKS
  // Every slot keeps the waiting time of its flit, counted from the cycle the
  // flit was first offered, so that any flit can start withholding.
  logic                                 push_fwd;
  logic                                 push_ack;
  logic                                 push_ready;
  logic                                 push;
  logic                                 pop;
  logic                                 ack_direct;
  logic                                 ack_room;
  txrsp_entry_t                         push_entry;
  starve_t                              push_age;
  logic         [TXRSP_QUEUE_DEPTH-1:0] slot_valid_r;
  txrsp_entry_t [TXRSP_QUEUE_DEPTH-1:0] slot_r;
  starve_t      [TXRSP_QUEUE_DEPTH-1:0] age_r;
  logic         [           SLOT_W-1:0] head_r;
  logic         [           SLOT_W-1:0] tail_r;
  logic                                 head_valid;
  txrsp_entry_t                         head;
  starve_t                              fwd_age_r;
  starve_t                              ack_age_r;

  // A CompAck never takes the last free slot, so a forwarded snoop answer never waits on the
  // request channel. A waiting CompAck relies on the RXSNP hold-back instead.
  assign ack_room   = !slot_valid_r[tail_r] && !slot_valid_r[slot_step(tail_r)];
  assign push_fwd   = fwd_valid;
  assign push_ack   = i_trk_ack_valid && ack_room && !fwd_valid;
  assign push_ready = !slot_valid_r[tail_r];
  assign push       = i_enable && push_ready && (push_fwd || push_ack) && !ack_direct;
  assign head_valid = slot_valid_r[head_r];
  assign head       = slot_r[head_r];

  // A forwarded response leaves after every write transfer accepted before
  // it, including one accepted in the same cycle.
  always_comb begin
    push_entry.is_ack = !push_fwd;
    push_entry.txn = push_fwd ? i_snp_rsp.txn : i_trk_ack_dbid;
    push_entry.state = push_fwd ? i_snp_rsp.state : GS_I;
    push_entry.entry = push_fwd ? '0 : i_trk_ack_entry;
    push_entry.order = i_write_accept_count + order_t'(i_write_accept);
    push_age = age_step(push_fwd ? fwd_age_r : ack_age_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      head_r       <= '0;
      tail_r       <= '0;
    end else begin
      if (push) begin
        tail_r <= slot_step(tail_r);
      end
      if (pop) head_r <= slot_step(head_r);
      for (int unsigned slot = 0; slot < TXRSP_QUEUE_DEPTH; slot++) begin
        if (push && (tail_r == SLOT_W'(slot))) begin
          slot_valid_r[slot] <= 1'b1;
        end else if (pop && (head_r == SLOT_W'(slot))) begin
          slot_valid_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < TXRSP_QUEUE_DEPTH; slot++) begin
      if (push && (tail_r == SLOT_W'(slot))) begin
        slot_r[slot] <= push_entry;
        age_r[slot]  <= push_age;
      end else begin
        age_r[slot] <= age_step(age_r[slot]);
      end
    end
  end

  // WAITING TIMES
  // A flit counts as waiting through the cycle it leaves the queue, because
  // it reaches the pins one cycle later. Offers made before the link is
  // enabled start waiting when it is.
  starve_t                         limit;
  logic    [TXRSP_QUEUE_DEPTH-1:0] slot_starved;

  assign limit = (i_starve_limit == '0) ? starve_t'(1) : i_starve_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_age_r <= '0;
      ack_age_r <= '0;
    end else begin
      fwd_age_r <= (i_enable && fwd_valid && !o_snp_rsp_ready) ? age_step(fwd_age_r) : '0;
      ack_age_r <= (i_enable && i_trk_ack_valid && !o_trk_ack_ready) ? age_step(ack_age_r) : '0;
    end
  end

  for (genvar slot = 0; slot < TXRSP_QUEUE_DEPTH; slot++) begin : g_slot_starved
    assign slot_starved[slot] = slot_valid_r[slot] && (age_r[slot] >= limit);
  end

  assign o_starved = (slot_starved != '0) || (fwd_valid && (fwd_age_r >= limit))
      || (i_trk_ack_valid && (ack_age_r >= limit));

  // ARBITRATION
  // Directory answers go straight to the pins and never queue. A CompAck that finds the queue
  // empty and the pins free skips the queue too, as nothing older waits.
  logic send_dir;
  logic head_eligible;

  assign head_eligible = head.is_ack || (head.order == i_write_sent_count);
  assign send_dir = i_enable && dir_valid && credit_avail;
  assign pop = !dir_valid && head_valid && head_eligible && credit_avail;
  assign ack_direct = i_enable && push_ack && !dir_valid && !head_valid && credit_avail;

  assign o_snp_rsp_ready = i_snp_rsp.from_dir ? send_dir : (push && push_fwd);
  assign o_trk_ack_ready = (push && push_ack) || ack_direct;

  rpf_fab_tx_credit u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lcrd (i_txrsp_lcrd),
      .i_take (send_dir || pop || ack_direct),
      .o_avail(credit_avail)
  );

  // PIN REGISTER
  // The tracker releases an entry only once its CompAck is on the pins, so the departure is
  // reported from the pin register.
  logic    txrsp_valid_r;
  ftxrsp_t txrsp_r;
  logic    ack_sent_r;
  trk_id_t ack_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txrsp_valid_r <= 1'b0;
      ack_sent_r    <= 1'b0;
    end else begin
      txrsp_valid_r <= send_dir || pop || ack_direct;
      ack_sent_r    <= (pop && head.is_ack) || ack_direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_dir) begin
      txrsp_r <= make_txrsp(FTXRSP_SNP_RESP, i_snp_rsp.txn, i_snp_rsp.state);
    end else if (pop) begin
      txrsp_r <= make_txrsp(head.is_ack ? FTXRSP_COMP_ACK : FTXRSP_SNP_RESP, head.txn, head.state);
      ack_entry_r <= head.entry;
    end else if (ack_direct) begin
      txrsp_r <= make_txrsp(FTXRSP_COMP_ACK, i_trk_ack_dbid, GS_I);
      ack_entry_r <= i_trk_ack_entry;
    end
  end

  assign o_txrsp_valid = txrsp_valid_r;
  assign o_txrsp = txrsp_r;
  assign o_trk_acked_valid = ack_sent_r;
  assign o_trk_acked_entry = ack_entry_r;

  // ORDER COUNTS
  order_t fwd_accept_count_r;
  order_t fwd_sent_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_accept_count_r <= '0;
      fwd_sent_count_r   <= '0;
    end else begin
      fwd_accept_count_r <= fwd_accept_count_r + order_t'(push && push_fwd);
      fwd_sent_count_r   <= fwd_sent_count_r + order_t'(pop && !head.is_ack);
    end
  end

  assign o_fwd_accept_count = fwd_accept_count_r;
  assign o_fwd_sent_count   = fwd_sent_count_r;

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
  ) && $stable(
      i_trk_ack_entry
  ));

  a_ack_sent_on_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trk_acked_valid |-> o_txrsp_valid && (o_txrsp.op == FTXRSP_COMP_ACK));

  a_one_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({send_dir, pop, ack_direct}));

  a_queue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_r == tail_r) |-> (slot_valid_r == '0 || slot_valid_r == '1));

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);

  a_order_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(order_t'(i_write_accept_count - i_write_sent_count)) < (1 << ORDER_W) - 1);

endmodule
