// Data channel from the home into the fill lines
module rpf_fab_rxdat
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_enable,
    // FABRIC RXDAT
    input  logic       i_rxdat_valid,
    input  fdat_t      i_rxdat,
    output logic       o_rxdat_lcrd,
    // TRACKER
    output trk_id_t    o_trk_lookup_entry,
    input  line_id_t   i_trk_lookup_line,
    input  logic       i_trk_lookup_ok,
    input  granule_t   i_trk_granule,
    output logic       o_trk_rxdat_valid,
    output trk_rxdat_t o_trk_rxdat,
    output logic       o_trk_first_valid,
    output trk_id_t    o_trk_first_entry,
    // LINE BUFFER
    output logic       o_lb_wr_valid,
    input  logic       i_lb_wr_ready,
    output lb_wr_t     o_lb_wr,
    // ERRORS AND EVENTS
    output err_event_t o_hdr_err,
    output err_event_t o_word_err,
    output err_event_t o_id_err,
    output err_event_t o_poison_err,
    output logic       o_evt_poison
);

  // PARITY CHECK
  logic         hdr_ok;
  logic         push;
  logic         drop;
  beat_poison_t word_bad;
  rxdat_entry_t entry;

  assign hdr_ok = parity_fdat_hdr(i_rxdat) == i_rxdat.hdr_parity;
  assign push = i_rxdat_valid && hdr_ok;
  assign drop = i_rxdat_valid && !hdr_ok;
  assign word_bad = parity_fdat_words(i_rxdat.data) ^ i_rxdat.data_parity;

  always_comb begin
    entry.hdr.txn = i_rxdat.txn;
    entry.hdr.dbid = i_rxdat.dbid;
    entry.hdr.state = i_rxdat.state;
    entry.hdr.beat = i_rxdat.beat;
    entry.hdr.poison = i_rxdat.poison | word_bad;
    entry.hdr.parity_bad = word_bad;
    entry.data = i_rxdat.data;
  end

  // RX BUFFER
  // Data and headers sit in two FIFOs that push and pop together, because synthesis builds no flop
  // array over 4,096 bits. The data FIFO is exactly that size. The opcode has a third FIFO, since
  // the header entry has no field for it.
  logic                                push_ready;
  logic                                head_valid;
  logic                                hdr_push_ready;
  logic                                hdr_head_valid;
  logic                                op_push_ready;
  logic                                op_head_valid;
  logic                                pop;
  rxdat_entry_t                        head;
  logic         [$bits(fdat_op_e)-1:0] head_op;
  logic         [   RXDAT_COUNT_W-1:0] count;
  logic         [   RXDAT_COUNT_W-1:0] hdr_count;
  logic         [   RXDAT_COUNT_W-1:0] op_count;

  rpf_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(RXDAT_CREDITS)
  ) u_data_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (entry.data),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head.data),
      .o_count     (count)
  );

  rpf_fifo #(
      .WIDTH($bits(rxdat_hdr_t)),
      .DEPTH(RXDAT_CREDITS)
  ) u_hdr_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(hdr_push_ready),
      .i_push_data (entry.hdr),
      .o_pop_valid (hdr_head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head.hdr),
      .o_count     (hdr_count)
  );

  rpf_fifo #(
      .WIDTH($bits(fdat_op_e)),
      .DEPTH(RXDAT_CREDITS)
  ) u_op_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(op_push_ready),
      .i_push_data (i_rxdat.op),
      .o_pop_valid (op_head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head_op),
      .o_count     (op_count)
  );

  rpf_fab_rx_credit #(
      .CREDITS(RXDAT_CREDITS),
      .COUNT_W(RXDAT_COUNT_W)
  ) u_credit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_return    ({1'b0, pop} + {1'b0, drop}),
      .i_withhold  (1'b0),
      .i_flit_valid(i_rxdat_valid),
      .o_lcrd      (o_rxdat_lcrd)
  );

  // LOOKUP AND WRITE STAGE
  // The fill line is looked up from the buffer head, which is a register, and the answer is
  // registered with the beat for the line buffer write. A beat with another opcode than CompData
  // is dropped like one that names no waiting entry.
  logic         look_ok;
  logic         write_valid_r;
  logic         write_done;
  line_id_t     write_line_r;
  rxdat_entry_t write_r;

  assign write_done = write_valid_r && i_lb_wr_ready;
  assign pop = head_valid && (!write_valid_r || write_done);
  assign o_trk_lookup_entry = entry_of_txn(head.hdr.txn);
  assign look_ok = i_trk_lookup_ok && txn_is_entry(head.hdr.txn) && head_op == FDAT_COMP_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else if (!write_valid_r || write_done) begin
      write_valid_r <= pop && look_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      write_line_r <= i_trk_lookup_line;
      write_r <= head;
    end
  end

  always_comb begin
    o_lb_wr.line   = write_line_r;
    o_lb_wr.beat   = write_r.hdr.beat;
    o_lb_wr.poison = write_r.hdr.poison;
    o_lb_wr.data   = write_r.data;
  end

  assign o_lb_wr_valid = write_valid_r;

  // BEATS RECEIVED PER ENTRY
  // Beats of different fills may interleave, so every entry remembers
  // whether its other beat is already in the line.
  trk_id_t                    write_entry;
  logic    [NUM_TRACKERS-1:0] half_r;
  logic    [NUM_TRACKERS-1:0] half_poison_r;
  logic                       fill_done;

  assign write_entry = entry_of_txn(write_r.hdr.txn);
  assign fill_done   = write_done && half_r[write_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= '0;
      half_poison_r <= '0;
    end else if (write_done) begin
      half_r[write_entry] <= !half_r[write_entry];
      half_poison_r[write_entry] <= |write_r.hdr.poison;
    end
  end

  logic       rxdat_valid_r;
  trk_rxdat_t rxdat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxdat_valid_r <= 1'b0;
    end else begin
      rxdat_valid_r <= fill_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_done) begin
      rxdat_r.entry <= write_entry;
      rxdat_r.dbid <= write_r.hdr.dbid;
      rxdat_r.state <= write_r.hdr.state;
      rxdat_r.poisoned <= half_poison_r[write_entry] || (|write_r.hdr.poison);
    end
  end

  assign o_trk_rxdat_valid = rxdat_valid_r;
  assign o_trk_rxdat = rxdat_r;

  // FIRST BEAT
  // The first beat of a fill in its line stops the tracker's timer of that read.
  logic    first_valid_r;
  trk_id_t first_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
    end else begin
      first_valid_r <= write_done && !half_r[write_entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_done && !half_r[write_entry]) begin
      first_entry_r <= write_entry;
    end
  end

  assign o_trk_first_valid = first_valid_r;
  assign o_trk_first_entry = first_entry_r;

  // POISON EVENTS
  // One pulse for each flit that brings poison from the home. Words poisoned
  // here after a data parity error do not count.
  logic evt_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_poison_r <= 1'b0;
    end else begin
      evt_poison_r <= push && (i_rxdat.poison != '0);
    end
  end

  assign o_evt_poison = evt_poison_r;

  // ERRORS
  // Word errors and poison are reported as the beat leaves the buffer, where the tracker names
  // its granule. A beat that names no waiting entry is reported without an address.
  addr_t        head_addr;
  beat_poison_t head_home_poison;

  assign head_addr = look_ok ? {i_trk_granule, GRANULE_OFFSET'(0)} : '0;
  assign head_home_poison = head.hdr.poison & ~head.hdr.parity_bad;

  always_comb begin
    o_hdr_err    = '0;
    o_word_err   = '0;
    o_id_err     = '0;
    o_poison_err = '0;
    if (drop) begin
      o_hdr_err = fab_error(ERR_HDR_PARITY, '0, 8'(RX_CHAN_DAT));
    end
    if (pop && (head.hdr.parity_bad != '0)) begin
      o_word_err = fab_error(ERR_DATA_PARITY, head_addr, 8'(head.hdr.parity_bad));
    end
    if (pop && (head_home_poison != '0)) begin
      o_poison_err = fab_error(ERR_POISON, head_addr, {2'd0, POISON_FROM_RXDAT, head_home_poison});
    end
    if (pop && !look_ok) begin
      o_id_err = fab_error(ERR_UNKNOWN_ID, '0, '0);
      o_id_err.syndrome = unexpected_syndrome(head.hdr.txn, 3'(head_op), RX_CHAN_DAT);
    end
  end

  // ASSERTIONS
  a_buffer_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);

  a_buffers_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_count == count && hdr_head_valid == head_valid && hdr_push_ready == push_ready);

  a_op_buffer_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_count == count && op_head_valid == head_valid && op_push_ready == push_ready);

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= RXDAT_CREDITS);

  a_lb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

`ifndef SYNTHESIS
  logic [NUM_TRACKERS-1:0] half_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_beat_r <= '0;
    end else if (write_done) begin
      half_beat_r[write_entry] <= write_r.hdr.beat;
    end
  end

  a_beats_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_done && half_r[write_entry] |-> half_beat_r[write_entry] != write_r.hdr.beat)
  else $error("rpf_fab_rxdat: the same CompData beat arrived twice");
`endif

endmodule
