// TXREQ register of the tracker with the direct send of clean reads and the far atomics
module rpf_trk_txreq
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned D = NUM_DIR_SLICES
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input  trk_entry_t         i_entry       [N],
    input  logic       [N-1:0] i_want,
    input  logic       [N-1:0] i_upgrade_seen,     // vetoes the load of an unsent upgrade
    input  logic       [N-1:0] i_rcl_block,        // granule of a claimed writeback arriving
    input  trk_txreq_t         i_payload     [N],
    input  logic       [N-1:0] i_insert_ahead,
    output logic       [N-1:0] o_load,
    output logic       [N-1:0] o_send_direct,
    output logic       [N-1:0] o_accept,

    // DIRECTORY RESULTS
    input logic     [D-1:0] i_dir_res_valid,
    input dir_res_t [D-1:0] i_dir_res,
    input logic             i_rcl_wb_valid,

    // FABRIC PORT
    output logic       o_txreq_valid,
    input  logic       i_txreq_ready,
    output trk_txreq_t o_txreq,
    input  logic       i_rxrsp_take,
    // Only the result of a far atomic's Comp is taken here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_rxrsp_t i_rxrsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // ATOMIC UNIT
    output atm_line_t     o_atm_far_lookup_line,
    // The lookup's line is the one asked for.
    /* verilator lint_off UNUSEDSIGNAL */
    input  atm_far_t      i_atm_far_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_atm_far_comp_valid,
    output atm_far_comp_t o_atm_far_comp,

    // EVENTS
    output logic o_evt_writeback,
    output logic o_evt_atomic_far
);

  // ENTRY STATE
  trk_entry_t entry[N];

  assign entry = i_entry;

  // DIRECT SEND
  // A read checked clean goes straight into the TXREQ register when no waiting entry asks for
  // it, which saves a cycle of entry occupancy on every read. Any claimed writeback arriving
  // stops the direct send, because its granule match over the entries does not fit in front of
  // the TXREQ register. The read then sends from its entry a cycle later.
  logic    [D-1:0] send_ok;
  trk_id_t [D-1:0] send_idx;
  logic            send_offer;
  trk_id_t         send_entry;
  logic            send_direct_taken;

  always_comb begin
    send_offer = 1'b0;
    send_entry = '0;
    for (int slice = D - 1; slice >= 0; slice--) begin
      send_idx[slice] = i_dir_res[slice].tag[TRK_ID_W-1:0];
      send_ok[slice] = i_dir_res_valid[slice] && (i_dir_res[slice].opc == DOP_CHECK)
          && (i_dir_res[slice].res == DRES_DONE)
          && (i_dir_res[slice].tag == tag_of_entry(send_idx[slice])) &&
          (entry[send_idx[slice]].phase == PH_CHECK) &&
          (entry[send_idx[slice]].kind inside {KIND_READ_SHARED, KIND_READ_UNIQUE}) &&
          !entry[send_idx[slice]].has_prev && !entry[send_idx[slice]].bumped && !i_rcl_wb_valid;
      if (send_ok[slice]) begin
        send_offer = 1'b1;
        send_entry = send_idx[slice];
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_send_direct[index] = send_direct_taken && (send_entry == trk_id_t'(index));
    end
  end

  // TXREQ REGISTER
  trk_txreq_t txreq_out;
  logic       txreq_held_valid;
  logic       far_hold;

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_txreq_t)
  ) u_txreq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (i_want),
      .i_veto          (i_upgrade_seen),
      .i_drop          (i_rcl_block),
      .i_payload       (i_payload),
      .i_bypass_valid  (send_offer),
      .i_bypass_idx    (send_entry),
      .i_bypass_payload(i_payload[send_entry]),
      .i_ready         (i_txreq_ready && !far_hold),
      .o_valid         (txreq_held_valid),
      .o_payload       (txreq_out),
      .o_load          (o_load),
      .o_bypass_taken  (send_direct_taken),
      .o_accept        (o_accept)
  );

  // FAR ATOMICS
  // The operands of a far atomic stay in the atomic unit, which keeps the atomic queued until its
  // result returns. They are read by line after the TXREQ register, so a reissue sends them again.
  trk_id_t       rxrsp_entry;
  logic          far_comp;
  logic          far_comp_valid_r;
  atm_far_comp_t far_comp_r;
  logic          evt_far_r;
  logic          tx_far_first;
  logic          txreq_loaded_r;

  assign rxrsp_entry = i_rxrsp.entry;

  // The unit registers its lookup of the line in the TXREQ register, so a far flit is held for
  // its first cycle there. Choosing the line ahead of the register put the unit's line states,
  // the TXREQ choice and the unit's operand RAM on one path.
  assign o_atm_far_lookup_line = entry[txreq_out.entry].txn[ATM_LINE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_loaded_r <= 1'b0;
    end else begin
      txreq_loaded_r <= (o_load != '0) || send_direct_taken;
    end
  end

  assign far_hold = txreq_loaded_r && (txreq_out.op == FREQ_ATOMIC);
  assign o_txreq_valid = txreq_held_valid && !far_hold;

  always_comb begin
    o_txreq = txreq_out;
    if (txreq_out.op == FREQ_ATOMIC) begin
      o_txreq.addr = i_atm_far_lookup.addr;
      o_txreq.aop = i_atm_far_lookup.aop;
      o_txreq.asize = i_atm_far_lookup.asize;
      o_txreq.operand = i_atm_far_lookup.operand;
      o_txreq.compare = i_atm_far_lookup.compare;
    end
  end

  assign far_comp = i_rxrsp_take && (i_rxrsp.op == FRXRSP_COMP)
      && (entry[rxrsp_entry].kind == KIND_ATOMIC_FAR) && !entry[rxrsp_entry].timed_out;
  assign tx_far_first = o_txreq_valid && i_txreq_ready && (txreq_out.op == FREQ_ATOMIC)
      && !entry[txreq_out.entry].sent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_comp_valid_r <= 1'b0;
      evt_far_r <= 1'b0;
    end else begin
      far_comp_valid_r <= far_comp;
      evt_far_r <= tx_far_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (far_comp) begin
      far_comp_r.line   <= entry[rxrsp_entry].txn[ATM_LINE_W-1:0];
      far_comp_r.result <= i_rxrsp.result;
      far_comp_r.poison <= i_rxrsp.result_poison;
    end
  end

  assign o_atm_far_comp_valid = far_comp_valid_r;
  assign o_atm_far_comp = far_comp_r;
  assign o_evt_atomic_far = evt_far_r;

  // WRITEBACK EVENT
  // Counted at the first send of the WriteBackFull flit, because a writeback that completes behind
  // a forwarded snoop is admitted but never reaches the home.
  logic evt_writeback_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_writeback_r <= 1'b0;
    end else begin
      evt_writeback_r <= o_txreq_valid && i_txreq_ready && (txreq_out.op == FREQ_WRITEBACK)
          && !txreq_out.reissue;
    end
  end

  assign o_evt_writeback = evt_writeback_r;

  // ASSERTIONS
  a_far_lookup_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txreq_valid && (txreq_out.op == FREQ_ATOMIC)
    |-> i_atm_far_lookup.line == entry[txreq_out.entry].txn[ATM_LINE_W-1:0]);

  // Any claimed writeback arriving stops the direct send, so the send never names an entry that
  // the writeback goes ahead of.
  a_direct_not_bumped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_direct_taken |-> !i_insert_ahead[send_entry]);

  a_far_comp_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_comp |-> entry[rxrsp_entry].phase == PH_HOME);

endmodule
