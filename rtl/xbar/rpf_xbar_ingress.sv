// Request ingress of one slice port
module rpf_xbar_ingress
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    // slice request channel
    input logic i_sreq_valid,
    output logic o_sreq_ready,
    input sreq_t i_sreq,
    output logic o_pin_room,
    input logic i_allow,
    input logic [FENCE_EPOCH_W-1:0] i_epoch,
    // writeback line
    output logic o_alloc_req,
    input logic i_alloc_grant,
    input line_id_t i_alloc_line,
    output logic o_free_req,
    output line_id_t o_free_line,
    input logic i_free_grant,
    // line buffer write
    output logic o_wr_req,
    output lb_wr_t o_wr,
    input logic i_wr_grant,
    // protocol error response
    output logic o_err_rsp_valid,
    input logic i_err_rsp_ready,
    output logic [SLICE_TXN_W-1:0] o_err_rsp_txn,
    // protocol and poison events
    output logic o_err_req,
    output err_event_t o_err_event,
    input logic i_err_grant,
    output logic o_err_cancel,  // the event withdraws a counted write
    output fence_stamp_t o_err_stamp,
    // admission
    output logic o_head_valid,
    output req_entry_t o_head,
    input logic i_head_pop,
    // tracked responses accepted, and the count every request sent before is admitted under
    input logic i_rsp_accepted,
    output rsp_seq_t o_rsp_cleared,
    // atomics outstanding
    input logic i_atomic_taken  // the slice accepted SRSP_ATOMIC
);

  localparam slice_id_t THIS_PORT = slice_id_t'(PORT);

  // PIN BUFFER
  // Each flit keeps the fence stamp it was given at its handshake, an atomic the mark of a
  // fifth outstanding one, and every flit the count of tracked responses accepted before it.
  logic                         pin_push_ready;
  logic                         pin_valid;
  logic                         pin_pop;
  sreq_t                        pin_flit;
  logic     [FENCE_EPOCH_W-1:0] pin_epoch;
  logic                         pin_fifth;
  logic                         fifth;
  rsp_seq_t                     pin_seen;
  rsp_seq_t                     accepted_r;

  assign o_pin_room   = pin_push_ready && i_init_done;
  assign o_sreq_ready = o_pin_room && i_allow;

  rpf_fifo #(
      .WIDTH(RSP_SEQ_W + 1 + FENCE_EPOCH_W + $bits(sreq_t)),
      .DEPTH(PIN_DEPTH)
  ) u_pin_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_sreq_valid && o_sreq_ready),
      .o_push_ready(pin_push_ready),
      .i_push_data ({accepted_r, fifth, i_epoch, i_sreq}),
      .o_pop_valid (pin_valid),
      .i_pop_ready (pin_pop),
      .o_pop_data  ({pin_seen, pin_fifth, pin_epoch, pin_flit}),
      // The occupancy of the pin buffer is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // RESPONSES ACCEPTED
  // A request sent in the cycle a response is accepted counts as sent before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
    end else if (i_rsp_accepted) begin
      accepted_r <= accepted_r + 1'b1;
    end
  end

  // ATOMICS OUTSTANDING
  // A well-formed atomic counts from its handshake until its slice accepts SRSP_ATOMIC. Those
  // with a reserved operation or a misaligned address are answered SRSP_ERROR and never count.
  logic [ATOMIC_COUNT_W-1:0] atomics_r;
  logic [ATOMIC_COUNT_W-1:0] atomics_nxt;
  logic                      atomic_aligned;
  logic                      atomic_ok;
  logic                      atomic_counted;

  assign atomic_aligned = !atomic_misaligned(i_sreq.asize, i_sreq.addr[2:0]);
  assign atomic_ok = i_sreq.op == SREQ_ATOMIC && aop_is_known(i_sreq.aop) && atomic_aligned;
  assign fifth = atomic_ok && atomics_r == ATOMIC_COUNT_W'(ATOMIC_LIMIT);
  assign atomic_counted = i_sreq_valid && o_sreq_ready && atomic_ok && !fifth;

  always_comb begin
    atomics_nxt = atomics_r;
    if (atomic_counted && !i_atomic_taken) begin
      atomics_nxt = atomics_r + 1'b1;
    end else if (!atomic_counted && i_atomic_taken) begin
      atomics_nxt = atomics_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomics_r <= '0;
    end else begin
      atomics_r <= atomics_nxt;
    end
  end

  // OPEN WRITEBACK
  // Beat 0 has been taken and beat 1 must follow with the same header.
  logic                             open_r;
  logic                             open_nxt;
  logic                             open_bad_r;  // wrong port, beat 0 dropped
  logic         [  SLICE_TXN_W-1:0] open_txn_r;
  addr_t                            open_addr_r;
  logic         [     STREAM_W-1:0] open_stream_r;
  logic         [FENCE_EPOCH_W-1:0] open_epoch_r;
  rsp_seq_t                         open_seen_r;
  logic                             line_held_r;
  logic                             line_held_nxt;
  line_id_t                         line_r;

  // DECODE
  sreq_op_e                         op;
  slice_id_t                        owner;
  logic                             is_wb;
  logic                             reserved;
  logic                             wrong_port;
  logic                             misaligned;
  beat_poison_t                     used_poison;  // words an atomic reads, or the whole beat
  logic                             poisoned;
  logic                             matches_open;

  assign op = pin_flit.op;
  assign owner = l2_slice_of_granule(granule_of(pin_flit.addr));
  assign is_wb = op == SREQ_WRITEBACK;
  assign reserved = !op_is_known(op) || (op == SREQ_ATOMIC && !aop_is_known(pin_flit.aop));
  assign wrong_port = op_is_coherent(op) && owner != THIS_PORT;
  assign misaligned = op == SREQ_ATOMIC && atomic_misaligned(pin_flit.asize, pin_flit.addr[2:0]);
  assign used_poison = is_wb ? pin_flit.poison : {2'b00, pin_flit.poison[1:0]};
  assign poisoned = (is_wb || op == SREQ_ATOMIC) && |used_poison;
  assign matches_open = is_wb && pin_flit.beat && pin_flit.txn == open_txn_r &&
      pin_flit.addr == open_addr_r && pin_flit.stream == open_stream_r;

  // EVENT AND FREE STATE
  logic             err_pending_r;
  logic             err_pending_nxt;
  err_event_t       err_event_r;
  err_event_t       err_event_nxt;
  logic             err_load;
  logic             free_pending_r;
  logic             free_pending_nxt;

  // REQUEST QUEUE
  logic             queue_ready;
  logic             queue_push;
  req_entry_t       entry;

  // FLIT CASES
  logic             case_break;  // open writeback not followed by its beat 1
  logic             case_beat1;
  logic             case_beat0;
  logic             case_error;
  logic             case_plain;
  logic       [3:0] error_code;
  logic             err_room;
  logic             take_break;
  logic             take_bad_beat1;
  logic             take_bad_beat0;
  logic             take_error;
  logic             take_plain;
  logic             wr_beat0;
  logic             wr_beat1;

  assign case_break = pin_valid && open_r && !matches_open;
  assign case_beat1 = pin_valid && open_r && matches_open;
  assign case_beat0 = pin_valid && !open_r && is_wb && !pin_flit.beat && !wrong_port;
  assign case_error = pin_valid && !open_r && (reserved || misaligned || pin_fifth ||
      (wrong_port && !(is_wb && !pin_flit.beat)) || (is_wb && pin_flit.beat));
  assign case_plain = pin_valid && !open_r && !is_wb && !reserved && !wrong_port && !misaligned &&
      !pin_fifth;

  always_comb begin
    if (reserved) begin
      error_code = PCODE_RESERVED;
    end else if (is_wb && pin_flit.beat && !wrong_port) begin
      error_code = PCODE_WB_BEATS;
    end else if (wrong_port) begin
      error_code = PCODE_WRONG_PORT;
    end else if (pin_fifth) begin
      error_code = PCODE_FIFTH_ATOMIC;
    end else begin
      error_code = PCODE_MISALIGNED;
    end
  end

  // Events wait for an empty event register, checked from the register
  // alone so that no arbiter grant feeds another arbiter request.
  assign err_room = !err_pending_r;

  // A broken writeback is answered and its line given back, and the flit
  // that broke it is looked at again in the next cycle as a new request.
  assign take_break = case_break && err_room && i_err_rsp_ready &&
      !(line_held_r && !open_bad_r && free_pending_r);
  assign take_bad_beat1 = case_beat1 && open_bad_r && err_room && i_err_rsp_ready;
  assign take_bad_beat0 = pin_valid && !open_r && is_wb && !pin_flit.beat && wrong_port;
  assign take_error = case_error && err_room && i_err_rsp_ready;
  assign take_plain = case_plain && queue_ready && (!poisoned || err_room);

  assign o_alloc_req = case_beat0 && !line_held_r;

  assign wr_beat0 = case_beat0 && line_held_r;
  assign wr_beat1 = case_beat1 && !open_bad_r && queue_ready;
  assign o_wr_req = (wr_beat0 || wr_beat1) && (!poisoned || err_room);
  assign o_wr.line = line_r;
  assign o_wr.beat = pin_flit.beat;
  assign o_wr.poison = pin_flit.poison;
  assign o_wr.data = pin_flit.data;

  assign pin_pop = take_bad_beat0 || take_bad_beat1 || take_error || take_plain || i_wr_grant;
  assign queue_push = take_plain || (i_wr_grant && pin_flit.beat);

  // ERROR RESPONSE
  assign o_err_rsp_valid = take_break || take_bad_beat1 || take_error;
  assign o_err_rsp_txn = take_break ? open_txn_r : pin_flit.txn;

  // WRITEBACK STATE
  always_comb begin
    open_nxt      = open_r;
    line_held_nxt = line_held_r;
    if (i_alloc_grant) begin
      line_held_nxt = 1'b1;
    end
    if (take_bad_beat0 || (i_wr_grant && !pin_flit.beat)) begin
      open_nxt = 1'b1;
    end
    if (take_break || take_bad_beat1 || (i_wr_grant && pin_flit.beat)) begin
      open_nxt = 1'b0;
    end
    if ((take_break && !open_bad_r) || (i_wr_grant && pin_flit.beat)) begin
      line_held_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_grant) begin
      line_r <= i_alloc_line;
    end
    if (take_bad_beat0 || (i_wr_grant && !pin_flit.beat)) begin
      open_bad_r    <= take_bad_beat0;
      open_txn_r    <= pin_flit.txn;
      open_addr_r   <= pin_flit.addr;
      open_stream_r <= pin_flit.stream;
      open_epoch_r  <= pin_epoch;
      open_seen_r   <= pin_seen;
    end
  end

  // LINE FREE
  always_comb begin
    free_pending_nxt = free_pending_r;
    if (take_break && !open_bad_r) begin
      free_pending_nxt = 1'b1;
    end else if (i_free_grant) begin
      free_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_break && !open_bad_r) begin
      o_free_line <= line_r;
    end
  end

  assign o_free_req = free_pending_r;

  // QUEUE ENTRY
  always_comb begin
    entry.dest               = dest_of(op);
    entry.req.port           = THIS_PORT;
    entry.req.op             = op;
    entry.req.txn            = pin_flit.txn;
    entry.req.addr           = pin_flit.addr;
    entry.req.aop            = pin_flit.aop;
    entry.req.asize          = pin_flit.asize;
    entry.req.stream         = pin_flit.stream;
    entry.req.fence_kind     = pin_flit.fence_kind;
    entry.req.fence_scope    = pin_flit.fence_scope;
    entry.req.operand        = pin_flit.data[OPERAND_W-1:0];
    entry.req.compare        = pin_flit.data[2*OPERAND_W-1:OPERAND_W];
    entry.req.operand_poison = pin_flit.poison[0];
    entry.req.compare_poison = pin_flit.poison[1];
    entry.req.stamp.stream   = pin_flit.stream;
    entry.req.stamp.epoch    = is_wb ? open_epoch_r : pin_epoch;
    entry.wb_line            = is_wb ? line_r : '0;
    entry.rsp_seen           = is_wb ? open_seen_r : pin_seen;
  end

  // The head waits in a register of its own and the rest in a FIFO one entry shorter, so the
  // admission reads the head without the FIFO's read mux in front of the tracker.
  logic       head_valid_r;
  req_entry_t head_r;
  logic       head_free;
  logic       rest_push;
  logic       rest_valid;
  logic       rest_pop;
  req_entry_t rest_head;

  assign head_free = !head_valid_r || i_head_pop;
  assign rest_pop  = head_free && rest_valid;
  assign rest_push = queue_push && !(head_free && !rest_valid);

  rpf_fifo #(
      .WIDTH($bits(req_entry_t)),
      .DEPTH(REQ_QUEUE_DEPTH - 1)
  ) u_req_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rest_push),
      .o_push_ready(queue_ready),
      .i_push_data (entry),
      .o_pop_valid (rest_valid),
      .i_pop_ready (rest_pop),
      .o_pop_data  (rest_head),
      // Admission looks at the head register only.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_free) begin
      head_valid_r <= rest_valid || queue_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_r <= rest_valid ? rest_head : entry;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;

  // The oldest request not yet admitted bounds the responses whose slots the tracker may free.
  always_comb begin
    if (o_head_valid) begin
      o_rsp_cleared = o_head.rsp_seen;
    end else if (open_r) begin
      o_rsp_cleared = open_seen_r;
    end else if (pin_valid) begin
      o_rsp_cleared = pin_seen;
    end else begin
      o_rsp_cleared = accepted_r;
    end
  end

  // EVENTS
  always_comb begin
    err_load = 1'b0;
    err_event_nxt = port_event(ERR_POISON, THIS_PORT, granule_of(pin_flit.addr),
                               {2'b00, POISON_FROM_REQUEST, used_poison});
    if (take_break) begin
      err_load = 1'b1;
      err_event_nxt =
          port_event(ERR_PROTOCOL, THIS_PORT, granule_of(open_addr_r), {4'd0, PCODE_WB_BEATS});
    end else if (take_bad_beat1) begin
      err_load = 1'b1;
      err_event_nxt =
          port_event(ERR_PROTOCOL, THIS_PORT, granule_of(open_addr_r), {4'd0, PCODE_WRONG_PORT});
    end else if (take_error) begin
      err_load = 1'b1;
      err_event_nxt =
          port_event(ERR_PROTOCOL, THIS_PORT, granule_of(pin_flit.addr), {4'd0, error_code});
    end else if ((take_plain || i_wr_grant) && poisoned) begin
      err_load = 1'b1;
    end
  end

  always_comb begin
    err_pending_nxt = err_pending_r;
    if (err_load) begin
      err_pending_nxt = 1'b1;
    end else if (i_err_grant) begin
      err_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_load) begin
      err_event_r <= err_event_nxt;
    end
  end

  assign o_err_req   = err_pending_r;
  assign o_err_event = err_event_r;

  // WITHDRAWN WRITES
  // A writeback counted at its beat 0, or an atomic, that ends in a protocol error leaves its
  // epoch with the error event.
  logic         cancel_r;
  fence_stamp_t cancel_stamp_r;

  always_ff @(posedge i_clk) begin
    if (err_load) begin
      cancel_r <= take_break || take_bad_beat1 || (take_error && op == SREQ_ATOMIC);
      if (take_break || take_bad_beat1) begin
        cancel_stamp_r <= '{stream: open_stream_r, epoch: open_epoch_r};
      end else begin
        cancel_stamp_r <= '{stream: pin_flit.stream, epoch: pin_epoch};
      end
    end
  end

  assign o_err_cancel = cancel_r;
  assign o_err_stamp  = cancel_stamp_r;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= 1'b0;
      line_held_r    <= 1'b0;
      err_pending_r  <= 1'b0;
      free_pending_r <= 1'b0;
    end else begin
      open_r         <= open_nxt;
      line_held_r    <= line_held_nxt;
      err_pending_r  <= err_pending_nxt;
      free_pending_r <= free_pending_nxt;
    end
  end

  // ASSERTIONS
  sreq_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sreq_valid && !o_sreq_ready |=> i_sreq_valid && $stable(
      i_sreq
  ));

  alloc_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_grant |-> o_alloc_req);

  wr_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> o_wr_req);

  wr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_grant |=> o_wr_req && $stable(
      o_wr
  ));

  err_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_grant |-> o_err_req);

  free_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_grant |-> o_free_req);

  err_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_load |-> !err_pending_r);

  err_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_rsp_valid |-> i_err_rsp_ready);

  head_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

  queue_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_ready);

  rest_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_valid |-> head_valid_r);

  open_good_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r && !open_bad_r |-> line_held_r);

  atomics_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    atomics_r <= ATOMIC_COUNT_W'(ATOMIC_LIMIT) && !(i_atomic_taken && atomics_r == '0));

  fifth_is_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pin_valid && pin_fifth |-> op == SREQ_ATOMIC);

  one_case :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {case_break, case_beat1, case_beat0, case_error, case_plain, take_bad_beat0}
  ));

endmodule
