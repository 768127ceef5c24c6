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
    output logic                                           o_trk_rsp_done_valid,
    output trk_id_t                                        o_trk_rsp_done_entry,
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
  logic           [NUM_SLICES-1:0]                    wr_grant_wb;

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
        .i_atomic_taken (atomic_taken[port])
    );

    rpf_xbar_egress u_egress (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_init_done   (i_init_done),
        .i_rsp_valid   (rsp_push[port]),
        .o_rsp_ready   (rsp_ready[port]),
        .i_rsp         (i_trk_rsp),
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
        .o_srsp_valid  (o_srsp_valid[port]),
        .i_srsp_ready  (i_srsp_ready[port]),
        .o_srsp        (o_srsp[port]),
        .o_fence_taken (o_fence_taken[port]),
        .o_atomic_taken(atomic_taken[port])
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
        dest_req[dest][port] = head_valid[port] && head[port].dest == adm_dest_e'(dest);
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
    head_pop = '0;
    head_pop[adm_idx] = adm_any;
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
  assign trk_head = dest_first[DEST_WB] ? head[cand_idx[DEST_WB]] : head[cand_idx[DEST_READ]];

  assign o_trk_adm_valid = dest_first[DEST_READ] || dest_first[DEST_WB];
  assign o_trk_adm.port = trk_head.req.port;
  assign o_trk_adm.op = trk_head.req.op;
  assign o_trk_adm.txn = trk_head.req.txn;
  assign o_trk_adm.granule = granule_of(trk_head.req.addr);
  assign o_trk_adm.wb_line = trk_head.wb_line;
  assign o_trk_adm_stamp = trk_head.req.stamp;

  assign o_atm_adm_valid = dest_first[DEST_ATOMIC];
  assign o_atm_adm = head[cand_idx[DEST_ATOMIC]].req;
  assign o_fence_adm_valid = dest_first[DEST_FENCE];
  assign o_fence_adm = head[cand_idx[DEST_FENCE]].req;

  // WRITEBACK LINES
  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_alloc_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (alloc_req & {NUM_SLICES{i_lb_alloc_ready}}),
      .i_advance    (o_lb_alloc),
      .o_grant      (alloc_grant),
      // Every port sees the same offered line, so the index is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_grant_idx  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_valid(o_lb_alloc)
  );

  // LINE BUFFER WRITE
  // Snoop-response data goes ahead of writeback data. A transfer that the
  // line buffer stalls locks the port to its source, so the payload holds.
  logic                  wr_lock_r;
  logic                  wr_lock_rsp_r;  // locked source is a snoop response
  logic [   SLICE_W-1:0] wr_lock_port_r;
  logic [NUM_SLICES-1:0] wr_req_rsp;
  logic [NUM_SLICES-1:0] wr_req_wb;
  logic [NUM_SLICES-1:0] wr_sel_rsp;
  logic [NUM_SLICES-1:0] wr_sel_wb;
  logic [   SLICE_W-1:0] wr_idx_rsp;
  logic [   SLICE_W-1:0] wr_idx_wb;
  logic                  wr_any_rsp;
  logic                  wr_any_wb;
  logic                  wr_take_rsp;
  logic                  wr_done;

  always_comb begin
    wr_req_rsp = rsp_wr_req;
    wr_req_wb  = wb_wr_req;
    if (wr_lock_r) begin
      wr_req_rsp = '0;
      wr_req_wb  = '0;
      if (wr_lock_rsp_r) begin
        wr_req_rsp[wr_lock_port_r] = 1'b1;
      end else begin
        wr_req_wb[wr_lock_port_r] = 1'b1;
      end
    end
  end

  assign wr_take_rsp = wr_any_rsp;
  assign o_lb_wr_valid = wr_any_rsp || wr_any_wb;
  assign o_lb_wr = wr_take_rsp ? rsp_wr[wr_idx_rsp] : wb_wr[wr_idx_wb];
  assign wr_done = o_lb_wr_valid && i_lb_wr_ready;

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_wr_rsp_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_req_rsp),
      .i_advance    (wr_done && wr_take_rsp),
      .o_grant      (wr_sel_rsp),
      .o_grant_idx  (wr_idx_rsp),
      .o_grant_valid(wr_any_rsp)
  );

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_wr_wb_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_req_wb),
      .i_advance    (wr_done && !wr_take_rsp),
      .o_grant      (wr_sel_wb),
      .o_grant_idx  (wr_idx_wb),
      .o_grant_valid(wr_any_wb)
  );

  assign wr_grant_rsp = wr_sel_rsp & {NUM_SLICES{wr_done}};
  assign wr_grant_wb  = wr_sel_wb & {NUM_SLICES{wr_done && !wr_take_rsp}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_lock_r <= 1'b0;
    end else begin
      wr_lock_r <= o_lb_wr_valid && !i_lb_wr_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_lock_rsp_r  <= wr_take_rsp;
    wr_lock_port_r <= wr_take_rsp ? wr_idx_rsp : wr_idx_wb;
  end

  // LINE BUFFER READ
  logic                  rd_lock_r;
  logic [   SLICE_W-1:0] rd_lock_port_r;
  logic [NUM_SLICES-1:0] rd_req_masked;
  logic [NUM_SLICES-1:0] rd_sel;
  logic [   SLICE_W-1:0] rd_idx;

  always_comb begin
    rd_req_masked = rd_req;
    if (rd_lock_r) begin
      rd_req_masked = '0;
      rd_req_masked[rd_lock_port_r] = 1'b1;
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_rd_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rd_req_masked),
      .i_advance    (o_lb_rd_valid && i_lb_rd_ready),
      .o_grant      (rd_sel),
      .o_grant_idx  (rd_idx),
      .o_grant_valid(o_lb_rd_valid)
  );

  assign o_lb_rd  = rd[rd_idx];
  assign rd_grant = rd_sel & {NUM_SLICES{i_lb_rd_ready}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lock_r <= 1'b0;
    end else begin
      rd_lock_r <= o_lb_rd_valid && !i_lb_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_lock_port_r <= rd_idx;
  end

  // LINE FREE
  // Fill lines after their last read, and lines of broken writebacks.
  logic                        free_any;
  logic     [       SLICE_W:0] free_idx;
  logic     [2*NUM_SLICES-1:0] free_all_grant;
  line_id_t [2*NUM_SLICES-1:0] free_all_line;
  logic                        free_valid_r;
  line_id_t                    free_line_r;

  assign free_all_line = {wb_free_line, free_line};

  rpf_rr_arb #(
      .N(2 * NUM_SLICES)
  ) u_free_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({wb_free_req, free_req}),
      .i_advance    (free_any),
      .o_grant      (free_all_grant),
      .o_grant_idx  (free_idx),
      .o_grant_valid(free_any)
  );

  assign {wb_free_grant, free_grant} = free_all_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= free_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_any) begin
      free_line_r <= free_all_line[free_idx];
    end
  end

  assign o_lb_free_valid = free_valid_r;
  assign o_lb_free_line  = free_line_r;

  // DONE REPORTS
  logic                  done_any;
  logic    [SLICE_W-1:0] done_idx;
  logic                  done_valid_r;
  trk_id_t               done_entry_r;

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_done_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (done_req),
      .i_advance    (done_any),
      .o_grant      (done_grant),
      .o_grant_idx  (done_idx),
      .o_grant_valid(done_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= done_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_any) begin
      done_entry_r <= done_entry[done_idx];
    end
  end

  assign o_trk_rsp_done_valid = done_valid_r;
  assign o_trk_rsp_done_entry = done_entry_r;

  // PROTOCOL AND POISON EVENTS
  logic                          err_any;
  logic       [       SLICE_W:0] err_idx;
  logic       [2*NUM_SLICES-1:0] err_all_grant;
  err_event_t [2*NUM_SLICES-1:0] err_all_event;
  err_event_t                    err_r;

  assign err_all_event = {snp_err_event, err_event};

  rpf_rr_arb #(
      .N(2 * NUM_SLICES)
  ) u_err_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({snp_err_req, err_req}),
      .i_advance    (err_any),
      .o_grant      (err_all_grant),
      .o_grant_idx  (err_idx),
      .o_grant_valid(err_any)
  );

  assign {snp_err_grant, err_grant} = err_all_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= err_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r.err      <= err_all_event[err_idx].err;
      err_r.unit     <= err_all_event[err_idx].unit;
      err_r.addr     <= err_all_event[err_idx].addr;
      err_r.syndrome <= err_all_event[err_idx].syndrome;
      err_r.set      <= err_all_event[err_idx].set;
      err_r.way      <= err_all_event[err_idx].way;
    end
  end

  assign o_err = err_r;
  assign o_evt_protocol = err_r.valid && err_r.err == ERR_PROTOCOL;

  // A withdrawn write leaves its epoch when its error event is reported.
  logic         cancel_valid_r;
  fence_stamp_t cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_valid_r <= 1'b0;
    end else begin
      cancel_valid_r <= |(err_grant & err_cancel);
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      cancel_r <= err_stamp[err_idx[SLICE_W-1:0]];
    end
  end

  assign o_fence_cancel_valid = cancel_valid_r;
  assign o_fence_cancel = cancel_r;

  // LINE LOOKUPS
  // The answer comes back combinationally from the owner, so the id is
  // driven from a register and the answer goes to the port that asked.
  logic        [NUM_SLICES-1:0] lookup_req_snp;
  logic        [NUM_SLICES-1:0] lookup_req_rcl;
  logic                         snp_lookup_any;
  logic                         rcl_lookup_any;
  logic        [   SLICE_W-1:0] snp_lookup_idx;
  logic        [   SLICE_W-1:0] rcl_lookup_idx;
  logic                         snp_lookup_valid_r;
  logic                         rcl_lookup_valid_r;
  logic        [   SLICE_W-1:0] snp_lookup_port_r;
  logic        [   SLICE_W-1:0] rcl_lookup_port_r;
  snp_id_t                      snp_lookup_id_r;
  snp_msg_id_t                  rcl_lookup_id_r;

  always_comb begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      lookup_req_snp[port] = lookup_req[port] && !msg_is_recall(lookup_id[port]);
      lookup_req_rcl[port] = lookup_req[port] && msg_is_recall(lookup_id[port]);
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_snp_lookup_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (lookup_req_snp),
      .i_advance    (snp_lookup_any),
      .o_grant      (snp_lookup_grant),
      .o_grant_idx  (snp_lookup_idx),
      .o_grant_valid(snp_lookup_any)
  );

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_rcl_lookup_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (lookup_req_rcl),
      .i_advance    (rcl_lookup_any),
      .o_grant      (rcl_lookup_grant),
      .o_grant_idx  (rcl_lookup_idx),
      .o_grant_valid(rcl_lookup_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_lookup_valid_r <= 1'b0;
      rcl_lookup_valid_r <= 1'b0;
    end else begin
      snp_lookup_valid_r <= snp_lookup_any;
      rcl_lookup_valid_r <= rcl_lookup_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_lookup_any) begin
      snp_lookup_port_r <= snp_lookup_idx;
      snp_lookup_id_r   <= lookup_id[snp_lookup_idx][SNP_ID_W-1:0];
    end
    if (rcl_lookup_any) begin
      rcl_lookup_port_r <= rcl_lookup_idx;
      rcl_lookup_id_r   <= lookup_id[rcl_lookup_idx];
    end
  end

  assign o_snp_line_lookup_id = snp_lookup_id_r;
  assign o_rcl_line_lookup_id = rcl_lookup_id_r;

  always_comb begin
    line_valid = '0;
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      line[port] = rcl_lookup_valid_r && rcl_lookup_port_r == SLICE_W'(port) ?
          i_rcl_line_lookup_line : i_snp_line_lookup_line;
    end
    if (snp_lookup_valid_r) begin
      line_valid[snp_lookup_port_r] = 1'b1;
    end
    if (rcl_lookup_valid_r) begin
      line_valid[rcl_lookup_port_r] = 1'b1;
    end
  end

  // ENGINE REPORTS
  logic           [NUM_SLICES-1:0] rpt_req_snp;
  logic           [NUM_SLICES-1:0] rpt_req_rcl;
  logic                            snp_rpt_any;
  logic                            rcl_rpt_any;
  logic           [   SLICE_W-1:0] snp_rpt_idx;
  logic           [   SLICE_W-1:0] rcl_rpt_idx;
  logic                            snp_rpt_valid_r;
  logic                            rcl_rpt_valid_r;
  slice_snp_rsp_t                  snp_rpt_r;
  slice_snp_rsp_t                  rcl_rpt_r;

  always_comb begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      rpt_req_snp[port] = rpt_req[port] && !msg_is_recall(rpt[port].id);
      rpt_req_rcl[port] = rpt_req[port] && msg_is_recall(rpt[port].id);
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_snp_rpt_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rpt_req_snp),
      .i_advance    (snp_rpt_any),
      .o_grant      (snp_rpt_grant),
      .o_grant_idx  (snp_rpt_idx),
      .o_grant_valid(snp_rpt_any)
  );

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_rcl_rpt_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rpt_req_rcl),
      .i_advance    (rcl_rpt_any),
      .o_grant      (rcl_rpt_grant),
      .o_grant_idx  (rcl_rpt_idx),
      .o_grant_valid(rcl_rpt_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_rpt_valid_r <= 1'b0;
      rcl_rpt_valid_r <= 1'b0;
    end else begin
      snp_rpt_valid_r <= snp_rpt_any;
      rcl_rpt_valid_r <= rcl_rpt_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_rpt_any) begin
      snp_rpt_r <= rpt[snp_rpt_idx];
    end
    if (rcl_rpt_any) begin
      rcl_rpt_r <= rpt[rcl_rpt_idx];
    end
  end

  assign o_snp_msg_rsp_valid = snp_rpt_valid_r;
  assign o_snp_msg_rsp = snp_rpt_r;
  assign o_rcl_msg_rsp_valid = rcl_rpt_valid_r;
  assign o_rcl_msg_rsp = rcl_rpt_r;

  // ASSERTIONS
  logic rd_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= o_lb_rd_valid && i_lb_rd_ready;
    end
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_pop));

  alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> i_lb_alloc_ready);

  lb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

  lb_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_rd_valid && !i_lb_rd_ready |=> o_lb_rd_valid && $stable(
      o_lb_rd
  ));

  lb_rdata_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_rdata_valid == rd_pending_r);

  wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({wr_grant_rsp, wr_grant_wb}));

  rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant));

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
