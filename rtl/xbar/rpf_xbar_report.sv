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
  logic                          err_any;
  logic       [       SLICE_W:0] err_idx;
  logic       [2*NUM_SLICES-1:0] err_all_grant;
  err_event_t [2*NUM_SLICES-1:0] err_all_event;
  err_event_t                    err_r;

  assign err_all_event = {i_snp_err_event, i_err_event};

  rpf_rr_arb #(
      .N(2 * NUM_SLICES)
  ) u_err_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({i_snp_err_req, i_err_req}),
      .i_advance    (err_any),
      .o_grant      (err_all_grant),
      .o_grant_idx  (err_idx),
      .o_grant_valid(err_any)
  );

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

endmodule
