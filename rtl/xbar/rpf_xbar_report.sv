// Reports of the crossbar ports: done reports, error events, line lookups and engine reports
module rpf_xbar_report
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // done reports to the tracker
    input  logic           [NUM_SLICES-1:0] i_done_req,
    input  trk_id_t        [NUM_SLICES-1:0] i_done_entry,
    output logic           [NUM_SLICES-1:0] o_done_grant,
    output logic                            o_trk_rsp_done_valid,
    output trk_id_t                         o_trk_rsp_done_entry,
    // protocol and poison events
    input  logic           [NUM_SLICES-1:0] i_err_req,
    input  err_event_t     [NUM_SLICES-1:0] i_err_event,
    output logic           [NUM_SLICES-1:0] o_err_grant,
    input  logic           [NUM_SLICES-1:0] i_err_cancel,
    input  fence_stamp_t   [NUM_SLICES-1:0] i_err_stamp,
    input  logic           [NUM_SLICES-1:0] i_snp_err_req,
    input  err_event_t     [NUM_SLICES-1:0] i_snp_err_event,
    output logic           [NUM_SLICES-1:0] o_snp_err_grant,
    output err_event_t                      o_err,
    output logic                            o_evt_protocol,
    output logic                            o_fence_cancel_valid,
    output fence_stamp_t                    o_fence_cancel,
    // line lookups
    input  logic           [NUM_SLICES-1:0] i_lookup_req,
    input  snp_msg_id_t    [NUM_SLICES-1:0] i_lookup_id,
    output logic           [NUM_SLICES-1:0] o_snp_lookup_grant,
    output logic           [NUM_SLICES-1:0] o_rcl_lookup_grant,
    output snp_id_t                         o_snp_line_lookup_id,
    input  line_id_t                        i_snp_line_lookup_line,
    output snp_msg_id_t                     o_rcl_line_lookup_id,
    input  line_id_t                        i_rcl_line_lookup_line,
    output logic           [NUM_SLICES-1:0] o_line_valid,
    output line_id_t       [NUM_SLICES-1:0] o_line,
    // engine reports
    input  logic           [NUM_SLICES-1:0] i_rpt_req,
    input  slice_snp_rsp_t [NUM_SLICES-1:0] i_rpt,
    output logic           [NUM_SLICES-1:0] o_snp_rpt_grant,
    output logic           [NUM_SLICES-1:0] o_rcl_rpt_grant,
    output logic                            o_snp_msg_rsp_valid,
    output slice_snp_rsp_t                  o_snp_msg_rsp,
    output logic                            o_rcl_msg_rsp_valid,
    output slice_snp_rsp_t                  o_rcl_msg_rsp
);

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
      .i_req        (i_done_req),
      .i_advance    (done_any),
      .o_grant      (o_done_grant),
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
      done_entry_r <= i_done_entry[done_idx];
    end
  end

  assign o_trk_rsp_done_valid = done_valid_r;
  assign o_trk_rsp_done_entry = done_entry_r;

  // PROTOCOL AND POISON EVENTS
  // The first-error registers take the first event that reaches them, so the events go out
  // oldest first, and events that arrived in one cycle go by type, then slice port. The
  // ingress port and the snoop port of one slice tie, and the ingress port goes first.
  localparam int unsigned NUM_ERR_PORTS = 2 * NUM_SLICES;
  localparam int unsigned ERR_IDX_W = $clog2(NUM_ERR_PORTS);
  localparam int unsigned ERR_RANK_W = 1 + $bits(way_t);

  logic       [NUM_ERR_PORTS-1:0]                    err_req;
  err_event_t [NUM_ERR_PORTS-1:0]                    err_all_event;
  logic       [NUM_ERR_PORTS-1:0][   ERR_RANK_W-1:0] err_rank;
  logic       [NUM_ERR_PORTS-1:0]                    err_held_r;  // waited since an earlier cycle
  logic       [NUM_ERR_PORTS-1:0]                    err_new;
  logic       [NUM_ERR_PORTS-1:0][NUM_ERR_PORTS-1:0] err_older_r;  // row older than column
  logic       [NUM_ERR_PORTS-1:0][NUM_ERR_PORTS-1:0] err_before;
  logic       [NUM_ERR_PORTS-1:0]                    err_all_grant;
  logic                                              err_any;
  logic       [    ERR_IDX_W-1:0]                    err_idx;
  err_event_t                                        err_pick;
  err_event_t                                        err_r;

  assign err_req = {i_snp_err_req, i_err_req};
  assign err_all_event = {i_snp_err_event, i_err_event};

  // Slice protocol errors (type 8) rank ahead of poison (type 10), and the ports report no
  // other type.
  always_comb begin
    for (int unsigned source = 0; source < NUM_ERR_PORTS; source++) begin
      err_rank[source] = {err_all_event[source].err == ERR_POISON, err_all_event[source].way};
      err_new[source]  = err_req[source] && !err_held_r[source];
    end
  end

  // AGE ORDER
  always_comb begin
    for (int unsigned row = 0; row < NUM_ERR_PORTS; row++) begin
      for (int unsigned column = 0; column < NUM_ERR_PORTS; column++) begin
        if (row == column) begin
          err_before[row][column] = 1'b0;
        end else if (err_new[row] && err_new[column]) begin
          err_before[row][column] = err_rank[row] < err_rank[column] ||
              (err_rank[row] == err_rank[column] && row < column);
        end else if (err_new[row] || err_new[column]) begin
          err_before[row][column] = err_new[column];
        end else if (row < column) begin
          err_before[row][column] = err_older_r[row][column];
        end else begin
          err_before[row][column] = !err_older_r[column][row];
        end
      end
    end
  end

  // Only the upper triangle is kept, and the lower one is its complement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_held_r <= '0;
      for (int unsigned row = 0; row < NUM_ERR_PORTS; row++) begin
        for (int unsigned column = 0; column < NUM_ERR_PORTS; column++) begin
          err_older_r[row][column] <= row < column;
        end
      end
    end else begin
      err_held_r <= err_req & ~err_all_grant;
      for (int unsigned row = 0; row < NUM_ERR_PORTS; row++) begin
        for (int unsigned column = 0; column < NUM_ERR_PORTS; column++) begin
          err_older_r[row][column] <= row < column && err_before[row][column];
        end
      end
    end
  end

  // GRANT
  always_comb begin
    err_idx  = '0;
    err_pick = '0;
    for (int unsigned source = 0; source < NUM_ERR_PORTS; source++) begin
      err_all_grant[source] = err_req[source];
      for (int unsigned other = 0; other < NUM_ERR_PORTS; other++) begin
        if (err_req[other] && err_before[other][source]) begin
          err_all_grant[source] = 1'b0;
        end
      end
      if (err_all_grant[source]) begin
        err_idx  = err_idx | ERR_IDX_W'(source);
        err_pick = err_pick | err_all_event[source];
      end
    end
  end

  assign err_any = |err_req;
  assign {o_snp_err_grant, o_err_grant} = err_all_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= err_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r.err      <= err_pick.err;
      err_r.unit     <= err_pick.unit;
      err_r.addr     <= err_pick.addr;
      err_r.syndrome <= err_pick.syndrome;
      err_r.set      <= err_pick.set;
      err_r.way      <= err_pick.way;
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
      cancel_valid_r <= |(o_err_grant & i_err_cancel);
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      cancel_r <= i_err_stamp[err_idx[SLICE_W-1:0]];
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
      lookup_req_snp[port] = i_lookup_req[port] && !msg_is_recall(i_lookup_id[port]);
      lookup_req_rcl[port] = i_lookup_req[port] && msg_is_recall(i_lookup_id[port]);
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_snp_lookup_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (lookup_req_snp),
      .i_advance    (snp_lookup_any),
      .o_grant      (o_snp_lookup_grant),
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
      .o_grant      (o_rcl_lookup_grant),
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
      snp_lookup_id_r   <= i_lookup_id[snp_lookup_idx][SNP_ID_W-1:0];
    end
    if (rcl_lookup_any) begin
      rcl_lookup_port_r <= rcl_lookup_idx;
      rcl_lookup_id_r   <= i_lookup_id[rcl_lookup_idx];
    end
  end

  assign o_snp_line_lookup_id = snp_lookup_id_r;
  assign o_rcl_line_lookup_id = rcl_lookup_id_r;

  always_comb begin
    o_line_valid = '0;
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      o_line[port] = rcl_lookup_valid_r && rcl_lookup_port_r == SLICE_W'(port) ?
          i_rcl_line_lookup_line : i_snp_line_lookup_line;
    end
    if (snp_lookup_valid_r) begin
      o_line_valid[snp_lookup_port_r] = 1'b1;
    end
    if (rcl_lookup_valid_r) begin
      o_line_valid[rcl_lookup_port_r] = 1'b1;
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
      rpt_req_snp[port] = i_rpt_req[port] && !msg_is_recall(i_rpt[port].id);
      rpt_req_rcl[port] = i_rpt_req[port] && msg_is_recall(i_rpt[port].id);
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_snp_rpt_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rpt_req_snp),
      .i_advance    (snp_rpt_any),
      .o_grant      (o_snp_rpt_grant),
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
      .o_grant      (o_rcl_rpt_grant),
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
      snp_rpt_r <= i_rpt[snp_rpt_idx];
    end
    if (rcl_rpt_any) begin
      rcl_rpt_r <= i_rpt[rcl_rpt_idx];
    end
  end

  assign o_snp_msg_rsp_valid = snp_rpt_valid_r;
  assign o_snp_msg_rsp = snp_rpt_r;
  assign o_rcl_msg_rsp_valid = rcl_rpt_valid_r;
  assign o_rcl_msg_rsp = rcl_rpt_r;

  // ASSERTIONS
  a_err_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(err_all_grant));

  a_err_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_any == (|err_all_grant));

  a_err_held_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_held_r & ~err_req) == '0);

  a_err_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(err_held_r & err_req) |-> |(err_held_r & err_all_grant));

  for (genvar source = 0; source < NUM_ERR_PORTS; source++) begin : g_err_type
    a_err_type_ranked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        err_req[source] |-> err_all_event[source].err inside {ERR_PROTOCOL, ERR_POISON});
  end

endmodule
