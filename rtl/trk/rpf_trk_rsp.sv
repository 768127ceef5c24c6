// Slice responses of the tracker with their response slots, and the CompAck register
module rpf_trk_rsp
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned S = NUM_RSP_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input  trk_entry_t         i_entry     [N],
    input  trk_view_t          i_view      [N],
    input  logic       [N-1:0] i_rsp_want,
    input  logic       [N-1:0] i_ack_want,
    output logic       [N-1:0] o_rsp_load,
    output logic       [N-1:0] o_rsp_accept,
    output logic       [N-1:0] o_rsp_done,
    output logic       [N-1:0] o_ack_direct,
    output logic       [N-1:0] o_ack_load,
    output logic       [N-1:0] o_ack_accept,

    // ADMISSION
    // Only the granule, port and response count of a request are compared with the slots.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_adm_t i_adm,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_slot_repeat, // a response slot still owes the port this granule

    // SLICE RESPONSES
    output logic                      o_rsp_valid,
    input  logic                      i_rsp_ready,
    output trk_rsp_t                  o_rsp,
    output granule_t                  o_rsp_granule,
    input  logic                      i_rsp_done_valid,
    input  trk_id_t                   i_rsp_done_entry,
    input  rsp_seq_t [NUM_SLICES-1:0] i_rsp_cleared,

    // SLOTS FOR THE LOOKUPS
    output logic     [S-1:0] o_slot_holding,
    output granule_t         o_slot_granule[S],

    // ATOMIC UNIT
    input logic      i_atm_exec_valid,
    input atm_line_t i_atm_exec_line,

    // FABRIC PORT
    output logic     o_ack_valid,
    input  logic     i_ack_ready,
    output fab_txn_t o_ack_dbid,
    output trk_id_t  o_ack_entry
);

  // RESPONSE SLOTS
  // A slice response takes a slot when it enters the response register and leaves its entry at
  // the hand-off to the crossbar. The slot keeps the granule until the crossbar reports the last
  // flit accepted, so snoops and recall messages for it still wait, while the entry goes on to
  // its CompAck. The done report names the slot.
  //
  // A request of the port sent before that acceptance may still be on its way to admission, and
  // it must find the slot for the repeated-request check. The slot is numbered in its port's
  // hand-off order, which is the order the port accepts them, and is freed once the crossbar
  // shows every request of the port sent before the acceptance admitted. When every slot is in
  // use, accepted ones free at once, so a port that stalls admission cannot hold up responses.
  logic [S-1:0] slot_valid_r;
  logic [S-1:0] slot_holds_r;  // not an SRSP_ERROR, so snoop and recall messages wait
  logic [S-1:0] slot_out_r;  // handed to the crossbar
  logic [S-1:0] slot_done_r;  // last flit accepted by the slice
  logic [S-1:0] slot_release;
  logic [S-1:0] slot_repeat;  // the admitted request repeats this response's granule
  slice_id_t slot_port_r[S];
  rsp_seq_t slot_seq_r[S];
  rsp_seq_t handoff_seq_r[NUM_SLICES];
  rsp_seq_t cleared_r[NUM_SLICES];
  rsp_slot_t handoff_slot;
  logic rsp_load_holds;
  granule_t slot_granule_r[S];
  rsp_slot_t slot_pick;
  logic slot_avail;
  logic rsp_loaded;
  granule_t rsp_load_granule;
  slice_id_t rsp_load_port;
  trk_id_t rsp_load_idx;
  trk_id_t rsp_owner_r;
  logic rsp_handoff;

  // RESPONSE REGISTER
  trk_rsp_t rsp_payload[N];
  logic [N-1:0] rsp_want;

  // Responses take no bypass.
  /* verilator lint_off UNUSEDSIGNAL */
  logic rsp_bypass_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      rsp_payload[index] = '{
          port: i_entry[index].port,
          entry: trk_id_t'(slot_pick),
          op: i_view[index].rsp_op,
          txn: i_entry[index].txn,
          state: i_view[index].rsp_state,
          has_data: i_view[index].rsp_has_data,
          poison_all: i_view[index].rsp_poison_all,
          free_line: i_view[index].rsp_free_line,
          line: i_entry[index].line
      };
      rsp_want[index] = i_rsp_want[index] && slot_avail;
    end
  end

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_rsp_t)
  ) u_rsp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (rsp_want),
      .i_veto          ('0),
      .i_drop          ('0),
      .i_payload       (rsp_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (i_rsp_ready),
      .o_valid         (o_rsp_valid),
      .o_payload       (o_rsp),
      .o_load          (o_rsp_load),
      .o_bypass_taken  (rsp_bypass_unused),
      .o_accept        (o_rsp_accept)
  );

  // SLOT BOOKKEEPING
  rpf_pick_first #(
      .N(S)
  ) u_slot_pick (
      .i_vec  (~slot_valid_r),
      .o_idx  (slot_pick),
      .o_valid(slot_avail)
  );

  always_comb begin
    rsp_load_granule = '0;
    rsp_load_port = '0;
    rsp_load_idx = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (o_rsp_load[index]) begin
        rsp_load_granule = rsp_load_granule | i_entry[index].granule;
        rsp_load_port = rsp_load_port | i_entry[index].port;
        rsp_load_idx = rsp_load_idx | trk_id_t'(index);
      end
    end
  end

  assign rsp_loaded   = |o_rsp_load;
  assign rsp_handoff  = o_rsp_valid && i_rsp_ready;
  assign handoff_slot = o_rsp.entry[RSP_SLOT_W-1:0];

  // Sequence differences below 128 count as not yet reached.
  function automatic logic seq_before(rsp_seq_t first, rsp_seq_t second);
    rsp_seq_t diff;
    diff = second - first - 1'b1;
    return !diff[RSP_SEQ_W-1];
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < S; slot++) begin
      slot_release[slot] = slot_done_r[slot] &&
          (!slot_avail || seq_before(slot_seq_r[slot], cleared_r[slot_port_r[slot]]));
      slot_repeat[slot] = slot_valid_r[slot] && (i_adm.op != SREQ_ATOMIC) &&
          (slot_granule_r[slot] == i_adm.granule) &&
          (slot_port_r[slot] == i_adm.port) &&
          (!slot_out_r[slot] || !seq_before(slot_seq_r[slot], i_adm.rsp_seen));
    end
  end

  assign o_slot_repeat = |slot_repeat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_out_r   <= '0;
      slot_done_r  <= '0;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        handoff_seq_r[port] <= '0;
        cleared_r[port] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < S; slot++) begin
        if (rsp_loaded && (slot_pick == rsp_slot_t'(slot))) begin
          slot_valid_r[slot] <= 1'b1;
          slot_out_r[slot]   <= 1'b0;
          slot_done_r[slot]  <= 1'b0;
        end else if (slot_release[slot]) begin
          slot_valid_r[slot] <= 1'b0;
          slot_done_r[slot]  <= 1'b0;
        end else begin
          if (rsp_handoff && (handoff_slot == rsp_slot_t'(slot))) begin
            slot_out_r[slot] <= 1'b1;
          end
          if (i_rsp_done_valid && (i_rsp_done_entry == trk_id_t'(slot))) begin
            slot_done_r[slot] <= 1'b1;
          end
        end
      end
      if (rsp_handoff) begin
        handoff_seq_r[o_rsp.port] <= handoff_seq_r[o_rsp.port] + 1'b1;
      end
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        cleared_r[port] <= i_rsp_cleared[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_handoff) begin
      slot_seq_r[handoff_slot] <= handoff_seq_r[o_rsp.port];
    end
  end

  always_comb begin
    rsp_load_holds = 1'b0;
    for (int unsigned index = 0; index < N; index++) begin
      rsp_load_holds = rsp_load_holds | (o_rsp_load[index] && !i_entry[index].proto_err);
    end
  end

  assign o_slot_holding = slot_valid_r & slot_holds_r & ~slot_done_r;
  assign o_slot_granule = slot_granule_r;

  always_ff @(posedge i_clk) begin
    if (rsp_loaded) begin
      slot_holds_r[slot_pick] <= rsp_load_holds;
    end
  end

  // The crossbar orders the response against snoop and recall messages by its granule.
  granule_t rsp_granule_r;

  always_ff @(posedge i_clk) begin
    if (rsp_loaded) begin
      slot_granule_r[slot_pick] <= rsp_load_granule;
      slot_port_r[slot_pick] <= rsp_load_port;
      rsp_owner_r <= rsp_load_idx;
      rsp_granule_r <= rsp_load_granule;
    end
  end

  assign o_rsp_granule = rsp_granule_r;

  // An acquisition's CompAck waits for the first atomic on its line, which the unit names by line.
  logic [N-1:0] atm_done;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      atm_done[index] = i_atm_exec_valid && i_entry[index].busy
          && (i_entry[index].kind == KIND_ATOMIC_ACQ) && (i_entry[index].phase == PH_RESPOND)
          && (i_entry[index].txn[ATM_LINE_W-1:0] == i_atm_exec_line);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_rsp_done[index] = o_rsp_accept[index] || atm_done[index];
    end
  end

  // COMPACK REGISTER
  // CompAck goes straight out at the hand-off of the response when no other CompAck waits.
  trk_ack_t ack_payload      [N];
  logic     ack_offer;
  logic     ack_direct_taken;
  trk_ack_t ack_out;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      ack_payload[index]  = '{dbid: i_entry[index].dbid, entry: trk_id_t'(index)};
      o_ack_direct[index] = ack_direct_taken && (rsp_owner_r == trk_id_t'(index));
    end
  end

  assign ack_offer = rsp_handoff && (i_entry[rsp_owner_r].phase == PH_RESPOND);

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_ack_t)
  ) u_ack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (i_ack_want),
      .i_veto          ('0),
      .i_drop          ('0),
      .i_payload       (ack_payload),
      .i_bypass_valid  (ack_offer),
      .i_bypass_idx    (rsp_owner_r),
      .i_bypass_payload('{dbid: i_entry[rsp_owner_r].dbid, entry: rsp_owner_r}),
      .i_ready         (i_ack_ready),
      .o_valid         (o_ack_valid),
      .o_payload       (ack_out),
      .o_load          (o_ack_load),
      .o_bypass_taken  (ack_direct_taken),
      .o_accept        (o_ack_accept)
  );

  assign o_ack_dbid  = ack_out.dbid;
  assign o_ack_entry = ack_out.entry;

  // ASSERTIONS
  a_atm_exec_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_atm_exec_valid |-> $onehot(atm_done));

  a_done_names_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_done_valid |-> (i_rsp_done_entry < trk_id_t'(S))
                         && slot_valid_r[i_rsp_done_entry[RSP_SLOT_W-1:0]]);

  a_slot_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_loaded |-> slot_avail && !slot_valid_r[slot_pick]);

  a_slot_held_to_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> slot_valid_r[o_rsp.entry[RSP_SLOT_W-1:0]] && (o_rsp.entry < trk_id_t'(S)));

  a_handoff_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_handoff |-> o_rsp_accept[rsp_owner_r] && i_entry[rsp_owner_r].busy
                    && (i_entry[rsp_owner_r].rsp == RSP_QUEUED)
                    && (slot_granule_r[handoff_slot] == i_entry[rsp_owner_r].granule));

endmodule
