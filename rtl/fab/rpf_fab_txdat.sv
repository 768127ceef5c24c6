// Data channel to the home: snoop data and write data read from the lines
module rpf_fab_txdat
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_enable,
    // FABRIC TXDAT
    output logic       o_txdat_valid,
    output fdat_t      o_txdat,
    input  logic       i_txdat_lcrd,
    // TRACKER AND SNOOP ENGINE
    input  logic       i_trk_wdata_valid,
    output logic       o_trk_wdata_ready,
    input  fab_wdata_t i_trk_wdata,
    input  logic       i_snp_dat_valid,
    output logic       o_snp_dat_ready,
    input  snp_txdat_t i_snp_dat,
    // LINE BUFFER
    output logic       o_lb_rd_valid,
    input  logic       i_lb_rd_ready,
    output lb_rd_t     o_lb_rd,
    input  logic       i_lb_rdata_valid,
    input  lb_rdata_t  i_lb_rdata,
    output logic       o_lb_free_valid,
    output line_id_t   o_lb_free_line,
    // ORDER AGAINST FORWARDED RESPONSES
    input  order_t     i_fwd_accept_count,
    input  order_t     i_fwd_sent_count,
    output logic       o_write_accept,
    output order_t     o_write_accept_count,
    output order_t     o_write_sent_count,
    // FENCE STAMPS OF SNOOP DATA
    input  logic         i_snp_dat_stamp_valid,
    input  fence_stamp_t i_snp_dat_stamp,
    output logic         o_fence_perf_valid,
    output fence_stamp_t o_fence_perf
);

  // TRANSFER QUEUE
  // Snoop data and write data take turns whenever both wait.
  logic         push_snp;
  logic         push_write;
  logic         push_ready;
  logic         push_open;
  logic         write_first_r;
  txdat_entry_t push_entry;

  assign push_snp = i_snp_dat_valid && (!i_trk_wdata_valid || !write_first_r);
  assign push_write = i_trk_wdata_valid && (!i_snp_dat_valid || write_first_r);
  assign push_open = i_enable && push_ready;
  assign o_snp_dat_ready = push_open && push_snp;
  assign o_trk_wdata_ready = push_open && push_write;
  assign o_write_accept = o_trk_wdata_ready && i_trk_wdata_valid;

  always_comb begin
    if (push_write) begin
      push_entry.is_write = 1'b1;
      push_entry.txn = i_trk_wdata.dbid;
      push_entry.state = GS_I;
      push_entry.line = i_trk_wdata.line;
      push_entry.read_line = i_trk_wdata.data_valid;
      push_entry.data_valid = i_trk_wdata.data_valid;
      push_entry.poison_all = 1'b0;
      push_entry.free_line = i_trk_wdata.free_line;
    end else begin
      push_entry.is_write = 1'b0;
      push_entry.txn = i_snp_dat.txn;
      push_entry.state = i_snp_dat.state;
      push_entry.line = i_snp_dat.line;
      push_entry.read_line = !i_snp_dat.poison_all;
      push_entry.data_valid = 1'b1;
      push_entry.poison_all = i_snp_dat.poison_all;
      push_entry.free_line = i_snp_dat.free_line;
    end
    push_entry.order = i_fwd_accept_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_first_r <= 1'b0;
    end else if ((push_snp || push_write) && push_open) begin
      write_first_r <= push_snp;
    end
  end

  // A snoop answer that carries a taken write brings the write's fence stamp along.
  logic         push_stamp_valid;
  fence_stamp_t push_stamp;

  assign push_stamp_valid = push_snp && i_snp_dat_stamp_valid;
  assign push_stamp = i_snp_dat_stamp;

  logic                                           head_valid;
  logic                                           pop;
  txdat_entry_t                                   head;
  logic                                           head_stamp_valid;
  fence_stamp_t                                   head_stamp;
  logic         [$clog2(TXDAT_QUEUE_DEPTH+1)-1:0] count;

  rpf_fifo #(
      .WIDTH($bits(txdat_entry_t) + 1 + $bits(fence_stamp_t)),
      .DEPTH(TXDAT_QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_enable && (push_snp || push_write)),
      .o_push_ready(push_ready),
      .i_push_data ({push_stamp_valid, push_stamp, push_entry}),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  ({head_stamp_valid, head_stamp, head}),
      .o_count     (count)
  );

  // ISSUE STAGE
  // A beat takes its link credit when its line read is issued, so the flit
  // goes to the pins two cycles later without a further check.
  logic credit_avail;
  logic beat_r;
  logic order_ok;
  logic can_issue;
  logic issue;

  assign order_ok = !head.is_write || beat_r || (head.order == i_fwd_sent_count);
  assign can_issue = head_valid && credit_avail && order_ok;
  assign o_lb_rd_valid = can_issue && head.read_line;
  assign issue = can_issue && (!head.read_line || i_lb_rd_ready);
  assign pop = issue && beat_r;

  always_comb begin
    o_lb_rd.line = head.line;
    o_lb_rd.beat = beat_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else if (issue) begin
      beat_r <= !beat_r;
    end
  end

  rpf_fab_tx_credit u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lcrd (i_txdat_lcrd),
      .i_take (issue),
      .o_avail(credit_avail)
  );

  // READ DATA STAGE
  logic         data_valid_r;
  txdat_beat_t  data_r;
  logic         data_stamp_valid_r;
  fence_stamp_t data_stamp_r;
  fdat_t        flit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      data_r.is_write <= head.is_write;
      data_r.txn <= head.txn;
      data_r.state <= head.state;
      data_r.line <= head.line;
      data_r.read_line <= head.read_line;
      data_r.data_valid <= head.data_valid;
      data_r.poison_all <= head.poison_all;
      data_r.free_line <= head.free_line;
      data_r.beat <= beat_r;
      data_stamp_r <= head_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_stamp_valid_r <= 1'b0;
    end else if (issue) begin
      data_stamp_valid_r <= head_stamp_valid && beat_r;
    end
  end

  always_comb begin
    flit.op = data_r.is_write ? FDAT_WRITE_DATA : FDAT_SNP_RESP_DATA;
    flit.txn = data_r.txn;
    flit.dbid = '0;
    flit.state = data_r.state;
    flit.data_valid = data_r.data_valid;
    flit.beat = data_r.beat;
    flit.poison = data_r.read_line ? i_lb_rdata.poison : {WORDS_PER_BEAT{data_r.poison_all}};
    flit.data = data_r.read_line ? i_lb_rdata.data : '0;
    flit.data_parity = parity_fdat_words(flit.data);
    flit.hdr_parity = 1'b0;
    flit.hdr_parity = parity_fdat_hdr(flit);
  end

  assign o_lb_free_valid = data_valid_r && data_r.beat && data_r.free_line;
  assign o_lb_free_line  = data_r.line;

  // PIN REGISTER
  logic  txdat_valid_r;
  fdat_t txdat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txdat_valid_r <= 1'b0;
    end else begin
      txdat_valid_r <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      txdat_r <= flit;
    end
  end

  assign o_txdat_valid = txdat_valid_r;
  assign o_txdat = txdat_r;

  // PERFORMED WRITES
  // A write taken by a snoop is performed as the last beat of its SnpRespData goes to the pins,
  // so a flit held for a link credit holds the fence as well.
  logic         perf_valid_r;
  fence_stamp_t perf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_valid_r <= 1'b0;
    end else begin
      perf_valid_r <= data_valid_r && data_stamp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      perf_r <= data_stamp_r;
    end
  end

  assign o_fence_perf_valid = perf_valid_r;
  assign o_fence_perf = perf_r;

  // ORDER COUNTS
  order_t write_accept_count_r;
  order_t write_sent_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_accept_count_r <= '0;
      write_sent_count_r   <= '0;
    end else begin
      write_accept_count_r <= write_accept_count_r + order_t'(o_write_accept);
      write_sent_count_r <= write_sent_count_r
          + order_t'(data_valid_r && data_r.beat && data_r.is_write);
    end
  end

  assign o_write_accept_count = write_accept_count_r;
  assign o_write_sent_count   = write_sent_count_r;

  // ASSERTIONS
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_wdata_valid && !o_trk_wdata_ready |=> i_trk_wdata_valid && $stable(
      i_trk_wdata
  ));

  a_snp_dat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_dat_valid && !o_snp_dat_ready |=> i_snp_dat_valid && $stable(
      i_snp_dat
  ));

  a_lb_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lb_rd_valid && !i_lb_rd_ready |=> o_lb_rd_valid && $stable(
      o_lb_rd
  ));

  a_rdata_when_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lb_rdata_valid == (data_valid_r && data_r.read_line));

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= TXDAT_QUEUE_DEPTH);

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push_snp && push_write));

  a_snp_stamp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snp_dat_valid && !o_snp_dat_ready |=> $stable(
      {i_snp_dat_stamp_valid, i_snp_dat_stamp}
  ));

  a_perf_with_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fence_perf_valid |-> o_txdat_valid && o_txdat.beat && o_txdat.op == FDAT_SNP_RESP_DATA);

  a_order_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(order_t'(i_fwd_accept_count - i_fwd_sent_count)) < (1 << ORDER_W) - 1);

endmodule
