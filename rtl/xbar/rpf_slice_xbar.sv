// Slice crossbar between the eight L2 slice ports and the core units
module rpf_slice_xbar
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_init_done,
    // slice ports
    input  logic           [ NUM_SLICES-1:0]               i_sreq_valid,
    output logic           [ NUM_SLICES-1:0]               o_sreq_ready,
    input  sreq_t          [ NUM_SLICES-1:0]               i_sreq,
    output logic           [ NUM_SLICES-1:0]               o_srsp_valid,
    input  logic           [ NUM_SLICES-1:0]               i_srsp_ready,
    output srsp_t          [ NUM_SLICES-1:0]               o_srsp,
    output logic           [ NUM_SLICES-1:0]               o_ssnp_valid,
    input  logic           [ NUM_SLICES-1:0]               i_ssnp_ready,
    output ssnp_t          [ NUM_SLICES-1:0]               o_ssnp,
    input  logic           [ NUM_SLICES-1:0]               i_ssnp_rsp_valid,
    output logic           [ NUM_SLICES-1:0]               o_ssnp_rsp_ready,
    input  ssnp_rsp_t      [ NUM_SLICES-1:0]               i_ssnp_rsp,
    // tracker admission and responses
    output logic                                           o_trk_adm_valid,
    input  logic                                           i_trk_adm_ready_read,
    input  logic                                           i_trk_adm_ready_wb,
    output trk_adm_t                                       o_trk_adm,
    output fence_stamp_t                                   o_trk_adm_stamp,
    input  logic                                           i_trk_rsp_valid,
    output logic                                           o_trk_rsp_ready,
    input  trk_rsp_t                                       i_trk_rsp,
    input  granule_t                                       i_trk_rsp_granule,
    output logic                                           o_trk_rsp_done_valid,
    output trk_id_t                                        o_trk_rsp_done_entry,
    output rsp_seq_t       [ NUM_SLICES-1:0]               o_trk_rsp_cleared,
    // atomic unit and fence engine admission
    output logic                                           o_atm_adm_valid,
    input  logic                                           i_atm_adm_ready,
    output xbar_adm_t                                      o_atm_adm,
    output logic                                           o_fence_adm_valid,
    input  logic                                           i_fence_adm_ready,
    output xbar_adm_t                                      o_fence_adm,
    // atomic results and fence completions
    input  logic                                           i_atm_rsp_valid,
    output logic                                           o_atm_rsp_ready,
    input  srsp_short_t                                    i_atm_rsp,
    input  logic                                           i_fence_rsp_valid,
    output logic                                           o_fence_rsp_ready,
    input  srsp_short_t                                    i_fence_rsp,
    // fence stamps
    input  logic           [NUM_STREAMS-1:0]               i_fence_write_block,
    input  logic           [ NUM_SLICES-1:0]               i_fence_done_valid,
    input  logic           [ NUM_SLICES-1:0][STREAM_W-1:0] i_fence_done_stream,
    output logic           [ NUM_SLICES-1:0]               o_fence_write_valid,
    output fence_stamp_t   [ NUM_SLICES-1:0]               o_fence_write,
    output logic           [ NUM_SLICES-1:0]               o_fence_open_valid,
    output fence_open_t    [ NUM_SLICES-1:0]               o_fence_open,
    output logic                                           o_fence_cancel_valid,
    output fence_stamp_t                                   o_fence_cancel,
    output logic           [ NUM_SLICES-1:0]               o_fence_taken,
    // snoop engine
    input  logic                                           i_snp_msg_valid,
    output logic                                           o_snp_msg_ready,
    input  slice_snp_t                                     i_snp_msg,
    output snp_id_t                                        o_snp_line_lookup_id,
    input  line_id_t                                       i_snp_line_lookup_line,
    output logic                                           o_snp_msg_rsp_valid,
    output slice_snp_rsp_t                                 o_snp_msg_rsp,
    // recall engine
    input  logic                                           i_rcl_msg_valid,
    output logic                                           o_rcl_msg_ready,
    input  slice_snp_t                                     i_rcl_msg,
    output snp_msg_id_t                                    o_rcl_line_lookup_id,
    input  line_id_t                                       i_rcl_line_lookup_line,
    output logic                                           o_rcl_msg_rsp_valid,
    output slice_snp_rsp_t                                 o_rcl_msg_rsp,
    // line buffer
    input  logic                                           i_lb_alloc_ready,
    input  line_id_t                                       i_lb_alloc_line,
    output logic                                           o_lb_alloc,
    output logic                                           o_lb_wr_valid,
    input  logic                                           i_lb_wr_ready,
    output lb_wr_t                                         o_lb_wr,
    output logic                                           o_lb_rd_valid,
    input  logic                                           i_lb_rd_ready,
    output lb_rd_t                                         o_lb_rd,
    input  logic                                           i_lb_rdata_valid,
    input  lb_rdata_t                                      i_lb_rdata,
    output logic                                           o_lb_free_valid,
    output line_id_t                                       o_lb_free_line,
    // errors and events
    output err_event_t                                     o_err,
    output logic                                           o_evt_protocol
);

  // PORT SIGNALS
  logic           [NUM_SLICES-1:0]                    alloc_req;
  logic           [NUM_SLICES-1:0]                    alloc_grant;
  logic           [NUM_SLICES-1:0]                    wb_free_req;
  line_id_t       [NUM_SLICES-1:0]                    wb_free_line;
  logic           [NUM_SLICES-1:0]                    wb_free_grant;
  logic           [NUM_SLICES-1:0]                    wb_wr_req;
  lb_wr_t         [NUM_SLICES-1:0]                    wb_wr;
  logic           [NUM_SLICES-1:0]                    err_rsp_valid;
  logic           [NUM_SLICES-1:0]                    err_rsp_ready;
  logic           [NUM_SLICES-1:0][  SLICE_TXN_W-1:0] err_rsp_txn;
  logic           [NUM_SLICES-1:0]                    err_req;
  err_event_t     [NUM_SLICES-1:0]                    err_event;
  logic           [NUM_SLICES-1:0]                    err_grant;
  logic           [NUM_SLICES-1:0]                    snp_err_req;
  err_event_t     [NUM_SLICES-1:0]                    snp_err_event;
  logic           [NUM_SLICES-1:0]                    snp_err_grant;
  logic           [NUM_SLICES-1:0]                    head_valid;
  req_entry_t     [NUM_SLICES-1:0]                    head;
  logic           [NUM_SLICES-1:0]                    head_pop;
  logic           [NUM_SLICES-1:0]                    atomic_taken;
  logic           [NUM_SLICES-1:0]                    pin_room;
  logic           [NUM_SLICES-1:0]                    stamp_allow;
  logic           [NUM_SLICES-1:0][FENCE_EPOCH_W-1:0] stamp_epoch;
  logic           [NUM_SLICES-1:0]                    err_cancel;
  fence_stamp_t   [NUM_SLICES-1:0]                    err_stamp;

  logic           [NUM_SLICES-1:0]                    short_push;
  logic           [NUM_SLICES-1:0]                    short_ready;
  srsp_short_t    [NUM_SLICES-1:0]                    short_rsp;
  logic           [NUM_SLICES-1:0]                    atm_rsp_here;
  logic           [NUM_SLICES-1:0]                    atm_rsp_room;
  logic           [NUM_SLICES-1:0]                    fence_rsp_here;
  logic           [NUM_SLICES-1:0]                    fence_rsp_room;

  logic           [NUM_SLICES-1:0]                    rsp_push;
  logic           [NUM_SLICES-1:0]                    rsp_ready;
  logic           [NUM_SLICES-1:0]                    rd_req;
  lb_rd_t         [NUM_SLICES-1:0]                    rd;
  logic           [NUM_SLICES-1:0]                    rd_grant;
  logic           [NUM_SLICES-1:0]                    free_req;
  line_id_t       [NUM_SLICES-1:0]                    free_line;
  logic           [NUM_SLICES-1:0]                    free_grant;
  logic           [NUM_SLICES-1:0]                    done_req;
  trk_id_t        [NUM_SLICES-1:0]                    done_entry;
  logic           [NUM_SLICES-1:0]                    done_grant;

  logic           [NUM_SLICES-1:0]                    snp_push;
  logic           [NUM_SLICES-1:0]                    rcl_push;
  logic           [NUM_SLICES-1:0]                    snp_queue_ready;
  logic           [NUM_SLICES-1:0]                    rcl_queue_ready;

  logic           [NUM_SLICES-1:0]                    lookup_req;
  snp_msg_id_t    [NUM_SLICES-1:0]                    lookup_id;
  logic           [NUM_SLICES-1:0]                    snp_lookup_grant;
  logic           [NUM_SLICES-1:0]                    rcl_lookup_grant;
  logic           [NUM_SLICES-1:0]                    line_valid;
  line_id_t       [NUM_SLICES-1:0]                    line;
  logic           [NUM_SLICES-1:0]                    rsp_wr_req;
  lb_wr_t         [NUM_SLICES-1:0]                    rsp_wr;
  logic           [NUM_SLICES-1:0]                    rpt_req;
  slice_snp_rsp_t [NUM_SLICES-1:0]                    rpt;
  logic           [NUM_SLICES-1:0]                    snp_rpt_grant;
  logic           [NUM_SLICES-1:0]                    rcl_rpt_grant;

  logic           [NUM_SLICES-1:0]                    wr_grant_rsp;
  logic           [NUM_SLICES-1:0]                    rsp_accepted;
  logic           [NUM_SLICES-1:0]                    wr_grant_wb;
  logic           [NUM_SLICES-1:0]                    msg_hold;

  // PORTS
  for (genvar port = 0; port < NUM_SLICES; port++) begin : g_port
    rpf_xbar_ingress #(
        .PORT(port)
    ) u_ingress (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_init_done    (i_init_done),
        .i_sreq_valid   (i_sreq_valid[port]),
        .o_sreq_ready   (o_sreq_ready[port]),
        .i_sreq         (i_sreq[port]),
        .o_pin_room     (pin_room[port]),
        .i_allow        (stamp_allow[port]),
        .i_epoch        (stamp_epoch[port]),
        .o_alloc_req    (alloc_req[port]),
        .i_alloc_grant  (alloc_grant[port]),
        .i_alloc_line   (i_lb_alloc_line),
        .o_free_req     (wb_free_req[port]),
        .o_free_line    (wb_free_line[port]),
        .i_free_grant   (wb_free_grant[port]),
        .o_wr_req       (wb_wr_req[port]),
        .o_wr           (wb_wr[port]),
        .i_wr_grant     (wr_grant_wb[port]),
        .o_err_rsp_valid(err_rsp_valid[port]),
        .i_err_rsp_ready(err_rsp_ready[port]),
        .o_err_rsp_txn  (err_rsp_txn[port]),
        .o_err_req      (err_req[port]),
        .o_err_event    (err_event[port]),
        .i_err_grant    (err_grant[port]),
        .o_err_cancel   (err_cancel[port]),
        .o_err_stamp    (err_stamp[port]),
        .o_head_valid   (head_valid[port]),
        .o_head         (head[port]),
        .i_head_pop     (head_pop[port]),
        .i_rsp_accepted (rsp_accepted[port]),
        .o_rsp_cleared  (o_trk_rsp_cleared[port]),
        .i_atomic_taken (atomic_taken[port])
    );

    rpf_xbar_egress u_egress (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_init_done   (i_init_done),
        .i_rsp_valid   (rsp_push[port]),
        .o_rsp_ready   (rsp_ready[port]),
        .i_rsp         (i_trk_rsp),
        .i_rsp_granule (i_trk_rsp_granule),
        .i_short_valid (short_push[port]),
        .o_short_ready (short_ready[port]),
        .i_short       (short_rsp[port]),
        .o_rd_req      (rd_req[port]),
        .o_rd          (rd[port]),
        .i_rd_grant    (rd_grant[port]),
        .i_rdata       (i_lb_rdata),
        .o_free_req    (free_req[port]),
        .o_free_line   (free_line[port]),
        .i_free_grant  (free_grant[port]),
        .o_done_req    (done_req[port]),
        .o_done_entry  (done_entry[port]),
        .i_done_grant  (done_grant[port]),
        .o_rsp_accepted(rsp_accepted[port]),
        .o_srsp_valid  (o_srsp_valid[port]),
        .i_srsp_ready  (i_srsp_ready[port]),
        .o_srsp        (o_srsp[port]),
        .o_fence_taken (o_fence_taken[port]),
        .o_atomic_taken(atomic_taken[port]),
        .i_msg_valid   (o_ssnp_valid[port]),
        .i_msg_granule (o_ssnp[port].granule),
        .o_msg_hold    (msg_hold[port])
    );

    // One-flit responses enter one a cycle, protocol errors first, then
    // fence completions, then atomic results. Every source decides from
    // queue space alone, so the ports' readies never wait on each other.
    assign atm_rsp_here[port] = i_atm_rsp_valid && i_atm_rsp.port == port;
    assign fence_rsp_here[port] = i_fence_rsp_valid && i_fence_rsp.port == port;
    assign err_rsp_ready[port] = short_ready[port];
    assign fence_rsp_room[port] = short_ready[port] && !err_rsp_valid[port];
    assign atm_rsp_room[port] = fence_rsp_room[port] && !fence_rsp_here[port];
    assign short_push[port] = err_rsp_valid[port] || fence_rsp_here[port] && fence_rsp_room[port] ||
        atm_rsp_here[port] && atm_rsp_room[port];

    always_comb begin
      short_rsp[port] = i_atm_rsp;
      if (err_rsp_valid[port]) begin
        short_rsp[port]      = '0;
        short_rsp[port].port = slice_id_t'(port);
        short_rsp[port].op   = SRSP_ERROR;
        short_rsp[port].txn  = err_rsp_txn[port];
      end else if (fence_rsp_here[port]) begin
        short_rsp[port] = i_fence_rsp;
      end
    end

    assign snp_push[port] = i_snp_msg_valid && i_snp_msg.port == port;
    assign rcl_push[port] = i_rcl_msg_valid && i_rcl_msg.port == port;

    rpf_xbar_snp_port #(
        .PORT(port)
    ) u_snp_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_init_done     (i_init_done),
        .i_snp_valid     (snp_push[port] && o_snp_msg_ready),
        .o_snp_ready     (snp_queue_ready[port]),
        .i_snp           (i_snp_msg.msg),
        .i_rcl_valid     (rcl_push[port] && o_rcl_msg_ready),
        .o_rcl_ready     (rcl_queue_ready[port]),
        .i_rcl           (i_rcl_msg.msg),
        .o_ssnp_valid    (o_ssnp_valid[port]),
        .i_ssnp_ready    (i_ssnp_ready[port]),
        .o_ssnp          (o_ssnp[port]),
        .i_msg_hold      (msg_hold[port]),
        .i_ssnp_rsp_valid(i_ssnp_rsp_valid[port]),
        .o_ssnp_rsp_ready(o_ssnp_rsp_ready[port]),
        .i_ssnp_rsp      (i_ssnp_rsp[port]),
        .o_lookup_req    (lookup_req[port]),
        .o_lookup_id     (lookup_id[port]),
        .i_lookup_grant  (snp_lookup_grant[port] || rcl_lookup_grant[port]),
        .i_line_valid    (line_valid[port]),
        .i_line          (line[port]),
        .o_wr_req        (rsp_wr_req[port]),
        .o_wr            (rsp_wr[port]),
        .i_wr_grant      (wr_grant_rsp[port]),
        .o_rpt_req       (rpt_req[port]),
        .o_rpt           (rpt[port]),
        .i_rpt_grant     (snp_rpt_grant[port] || rcl_rpt_grant[port]),
        .o_err_req       (snp_err_req[port]),
        .o_err_event     (snp_err_event[port]),
        .i_err_grant     (snp_err_grant[port])
    );
  end

  // FENCE STAMPS
  rpf_xbar_stamp u_stamp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_offer      (i_sreq_valid & pin_room),
      .i_sreq       (i_sreq),
      .o_allow      (stamp_allow),
      .o_epoch      (stamp_epoch),
      .i_write_block(i_fence_write_block),
      .i_done_valid (i_fence_done_valid),
      .i_done_stream(i_fence_done_stream),
      .o_write_valid(o_fence_write_valid),
      .o_write      (o_fence_write),
      .o_open_valid (o_fence_open_valid),
      .o_open       (o_fence_open)
  );

  // SNOOP MESSAGE ENTRY
  assign o_snp_msg_ready = snp_queue_ready[i_snp_msg.port];
  assign o_rcl_msg_ready = rcl_queue_ready[i_rcl_msg.port];

  // TRACKER RESPONSE ENTRY
  assign o_trk_rsp_ready = rsp_ready[i_trk_rsp.port];

  always_comb begin
    rsp_push = '0;
    rsp_push[i_trk_rsp.port] = i_trk_rsp_valid && o_trk_rsp_ready;
  end

  // ONE-FLIT RESPONSE ENTRY
  assign o_atm_rsp_ready   = atm_rsp_room[i_atm_rsp.port];
  assign o_fence_rsp_ready = fence_rsp_room[i_fence_rsp.port];

  // ADMISSION
  rpf_xbar_admit u_admit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_head_valid        (head_valid),
      .i_head              (head),
      .o_head_pop          (head_pop),
      .o_trk_adm_valid     (o_trk_adm_valid),
      .i_trk_adm_ready_read(i_trk_adm_ready_read),
      .i_trk_adm_ready_wb  (i_trk_adm_ready_wb),
      .o_trk_adm           (o_trk_adm),
      .o_trk_adm_stamp     (o_trk_adm_stamp),
      .o_atm_adm_valid     (o_atm_adm_valid),
      .i_atm_adm_ready     (i_atm_adm_ready),
      .o_atm_adm           (o_atm_adm),
      .o_fence_adm_valid   (o_fence_adm_valid),
      .i_fence_adm_ready   (i_fence_adm_ready),
      .o_fence_adm         (o_fence_adm)
  );

  // LINE BUFFER
  rpf_xbar_lb u_lb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_req     (alloc_req),
      .o_alloc_grant   (alloc_grant),
      .i_lb_alloc_ready(i_lb_alloc_ready),
      .o_lb_alloc      (o_lb_alloc),
      .i_rsp_wr_req    (rsp_wr_req),
      .i_rsp_wr        (rsp_wr),
      .o_rsp_wr_grant  (wr_grant_rsp),
      .i_wb_wr_req     (wb_wr_req),
      .i_wb_wr         (wb_wr),
      .o_wb_wr_grant   (wr_grant_wb),
      .o_lb_wr_valid   (o_lb_wr_valid),
      .i_lb_wr_ready   (i_lb_wr_ready),
      .o_lb_wr         (o_lb_wr),
      .i_rd_req        (rd_req),
      .i_rd            (rd),
      .o_rd_grant      (rd_grant),
      .o_lb_rd_valid   (o_lb_rd_valid),
      .i_lb_rd_ready   (i_lb_rd_ready),
      .o_lb_rd         (o_lb_rd),
      .i_lb_rdata_valid(i_lb_rdata_valid),
      .i_wb_free_req   (wb_free_req),
      .i_wb_free_line  (wb_free_line),
      .o_wb_free_grant (wb_free_grant),
      .i_free_req      (free_req),
      .i_free_line     (free_line),
      .o_free_grant    (free_grant),
      .o_lb_free_valid (o_lb_free_valid),
      .o_lb_free_line  (o_lb_free_line)
  );

  // REPORTS
  rpf_xbar_report u_report (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_done_req            (done_req),
      .i_done_entry          (done_entry),
      .o_done_grant          (done_grant),
      .o_trk_rsp_done_valid  (o_trk_rsp_done_valid),
      .o_trk_rsp_done_entry  (o_trk_rsp_done_entry),
      .i_err_req             (err_req),
      .i_err_event           (err_event),
      .o_err_grant           (err_grant),
      .i_err_cancel          (err_cancel),
      .i_err_stamp           (err_stamp),
      .i_snp_err_req         (snp_err_req),
      .i_snp_err_event       (snp_err_event),
      .o_snp_err_grant       (snp_err_grant),
      .o_err                 (o_err),
      .o_evt_protocol        (o_evt_protocol),
      .o_fence_cancel_valid  (o_fence_cancel_valid),
      .o_fence_cancel        (o_fence_cancel),
      .i_lookup_req          (lookup_req),
      .i_lookup_id           (lookup_id),
      .o_snp_lookup_grant    (snp_lookup_grant),
      .o_rcl_lookup_grant    (rcl_lookup_grant),
      .o_snp_line_lookup_id  (o_snp_line_lookup_id),
      .i_snp_line_lookup_line(i_snp_line_lookup_line),
      .o_rcl_line_lookup_id  (o_rcl_line_lookup_id),
      .i_rcl_line_lookup_line(i_rcl_line_lookup_line),
      .o_line_valid          (line_valid),
      .o_line                (line),
      .i_rpt_req             (rpt_req),
      .i_rpt                 (rpt),
      .o_snp_rpt_grant       (snp_rpt_grant),
      .o_rcl_rpt_grant       (rcl_rpt_grant),
      .o_snp_msg_rsp_valid   (o_snp_msg_rsp_valid),
      .o_snp_msg_rsp         (o_snp_msg_rsp),
      .o_rcl_msg_rsp_valid   (o_rcl_msg_rsp_valid),
      .o_rcl_msg_rsp         (o_rcl_msg_rsp)
  );

  // ASSERTIONS
  trk_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_rsp_valid && !o_trk_rsp_ready |=> i_trk_rsp_valid && $stable(
      i_trk_rsp
  ));

  snp_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_msg_valid && !o_snp_msg_ready |=> i_snp_msg_valid && $stable(
      i_snp_msg
  ));

  rcl_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcl_msg_valid && !o_rcl_msg_ready |=> i_rcl_msg_valid && $stable(
      i_rcl_msg
  ));

  snp_msg_is_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_msg_valid |-> !msg_is_recall(
      i_snp_msg.msg.id
  ));

  atm_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_atm_rsp_valid && !o_atm_rsp_ready |=> i_atm_rsp_valid && $stable(
      i_atm_rsp
  ));

  fence_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fence_rsp_valid && !o_fence_rsp_ready |=> i_fence_rsp_valid && $stable(
      i_fence_rsp
  ));

  atm_rsp_is_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_atm_rsp_valid |-> i_atm_rsp.op == SRSP_ATOMIC);

  fence_rsp_is_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fence_rsp_valid |-> i_fence_rsp.op == SRSP_FENCE && i_fence_rsp.data == '0 &&
        !i_fence_rsp.poison);

  rcl_msg_is_recall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rcl_msg_valid |-> msg_is_recall(
      i_rcl_msg.msg.id
  ) && i_rcl_msg.msg.op == SSNP_RECALL);


endmodule
