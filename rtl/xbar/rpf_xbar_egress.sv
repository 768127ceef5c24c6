// Response egress of one slice port
module rpf_xbar_egress
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_init_done,
    // tracker responses for this port
    input  logic        i_rsp_valid,
    output logic        o_rsp_ready,
    input  trk_rsp_t    i_rsp,
    input  granule_t    i_rsp_granule,
    // one-flit responses: protocol errors, atomic results, fence completions
    input  logic        i_short_valid,
    output logic        o_short_ready,
    input  srsp_short_t i_short,
    // line buffer read, data in the next cycle
    output logic        o_rd_req,
    output lb_rd_t      o_rd,
    input  logic        i_rd_grant,
    input  lb_rdata_t   i_rdata,
    // line free
    output logic        o_free_req,
    output line_id_t    o_free_line,
    input  logic        i_free_grant,
    // done report
    output logic        o_done_req,
    output trk_id_t     o_done_entry,
    input  logic        i_done_grant,
    output logic        o_rsp_accepted,  // last flit of a tracked response taken by the slice
    // slice response channel
    output logic        o_srsp_valid,
    input  logic        i_srsp_ready,
    output srsp_t       o_srsp,
    output logic        o_fence_taken,
    output logic        o_atomic_taken,
    // snoop or recall message at this port's pins, valid or about to be
    input  logic        i_msg_valid,
    input  granule_t    i_msg_granule,
    output logic        o_msg_hold
);

  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // SOURCE QUEUES
  logic        rsp_valid;
  logic        rsp_pop;
  // The port fields have already routed the responses here.
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_entry_t  rsp_entry;
  trk_rsp_t    rsp_head;
  srsp_short_t short_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        short_valid;
  logic        short_pop;

  rpf_fifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(RSP_QUEUE_DEPTH)
  ) u_rsp_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rsp_valid),
      .o_push_ready(o_rsp_ready),
      .i_push_data ({i_rsp, i_rsp_granule}),
      .o_pop_valid (rsp_valid),
      .i_pop_ready (rsp_pop),
      .o_pop_data  (rsp_entry),
      // Only the head is looked at.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  rpf_fifo #(
      .WIDTH($bits(srsp_short_t)),
      .DEPTH(SHORT_QUEUE_DEPTH)
  ) u_short_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_short_valid),
      .o_push_ready(o_short_ready),
      .i_push_data (i_short),
      .o_pop_valid (short_valid),
      .i_pop_ready (short_pop),
      .o_pop_data  (short_head),
      // Only the head is looked at.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rsp_head = rsp_entry.rsp;

  // SEQUENCER STATE
  logic                        second_beat_r;  // beat 1 of a data response is next
  logic                        second_beat_nxt;
  logic                        read_wait_r;  // read asked last cycle and not granted
  logic                        prefer_short_r;
  logic                        prefer_short_nxt;
  logic                        free_pending_r;
  logic                        free_pending_nxt;
  line_id_t                    free_line_r;

  // BEAT STAGE
  logic                        stage_valid_r;
  logic                        stage_read_r;  // data comes from the line buffer this cycle
  logic                        stage_poison_r;
  out_beat_t                   stage_r;
  out_beat_t                   stage_nxt;

  // OUTPUT BEATS
  logic                        out_valid;
  logic                        out_pop;
  logic                        out_push_ready;
  out_beat_t                   out_head;
  out_beat_t                   out_push;
  logic      [OUT_COUNT_W-1:0] out_count;
  logic                        out_space;

  // DONE REPORTS
  logic                        done_push_ready;
  logic                        done_push;

  // MESSAGE CHOICE
  logic                        pick_short;
  logic                        pick_rsp;
  logic                        data_msg;
  logic                        last_beat;
  logic                        needs_read;
  logic                        frees_line;
  logic                        rsp_go;
  logic                        issue_rsp;
  logic                        issue_short;

  // A read that has been asked for keeps its message, so the request to
  // the shared read port stays up until it is granted.
  assign pick_short = !second_beat_r && !read_wait_r && short_valid &&
      (!rsp_valid || prefer_short_r);
  assign pick_rsp = !pick_short && rsp_valid;

  assign data_msg = rsp_head.op == SRSP_DATA;
  assign last_beat = !data_msg || second_beat_r;
  assign needs_read = data_msg && !rsp_head.poison_all;
  assign frees_line = data_msg && second_beat_r && rsp_head.free_line;

  // Space counts the beat in the stage, so a granted read always finds room.
  assign out_space = (OUT_COUNT_W'(stage_valid_r) + out_count) < OUT_COUNT_W'(OUT_DEPTH);

  assign rsp_go = pick_rsp && out_space && !(frees_line && free_pending_r);
  assign o_rd_req = rsp_go && needs_read;
  assign o_rd.line = rsp_head.line;
  assign o_rd.beat = second_beat_r;
  assign issue_rsp = rsp_go && (!needs_read || i_rd_grant);
  assign issue_short = pick_short && out_space;

  assign rsp_pop = issue_rsp && last_beat;
  assign short_pop = issue_short;

  always_comb begin
    second_beat_nxt  = second_beat_r;
    prefer_short_nxt = prefer_short_r;
    free_pending_nxt = free_pending_r;
    if (issue_rsp) begin
      second_beat_nxt = data_msg && !second_beat_r;
    end
    if (issue_rsp && last_beat) begin
      prefer_short_nxt = 1'b1;
    end else if (issue_short) begin
      prefer_short_nxt = 1'b0;
    end
    if (issue_rsp && frees_line) begin
      free_pending_nxt = 1'b1;
    end else if (i_free_grant) begin
      free_pending_nxt = 1'b0;
    end
  end

  always_comb begin
    stage_nxt = '0;
    if (issue_short) begin
      stage_nxt.rsp.op         = short_head.op;
      stage_nxt.rsp.txn        = short_head.txn;
      stage_nxt.rsp.last       = 1'b1;
      stage_nxt.rsp.data[63:0] = short_head.data;
      stage_nxt.rsp.poison[0]  = short_head.poison;
    end else begin
      stage_nxt.rsp.op    = rsp_head.op;
      stage_nxt.rsp.txn   = rsp_head.txn;
      stage_nxt.rsp.state = rsp_head.state;
      stage_nxt.rsp.beat  = second_beat_r;
      stage_nxt.rsp.last  = last_beat;
      stage_nxt.tracked   = last_beat;
      stage_nxt.entry     = rsp_head.entry;
      stage_nxt.ordered   = rsp_head.op inside {SRSP_DATA, SRSP_COMP, SRSP_WB_COMP};
      stage_nxt.granule   = rsp_entry.granule;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_rsp || issue_short) begin
      stage_r        <= stage_nxt;
      stage_read_r   <= issue_rsp && needs_read;
      stage_poison_r <= issue_rsp && data_msg && rsp_head.poison_all;
    end
    if (issue_rsp && frees_line) begin
      free_line_r <= rsp_head.line;
    end
  end

  // BEAT DATA
  always_comb begin
    out_push = stage_r;
    if (stage_read_r) begin
      out_push.rsp.data   = i_rdata.data;
      out_push.rsp.poison = i_rdata.poison;
    end else if (stage_poison_r) begin
      out_push.rsp.poison = '1;
    end
  end

  rpf_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stage_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (out_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_head),
      .o_count     (out_count)
  );

  // MESSAGE ORDER
  // A response and a message for one granule are never valid at the port together, so the slice
  // always sees which came first. Neither can be withdrawn once shown, so the one already shown
  // keeps the port, and the message wins when both would appear in the same cycle. A data
  // response stays open from its first beat shown to its last beat taken, gap included.
  logic     same_granule;
  logic     open_r;
  logic     open_nxt;
  granule_t open_granule_r;

  assign same_granule = out_head.ordered && (out_head.granule == i_msg_granule);
  assign o_msg_hold = open_r && (open_granule_r == i_msg_granule);
  assign open_nxt = (o_srsp_valid && out_head.ordered) ? !(i_srsp_ready && out_head.rsp.last) :
      open_r;

  always_ff @(posedge i_clk) begin
    if (o_srsp_valid && out_head.ordered) begin
      open_granule_r <= out_head.granule;
    end
  end

  // SLICE PINS
  // The last beat of a tracker response waits for room to report it done.
  assign o_srsp_valid = out_valid && (!out_head.tracked || done_push_ready) && i_init_done &&
      !(i_msg_valid && same_granule);
  assign o_srsp = out_head.rsp;
  assign out_pop = o_srsp_valid && i_srsp_ready;
  assign done_push = out_pop && out_head.tracked;
  assign o_rsp_accepted = done_push;
  assign o_fence_taken = out_pop && out_head.rsp.op == SRSP_FENCE;
  assign o_atomic_taken = out_pop && out_head.rsp.op == SRSP_ATOMIC;

  rpf_fifo #(
      .WIDTH($bits(trk_id_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(done_push),
      .o_push_ready(done_push_ready),
      .i_push_data (out_head.entry),
      .o_pop_valid (o_done_req),
      .i_pop_ready (i_done_grant),
      .o_pop_data  (o_done_entry),
      // Only the head is looked at.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_free_req  = free_pending_r;
  assign o_free_line = free_line_r;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_beat_r  <= 1'b0;
      read_wait_r    <= 1'b0;
      prefer_short_r <= 1'b0;
      free_pending_r <= 1'b0;
      stage_valid_r  <= 1'b0;
      open_r         <= 1'b0;
    end else begin
      second_beat_r  <= second_beat_nxt;
      read_wait_r    <= o_rd_req && !i_rd_grant;
      prefer_short_r <= prefer_short_nxt;
      free_pending_r <= free_pending_nxt;
      stage_valid_r  <= issue_rsp || issue_short;
      open_r         <= open_nxt;
    end
  end

  // ASSERTIONS
  srsp_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_srsp_valid && !i_srsp_ready |=> o_srsp_valid && $stable(
      o_srsp
  ));

  // Holds while the snoop port keeps a message back under o_msg_hold.
  open_keeps_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_msg_valid && o_msg_hold));

  open_beat_same_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r && out_valid |-> out_head.ordered && out_head.granule == open_granule_r);

  rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && !i_rd_grant |=> o_rd_req && $stable(
      o_rd
  ));

  rd_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req);

  free_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_grant |-> o_free_req);

  done_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_grant |-> o_done_req);

  out_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> out_push_ready);

  short_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_short_valid |-> o_short_ready);

  short_is_one_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    short_valid |-> short_head.op inside {SRSP_ATOMIC, SRSP_FENCE, SRSP_ERROR});

  rsp_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> o_rsp_ready);

  read_wait_keeps_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_wait_r |-> rsp_valid);

  data_rsp_has_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_valid && rsp_head.op == SRSP_DATA |-> rsp_head.has_data || rsp_head.poison_all);

  free_only_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_valid && rsp_head.free_line |-> rsp_head.op == SRSP_DATA);

endmodule
