// Snoop channel and snoop answers of one slice port
module rpf_xbar_snp_port
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_xbar_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_init_done,
    // engine messages for this port
    input  logic           i_snp_valid,
    output logic           o_snp_ready,
    input  ssnp_t          i_snp,
    input  logic           i_rcl_valid,
    output logic           o_rcl_ready,
    input  ssnp_t          i_rcl,
    // slice snoop channel
    output logic           o_ssnp_valid,
    input  logic           i_ssnp_ready,
    output ssnp_t          o_ssnp,
    input  logic           i_msg_hold,        // a response for the message's granule is shown
    // slice snoop response channel
    input  logic           i_ssnp_rsp_valid,
    output logic           o_ssnp_rsp_ready,
    input  ssnp_rsp_t      i_ssnp_rsp,
    // line lookup by message id, answer in the cycle after the grant
    output logic           o_lookup_req,
    output snp_msg_id_t    o_lookup_id,
    input  logic           i_lookup_grant,
    input  logic           i_line_valid,
    input  line_id_t       i_line,
    // line buffer write
    output logic           o_wr_req,
    output lb_wr_t         o_wr,
    input  logic           i_wr_grant,
    // report to the snoop or recall engine
    output logic           o_rpt_req,
    output slice_snp_rsp_t o_rpt,
    input  logic           i_rpt_grant,
    // protocol and poison events
    output logic           o_err_req,
    output err_event_t     o_err_event,
    input  logic           i_err_grant
);

  localparam slice_id_t THIS_PORT = slice_id_t'(PORT);
  localparam int unsigned SLOT_W = $clog2(ANSWER_SLOTS);

  // MESSAGE QUEUES
  logic  snp_head_valid;
  logic  rcl_head_valid;
  ssnp_t snp_head;
  ssnp_t rcl_head;
  logic  snp_pop;
  logic  rcl_pop;

  rpf_fifo #(
      .WIDTH($bits(ssnp_t)),
      .DEPTH(SNP_QUEUE_DEPTH)
  ) u_snp_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_snp_valid),
      .o_push_ready(o_snp_ready),
      .i_push_data (i_snp),
      .o_pop_valid (snp_head_valid),
      .i_pop_ready (snp_pop),
      .o_pop_data  (snp_head),
      // Only the head is looked at.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  rpf_fifo #(
      .WIDTH($bits(ssnp_t)),
      .DEPTH(RCL_QUEUE_DEPTH)
  ) u_rcl_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rcl_valid),
      .o_push_ready(o_rcl_ready),
      .i_push_data (i_rcl),
      .o_pop_valid (rcl_head_valid),
      .i_pop_ready (rcl_pop),
      .o_pop_data  (rcl_head),
      // Only the head is looked at.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ANSWER SLOTS
  logic        [ANSWER_SLOTS-1:0] slot_valid_r;
  logic        [ANSWER_SLOTS-1:0] slot_valid_nxt;
  snp_msg_id_t                    slot_id_r      [ANSWER_SLOTS];
  ssnp_op_e                       slot_op_r      [ANSWER_SLOTS];
  granule_t                       slot_granule_r [ANSWER_SLOTS];
  logic        [      SLOT_W-1:0] free_slot;
  logic                           any_free_slot;

  rpf_pick_first #(
      .N(ANSWER_SLOTS)
  ) u_free_slot (
      .i_vec  (~slot_valid_r),
      .o_idx  (free_slot),
      .o_valid(any_free_slot)
  );

  // SNOOP EGRESS
  // Snoop messages go ahead of recall messages. A message shown to the
  // slice stays until it is taken, even if a snoop arrives meanwhile.
  // A message not yet shown waits while a response for its granule is shown.
  logic lock_r;
  logic lock_rcl_r;
  logic pick_rcl;
  logic ssnp_xfer;

  assign pick_rcl = lock_r ? lock_rcl_r : !snp_head_valid;
  assign o_ssnp_valid = (snp_head_valid || rcl_head_valid) && any_free_slot && i_init_done &&
      (lock_r || !i_msg_hold);
  assign o_ssnp = pick_rcl ? rcl_head : snp_head;
  assign ssnp_xfer = o_ssnp_valid && i_ssnp_ready;
  assign snp_pop = ssnp_xfer && !pick_rcl;
  assign rcl_pop = ssnp_xfer && pick_rcl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else begin
      lock_r <= o_ssnp_valid && !i_ssnp_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    lock_rcl_r <= pick_rcl;
  end

  // ANSWER BUFFER
  // The oldest answer waits in a register of its own and the rest in a FIFO one entry shorter,
  // so the answer logic and the line buffer write start from flops.
  logic      pin_valid;
  logic      pin_pop;
  ssnp_rsp_t pin_flit;
  logic      pin_push;
  logic      pin_push_ready;
  logic      pin_free;
  logic      rest_push;
  logic      rest_valid;
  logic      rest_pop;
  ssnp_rsp_t rest_flit;

  assign o_ssnp_rsp_ready = i_init_done;
  assign pin_push = i_ssnp_rsp_valid && o_ssnp_rsp_ready;
  assign pin_free = !pin_valid || pin_pop;
  assign rest_pop = pin_free && rest_valid;
  assign rest_push = pin_push && !(pin_free && !rest_valid);

  rpf_fifo #(
      .WIDTH($bits(ssnp_rsp_t)),
      .DEPTH(ANSWER_DEPTH - 1)
  ) u_answer_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rest_push),
      .o_push_ready(pin_push_ready),
      .i_push_data (i_ssnp_rsp),
      .o_pop_valid (rest_valid),
      .i_pop_ready (rest_pop),
      .o_pop_data  (rest_flit),
      // The slots bound the occupancy.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_valid <= 1'b0;
    end else if (pin_free) begin
      pin_valid <= rest_valid || pin_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pin_free) begin
      pin_flit <= rest_valid ? rest_flit : i_ssnp_rsp;
    end
  end

  // SLOT MATCH
  logic [ANSWER_SLOTS-1:0] match_vec;
  logic [      SLOT_W-1:0] match_slot;
  logic                    matched;

  always_comb begin
    for (int unsigned slot = 0; slot < ANSWER_SLOTS; slot++) begin
      match_vec[slot] = slot_valid_r[slot] && slot_id_r[slot] == pin_flit.id;
    end
  end

  rpf_pick_first #(
      .N(ANSWER_SLOTS)
  ) u_match_slot (
      .i_vec  (match_vec),
      .o_idx  (match_slot),
      .o_valid(matched)
  );

  // ANSWER STATE
  logic                        mid_r;  // dirty beat 0 written, beat 1 expected
  logic                        mid_nxt;
  snp_msg_id_t                 mid_id_r;
  logic           [SLOT_W-1:0] mid_slot_r;
  gstate_e                     mid_state_r;
  logic                        dropped_r;  // last flit was an unknown dirty beat 0
  snp_msg_id_t                 dropped_id_r;
  logic                        lookup_busy_r;
  logic                        line_valid_r;
  logic                        line_valid_nxt;
  line_id_t                    line_r;
  logic                        line_real;  // the looked-up line is in the line buffer
  logic                        wr_want;
  logic                        wr_done;  // beat written, or dropped for want of a line
  logic                        poison_r;  // any poison in beat 0
  logic                        rpt_valid_r;
  logic                        rpt_valid_nxt;
  slice_snp_rsp_t              rpt_r;
  slice_snp_rsp_t              rpt_nxt;
  logic                        rpt_load;
  logic                        err_pending_r;
  logic                        err_pending_nxt;
  err_event_t                  err_event_r;
  err_event_t                  err_event_nxt;
  logic                        err_load;

  granule_t                    flit_granule;

  // KEPT STATE
  // U, or S after anything but SSNP_SHARED, is taken as I.
  gstate_e                     kept_state;
  logic                        bad_state;

  assign bad_state = !(pin_flit.state == GS_I ||
      (pin_flit.state == GS_S && slot_op_r[match_slot] == SSNP_SHARED));
  assign kept_state = bad_state ? GS_I : pin_flit.state;

  // FLIT CASES
  logic              case_break;  // dirty beat 0 not followed by its beat 1
  logic              case_unknown;
  logic              case_clean;
  logic              case_beat0;
  logic              case_beat1;
  logic              case_stray_beat1;
  logic              unknown_reported;
  logic              rpt_room;
  logic              err_room;
  logic              take_break;
  logic              take_unknown;
  logic              take_clean;
  logic              take_stray;
  logic              beat_poisoned;
  logic              beat1_event;
  logic              done_beat1;
  logic              free_valid;
  logic [SLOT_W-1:0] free_index;

  assign case_break = pin_valid && mid_r &&
      !(pin_flit.dirty && pin_flit.beat && pin_flit.id == mid_id_r);
  assign case_unknown = pin_valid && !mid_r && !matched;
  assign case_clean = pin_valid && !mid_r && matched && !pin_flit.dirty;
  assign case_beat0 = pin_valid && !mid_r && matched && pin_flit.dirty && !pin_flit.beat;
  assign case_stray_beat1 = pin_valid && !mid_r && matched && pin_flit.dirty && pin_flit.beat;
  assign case_beat1 = pin_valid && mid_r && !case_break;

  // Beat 1 of an unknown answer goes with its beat 0 and is not reported twice.
  assign unknown_reported = !(pin_flit.dirty && pin_flit.beat && dropped_r &&
      pin_flit.id == dropped_id_r);

  assign rpt_room = !rpt_valid_r || i_rpt_grant;
  assign err_room = !err_pending_r;
  assign beat_poisoned = |pin_flit.poison;

  assign take_break = case_break && rpt_room && err_room;
  assign take_unknown = case_unknown && (err_room || !unknown_reported);
  assign take_clean = case_clean && rpt_room && (err_room || !(pin_flit.beat || bad_state));
  assign take_stray = case_stray_beat1 && rpt_room && err_room;

  assign o_lookup_req = case_beat0 && !line_valid_r && !lookup_busy_r;
  assign o_lookup_id = pin_flit.id;

  // Beat 1 asks for the write port only with the report register empty, so
  // its report loads on the edge that writes it.
  assign beat1_event = bad_state || beat_poisoned;
  assign wr_want = line_valid_r &&
      ((case_beat0 && (!beat_poisoned || err_room)) ||
       (case_beat1 && !rpt_valid_r && (!beat1_event || err_room)));

  // An engine answers a line beyond the line buffer for a message that has no line. Such beats
  // are taken as if written and never reach the buffer, and the engine takes the answer as clean.
  assign line_real = 32'(line_r) < NUM_LINES;
  assign o_wr_req = wr_want && line_real;
  assign wr_done = i_wr_grant || (wr_want && !line_real);
  assign o_wr.line = line_r;
  assign o_wr.beat = pin_flit.beat;
  assign o_wr.poison = pin_flit.poison;
  assign o_wr.data = pin_flit.data;

  assign done_beat1 = wr_done && pin_flit.beat;
  assign pin_pop = take_unknown || take_clean || take_stray || wr_done;

  // SLOT RELEASE AND REPORT
  always_comb begin
    free_valid = 1'b0;
    free_index = match_slot;
    rpt_load = 1'b0;
    rpt_nxt.id = pin_flit.id;
    rpt_nxt.state = kept_state;
    rpt_nxt.dirty = 1'b0;
    rpt_nxt.poisoned = 1'b0;
    if (take_break) begin
      free_valid = 1'b1;
      free_index = mid_slot_r;
      rpt_load = 1'b1;
      rpt_nxt.id = mid_id_r;
      rpt_nxt.state = mid_state_r;
    end else if (take_clean || take_stray) begin
      free_valid = 1'b1;
      rpt_load   = 1'b1;
    end else if (done_beat1) begin
      free_valid = 1'b1;
      free_index = mid_slot_r;
      rpt_load = 1'b1;
      rpt_nxt.dirty = 1'b1;
      rpt_nxt.poisoned = poison_r || beat_poisoned;
    end
  end

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (free_valid) begin
      slot_valid_nxt[free_index] = 1'b0;
    end
    if (ssnp_xfer) begin
      slot_valid_nxt[free_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ssnp_xfer) begin
      slot_id_r[free_slot]      <= o_ssnp.id;
      slot_op_r[free_slot]      <= o_ssnp.op;
      slot_granule_r[free_slot] <= o_ssnp.granule;
    end
  end

  always_comb begin
    rpt_valid_nxt = rpt_valid_r;
    if (rpt_load) begin
      rpt_valid_nxt = 1'b1;
    end else if (i_rpt_grant) begin
      rpt_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rpt_load) begin
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt_req = rpt_valid_r;
  assign o_rpt = rpt_r;

  // DIRTY DATA
  always_comb begin
    mid_nxt = mid_r;
    line_valid_nxt = line_valid_r;
    if (i_line_valid) begin
      line_valid_nxt = 1'b1;
    end
    if (wr_done && !pin_flit.beat) begin
      mid_nxt = 1'b1;
    end
    if (take_break || done_beat1) begin
      mid_nxt = 1'b0;
      line_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      line_r <= i_line;
    end
    if (wr_done && !pin_flit.beat) begin
      mid_id_r    <= pin_flit.id;
      mid_slot_r  <= match_slot;
      mid_state_r <= kept_state;
      poison_r    <= beat_poisoned;
    end
    if (take_unknown) begin
      dropped_id_r <= pin_flit.id;
    end
  end

  // EVENTS
  assign flit_granule = matched ? slot_granule_r[match_slot] : '0;

  always_comb begin
    err_load = 1'b0;
    err_event_nxt = port_event(ERR_POISON, THIS_PORT, flit_granule,
                               {2'b00, POISON_FROM_ANSWER, pin_flit.poison});
    if (take_break) begin
      err_load = 1'b1;
      err_event_nxt = port_event(ERR_PROTOCOL, THIS_PORT, slot_granule_r[mid_slot_r],
                                 {4'd0, PCODE_ANSWER_BEATS});
    end else if (take_unknown && unknown_reported) begin
      err_load = 1'b1;
      err_event_nxt = port_event(ERR_PROTOCOL, THIS_PORT, '0, {4'd0, PCODE_UNKNOWN_ID});
    end else if (take_stray || (take_clean && pin_flit.beat)) begin
      err_load = 1'b1;
      err_event_nxt = port_event(ERR_PROTOCOL, THIS_PORT, flit_granule, {4'd0, PCODE_ANSWER_BEATS});
    end else if ((take_clean || done_beat1) && bad_state) begin
      err_load = 1'b1;
      err_event_nxt = port_event(ERR_PROTOCOL, THIS_PORT, flit_granule, {4'd0, PCODE_ANSWER_STATE});
    end else if (wr_done && beat_poisoned) begin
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

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= '0;
      mid_r         <= 1'b0;
      dropped_r     <= 1'b0;
      lookup_busy_r <= 1'b0;
      line_valid_r  <= 1'b0;
      rpt_valid_r   <= 1'b0;
      err_pending_r <= 1'b0;
    end else begin
      slot_valid_r  <= slot_valid_nxt;
      mid_r         <= mid_nxt;
      dropped_r     <= take_unknown ? pin_flit.dirty && !pin_flit.beat : pin_pop ? 1'b0 : dropped_r;
      lookup_busy_r <= i_lookup_grant;
      line_valid_r  <= line_valid_nxt;
      rpt_valid_r   <= rpt_valid_nxt;
      err_pending_r <= err_pending_nxt;
    end
  end

  // ASSERTIONS
  ssnp_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ssnp_valid && !i_ssnp_ready |=> o_ssnp_valid && $stable(
      o_ssnp
  ));

  snp_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_valid |-> o_snp_ready);

  rcl_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rcl_valid |-> o_rcl_ready);

  // Holds while the slice answers only messages it was sent.
  answer_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_push |-> pin_push_ready);

  rest_behind_pin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_valid |-> pin_valid);

  slot_ids_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_vec));

  lookup_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_grant |-> o_lookup_req);

  line_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid == lookup_busy_r);

  wr_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> o_wr_req);

  wr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_grant |=> o_wr_req && $stable(
      o_wr
  ));

  rpt_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rpt_grant |-> o_rpt_req);

  err_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_grant |-> o_err_req);

  err_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_load |-> !err_pending_r);

  rpt_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rpt_load |-> rpt_room);

  mid_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mid_r |-> line_valid_r);

endmodule
