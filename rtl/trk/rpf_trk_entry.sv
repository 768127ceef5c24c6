// One request tracker entry with its chain link, home transaction and slice response
module rpf_trk_entry
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_evict_to_home,
    input logic [TIMER_W-1:0] i_timeout,
    input logic               i_tick,

    // ALLOCATION AND CHAIN
    input logic       i_alloc,
    input trk_alloc_t i_alloc_info,
    input logic       i_insert_ahead,
    input trk_id_t    i_insert_id,
    input logic       i_prev_freed,
    input logic       i_prev_replaced,
    input logic       i_clear_tail,

    // OUTPUT REGISTERS
    input logic i_check_load,
    input logic i_update_load,
    input logic i_update_direct,
    input logic i_tx_load,
    input logic i_tx_direct,
    input logic i_tx_accept,
    input logic i_rsp_load,
    input logic i_rsp_accept,
    input logic i_rsp_done,
    input logic i_ack_direct,
    input logic i_ack_load,
    input logic i_ack_accept,
    input logic i_ack_sent,
    input logic i_wdata_load,
    input logic i_wdata_accept,
    input logic i_line_free_load,
    input logic i_err_load,

    // DIRECTORY
    input logic     i_res_valid,
    input dir_res_e i_res,
    input gstate_e  i_res_state,
    input logic     i_lost,
    input logic     i_wb_taken,
    input logic     i_wb_keep_line,
    input logic     i_upgrade_block,

    // FABRIC
    input logic       i_rxrsp_valid,
    input frxrsp_op_e i_rxrsp_op,
    input fab_txn_t   i_rxrsp_dbid,
    input logic       i_rxdat_valid,
    input fab_txn_t   i_rxdat_dbid,
    input gstate_e    i_rxdat_state,
    input logic       i_reissue,
    input logic       i_first_beat,

    // TIMEOUTS OF ATOMIC-UNIT ENTRIES
    input  logic i_fire_hold,
    output logic o_fire_due,  // at the limit, whether or not answered this cycle
    output logic o_fire_req,

    output trk_entry_t o_entry,
    output trk_want_t  o_want,
    output trk_view_t  o_view,
    output logic       o_free
);

  trk_entry_t entry_r;
  trk_entry_t entry_upd;
  trk_entry_t entry_nxt;

  // CURRENT TRANSACTION
  logic read_kind;
  logic upgrade;
  logic write_op;
  logic evict_op;
  logic read_op;
  logic acquire;
  logic far;
  logic head;
  logic lost_now;
  logic bumped_now;

  assign read_kind = kind_is_read_class(entry_r.kind);
  assign upgrade = !entry_r.giveback && (entry_r.kind == KIND_CLEAN_UNIQUE) && !entry_r.as_ru;
  assign write_op = entry_r.giveback ? !entry_r.gb_evict
                                     : (entry_r.kind == KIND_WRITEBACK)
                                     || (entry_r.kind == KIND_CLAIMED_WB);
  assign evict_op = entry_r.giveback ? entry_r.gb_evict : (entry_r.kind == KIND_EVICT);
  assign read_op = !entry_r.giveback && read_kind && !upgrade && !far;
  assign acquire = (entry_r.kind == KIND_ATOMIC_ACQ);
  assign far = (entry_r.kind == KIND_ATOMIC_FAR);
  assign head = !entry_r.has_prev;
  assign lost_now = entry_r.lost || i_lost;
  assign bumped_now = entry_r.bumped || i_insert_ahead;

  // TIMER
  logic waiting;
  logic answered;
  logic fire;

  // A read's timer stops at its first CompData beat, because the home has answered by then.
  assign waiting = entry_r.busy && !entry_r.timed_out && (i_timeout != '0)
      && (((entry_r.phase == PH_HOME) && !(read_op && entry_r.beat_in))
          || (entry_r.phase == PH_WCOMP)
          || (((entry_r.phase == PH_WDATA) || (entry_r.phase == PH_WDATA_Q)) && !entry_r.comp_in));
  assign answered = i_rxrsp_valid || i_rxdat_valid;
  assign o_fire_due = waiting && ((entry_r.waited + 1'b1) >= {i_timeout, TICK_W'(0)});
  assign o_fire_req = o_fire_due && !answered;
  assign fire = o_fire_req && !i_fire_hold;

  // NEXT STATE
  always_comb begin
    entry_upd = entry_r;

    if (waiting && !answered) begin
      entry_upd.waited = entry_r.waited + 1'b1;
    end
    if (fire) begin
      entry_upd.timed_out = 1'b1;
      entry_upd.err_pend  = 1'b1;
      if (read_kind && !acquire && !far && !entry_r.giveback && (entry_r.rsp == RSP_NONE)) begin
        entry_upd.rsp = RSP_WANT;
      end
    end

    if (i_first_beat && (entry_r.phase == PH_HOME)) begin
      entry_upd.beat_in = 1'b1;
    end

    // slice response
    if (i_rsp_load) begin
      entry_upd.rsp = RSP_QUEUED;
    end
    if (i_rsp_accept) begin
      entry_upd.rsp = RSP_OUT;
    end
    if (i_rsp_done) begin
      entry_upd.rsp = RSP_DONE;
    end

    // side effects
    if (i_line_free_load) begin
      entry_upd.line_free = 1'b0;
    end
    if (i_err_load) begin
      entry_upd.err_pend = 1'b0;
    end
    if (i_lost) begin
      entry_upd.lost = 1'b1;
    end
    if (i_wb_taken) begin
      entry_upd.wb_taken = 1'b1;
      entry_upd.wb_keep_line = i_wb_keep_line;
    end

    // phase
    unique case (entry_r.phase)
      PH_CHAIN: begin
        if (i_check_load) begin
          entry_upd.phase  = PH_CHECK;
          entry_upd.bumped = i_insert_ahead;
        end
      end

      PH_HOLD: begin
        if (i_tick || i_insert_ahead) begin
          entry_upd.phase = PH_CHAIN;
        end
      end

      PH_CHECK: begin
        if (i_insert_ahead) begin
          entry_upd.bumped = 1'b1;
        end
        // A read or upgrade checked before a claimed writeback went ahead of it checks again
        // once that writeback is done, because its result did not see the claim.
        if (i_res_valid && read_kind && bumped_now) begin
          if (i_res == DRES_CONVERT) begin
            entry_upd.lost = 1'b1;
          end
          entry_upd.phase = PH_CHAIN;
        end else if (i_res_valid) begin
          unique case (i_res)
            DRES_DONE: begin
              entry_upd.phase = i_tx_direct ? PH_TXQ : PH_SEND;
              if (entry_r.kind == KIND_WRITEBACK) begin
                entry_upd.rsp = RSP_WANT;
              end
            end
            DRES_CONVERT: begin
              entry_upd.lost  = 1'b1;
              entry_upd.phase = PH_SEND;
            end
            DRES_WAIT: begin
              entry_upd.phase = bumped_now ? PH_CHAIN : PH_HOLD;
            end
            DRES_WB_TAKEN: begin
              entry_upd.rsp = RSP_WANT;
              entry_upd.line_free = 1'b1;
              entry_upd.phase = PH_DONE;
            end
            DRES_EVICT_DONE: begin
              entry_upd.rsp   = RSP_WANT;
              entry_upd.phase = (i_evict_to_home && (i_res_state != GS_I)) ? PH_SEND : PH_DONE;
            end
            default: begin
              entry_upd.phase = PH_CHAIN;
            end
          endcase
        end
      end

      PH_SEND: begin
        if (i_tx_load) begin
          entry_upd.phase = PH_TXQ;
          if ((entry_r.kind == KIND_CLEAN_UNIQUE) && lost_now) begin
            entry_upd.as_ru = 1'b1;
          end
        end else if (i_insert_ahead && read_kind && !entry_r.sent) begin
          entry_upd.phase = PH_CHAIN;
        end
      end

      PH_TXQ: begin
        if (i_tx_accept) begin
          entry_upd.phase = PH_HOME;
          entry_upd.sent  = 1'b1;
        end
      end

      PH_HOME: begin
        if (answered) begin
          entry_upd.reissue = 1'b0;
        end
        if (i_rxdat_valid) begin
          entry_upd.granted = i_rxdat_state;
          entry_upd.dbid = i_rxdat_dbid;
          if (entry_r.timed_out) begin
            entry_upd.phase = PH_ACK;
          end else if (acquire) begin
            // The fill went into the atomic unit as it was written, so the line goes back now.
            // The unit reports its first atomic in place of the slice's acceptance.
            entry_upd.rsp = RSP_OUT;
            entry_upd.line_free = 1'b1;
            entry_upd.phase = PH_RESPOND;
          end else begin
            entry_upd.phase = i_update_direct ? PH_UPDATING : PH_UPDATE;
          end
        end else if (i_rxrsp_valid) begin
          unique case (i_rxrsp_op)
            FRXRSP_RETRY_ACK: begin
              entry_upd.phase = PH_RETRY;
            end
            FRXRSP_DBID_RESP: begin
              entry_upd.dbid  = i_rxrsp_dbid;
              entry_upd.phase = PH_WDATA;
            end
            FRXRSP_COMP_FAILED: begin
              if (entry_r.timed_out) begin
                entry_upd.line_free = 1'b1;
                entry_upd.phase = PH_DONE;
              end else begin
                entry_upd.lost  = 1'b1;
                entry_upd.phase = PH_SEND;
              end
            end
            FRXRSP_COMP: begin
              if (far) begin
                entry_upd.phase = PH_DONE;
              end else if (evict_op) begin
                entry_upd.line_free = entry_r.giveback;
                entry_upd.phase = PH_DONE;
              end else begin
                entry_upd.granted = GS_U;
                entry_upd.dbid = i_rxrsp_dbid;
                entry_upd.phase = entry_r.timed_out ? PH_ACK : PH_UPDATE;
              end
            end
            default: begin
            end
          endcase
        end
      end

      PH_RETRY: begin
        if (i_reissue) begin
          entry_upd.phase   = PH_SEND;
          entry_upd.reissue = 1'b1;
        end
      end

      PH_WDATA: begin
        if (i_wdata_load) begin
          entry_upd.phase = PH_WDATA_Q;
        end
        if (i_rxrsp_valid) begin
          entry_upd.comp_in = 1'b1;
        end
      end

      PH_WDATA_Q: begin
        if (i_wdata_accept) begin
          entry_upd.phase = (entry_r.comp_in || i_rxrsp_valid) ? PH_DONE : PH_WCOMP;
        end else if (i_rxrsp_valid) begin
          entry_upd.comp_in = 1'b1;
        end
      end

      PH_WCOMP: begin
        if (i_rxrsp_valid) begin
          entry_upd.phase = PH_DONE;
        end
      end

      PH_UPDATE: begin
        if (i_update_load) begin
          entry_upd.phase = PH_UPDATING;
        end
      end

      PH_UPDATING: begin
        if (i_res_valid && (i_res == DRES_DONE)) begin
          entry_upd.rsp   = RSP_WANT;
          entry_upd.phase = PH_RESPOND;
          if (upgrade) begin
            entry_upd.line_free = 1'b1;
          end
        end else if (i_res_valid) begin
          entry_upd.phase = PH_UPDATE;
        end
      end

      PH_RESPOND: begin
        if (i_rsp_done) begin
          entry_upd.phase = i_ack_direct ? PH_ACK_Q : PH_ACK;
        end
      end

      PH_ACK: begin
        if (i_ack_load) begin
          entry_upd.phase = PH_ACK_Q;
        end
      end

      PH_ACK_Q: begin
        if (i_ack_accept) begin
          entry_upd.phase = PH_ACK_OUT;
        end
      end

      // The transaction ends at the home only when the CompAck has left on TXRSP, so neither the
      // entry nor the next request of its granule may go on before that.
      PH_ACK_OUT: begin
        // After a timeout the slice never received the granule, so it goes back to the home.
        if (i_ack_sent && entry_r.timed_out) begin
          entry_upd.giveback = 1'b1;
          entry_upd.gb_evict = (entry_r.granted != GS_U) || upgrade;
          entry_upd.wb_taken = 1'b0;
          entry_upd.wb_keep_line = 1'b0;
          entry_upd.phase = PH_SEND;
        end else if (i_ack_sent) begin
          entry_upd.phase = PH_DONE;
        end
      end

      default: begin
      end
    endcase

  end

  // An entry leaves at the edge of its last event once it is the head of its chain.
  // The free is decoded from the few events that can end an entry, not from the next phase,
  // because the free moves the chain links of other entries and the full next-state decode of
  // the fabric and directory inputs does not fit in front of them. a_free_exact holds the two
  // forms equal.
  logic to_done;
  logic rsp_clear;

  assign to_done = (entry_r.phase == PH_DONE)
      || ((entry_r.phase == PH_HOME) && i_rxrsp_valid && (i_rxrsp_op == FRXRSP_COMP)
          && (far || (evict_op && !entry_r.giveback)))
      || ((entry_r.phase == PH_WDATA_Q) && i_wdata_accept && (entry_r.comp_in || i_rxrsp_valid))
      || ((entry_r.phase == PH_WCOMP) && i_rxrsp_valid)
      || ((entry_r.phase == PH_ACK_OUT) && i_ack_sent && !entry_r.timed_out);
  assign rsp_clear = i_rsp_done || (entry_r.rsp == RSP_NONE) || (entry_r.rsp == RSP_DONE);
  assign o_free = entry_r.busy && head && to_done && (!entry_r.line_free || i_line_free_load)
      && (!entry_r.err_pend || i_err_load) && rsp_clear;

  // The chain link is kept out of the block above because the free of one entry moves the link
  // of the next, and a shared block would close a loop through the entries.
  always_comb begin
    entry_nxt = entry_upd;
    if (i_insert_ahead) begin
      entry_nxt.has_prev = 1'b1;
      entry_nxt.prev = i_insert_id;
    end else if (entry_r.has_prev && i_prev_freed) begin
      if (i_prev_replaced) begin
        entry_nxt.prev = i_insert_id;
      end else begin
        entry_nxt.has_prev = 1'b0;
      end
    end
    if (i_clear_tail) begin
      entry_nxt.is_tail = 1'b0;
    end
    if (o_free) begin
      entry_nxt.busy = 1'b0;
    end

    if (i_alloc) begin
      entry_nxt = '0;
      entry_nxt.busy = 1'b1;
      entry_nxt.kind = i_alloc_info.kind;
      entry_nxt.port = i_alloc_info.port;
      entry_nxt.txn = i_alloc_info.txn;
      entry_nxt.granule = i_alloc_info.granule;
      entry_nxt.dslice = i_alloc_info.dslice;
      entry_nxt.line = i_alloc_info.line;
      entry_nxt.has_prev = i_alloc_info.has_prev;
      entry_nxt.prev = i_alloc_info.prev;
      entry_nxt.is_tail = i_alloc_info.is_tail;
      entry_nxt.proto_err = i_alloc_info.proto_err;
      if (i_alloc_info.proto_err) begin
        // Answered SRSP_ERROR at once. Its line goes back, and the entry leaves once it is the
        // head of its chain and the error is reported.
        entry_nxt.phase = PH_DONE;
        entry_nxt.rsp = RSP_WANT;
        entry_nxt.err_pend = 1'b1;
        entry_nxt.line_free = kind_is_read_class(i_alloc_info.kind)
            || (i_alloc_info.kind == KIND_WRITEBACK);
      end else if (i_alloc_info.kind == KIND_CLAIMED_WB) begin
        entry_nxt.phase = PH_SEND;
      end else if (i_alloc_info.check_issued) begin
        entry_nxt.phase = PH_CHECK;
      end else begin
        entry_nxt.phase = PH_CHAIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      entry_r <= entry_nxt;
    end
  end

  // ISSUE REQUESTS
  // The guard reads the registered lost flag only. A mark arriving in the same cycle keeps the
  // upgrade blocked one cycle longer, and the directory commands stay off the TXREQ choice.
  logic would_upgrade;

  assign would_upgrade = !entry_r.giveback && (entry_r.kind == KIND_CLEAN_UNIQUE)
      && !entry_r.as_ru && !entry_r.lost;

  always_comb begin
    o_want.check = entry_r.busy && (entry_r.phase == PH_CHAIN) && head;
    o_want.update = entry_r.busy && (entry_r.phase == PH_UPDATE);
    o_want.tx = entry_r.busy && (entry_r.phase == PH_SEND) && head
        && !(would_upgrade && i_upgrade_block);
    o_want.rsp = entry_r.busy && (entry_r.rsp == RSP_WANT);
    o_want.ack = entry_r.busy && (entry_r.phase == PH_ACK)
        && (entry_r.timed_out || (entry_r.rsp == RSP_DONE));
    o_want.wdata = entry_r.busy && (entry_r.phase == PH_WDATA);
    o_want.line_free = entry_r.busy && entry_r.line_free;
    o_want.err = entry_r.busy && entry_r.err_pend;
  end

  // VIEW
  always_comb begin
    o_view = '0;

    if (entry_r.giveback) begin
      o_view.tx_op = entry_r.gb_evict ? FREQ_EVICT : FREQ_WRITEBACK;
    end else begin
      unique case (entry_r.kind)
        KIND_READ_SHARED: o_view.tx_op = FREQ_READ_SHARED;
        KIND_READ_UNIQUE: o_view.tx_op = FREQ_READ_UNIQUE;
        KIND_CLEAN_UNIQUE: begin
          o_view.tx_op = (entry_r.as_ru || lost_now) ? FREQ_READ_UNIQUE : FREQ_CLEAN_UNIQUE;
        end
        KIND_EVICT: o_view.tx_op = FREQ_EVICT;
        KIND_ATOMIC_ACQ: o_view.tx_op = FREQ_READ_UNIQUE;
        KIND_ATOMIC_FAR: o_view.tx_op = FREQ_ATOMIC;
        default: o_view.tx_op = FREQ_WRITEBACK;
      endcase
    end

    unique case (entry_r.kind)
      KIND_READ_SHARED: o_view.dir_req = DREQ_READ_SHARED;
      KIND_READ_UNIQUE: o_view.dir_req = DREQ_READ_UNIQUE;
      KIND_CLEAN_UNIQUE: o_view.dir_req = entry_r.as_ru ? DREQ_READ_UNIQUE : DREQ_CLEAN_UNIQUE;
      KIND_EVICT: o_view.dir_req = DREQ_EVICT;
      KIND_ATOMIC_ACQ: o_view.dir_req = DREQ_ATOMIC_ACQ;
      KIND_ATOMIC_FAR: o_view.dir_req = DREQ_ATOMIC_FAR;
      default: o_view.dir_req = DREQ_WRITEBACK;
    endcase

    o_view.rsp_state = GS_I;
    if (entry_r.proto_err) begin
      o_view.rsp_op = SRSP_ERROR;
    end else if (entry_r.kind == KIND_WRITEBACK) begin
      o_view.rsp_op = SRSP_WB_COMP;
    end else if (entry_r.kind == KIND_EVICT) begin
      o_view.rsp_op = SRSP_COMP;
    end else if (entry_r.timed_out) begin
      o_view.rsp_op = SRSP_DATA;
      o_view.rsp_poison_all = 1'b1;
    end else if (upgrade) begin
      o_view.rsp_op = SRSP_COMP;
      o_view.rsp_state = GS_U;
    end else begin
      o_view.rsp_op = SRSP_DATA;
      o_view.rsp_state = entry_r.granted;
      o_view.rsp_has_data = 1'b1;
      o_view.rsp_free_line = 1'b1;
    end

    o_view.wdata_valid = !entry_r.wb_taken;
    o_view.wdata_free = !entry_r.wb_taken || entry_r.wb_keep_line;

    o_view.expect_rxdat = entry_r.busy && read_op
        && ((entry_r.phase == PH_TXQ) || (entry_r.phase == PH_HOME));
    o_view.expect_comp = entry_r.busy
        && (((entry_r.phase == PH_HOME) && (evict_op || upgrade || far))
            || (write_op && !entry_r.comp_in
                && (entry_r.phase inside {PH_WDATA, PH_WDATA_Q, PH_WCOMP})));
    o_view.expect_comp_failed = entry_r.busy && (entry_r.phase == PH_HOME) && upgrade;
    o_view.expect_dbid = entry_r.busy && (entry_r.phase == PH_HOME) && write_op;
    o_view.expect_retry = entry_r.busy && (entry_r.phase == PH_HOME) && !entry_r.reissue;

    o_view.wb_claimed = entry_r.busy && write_op && !entry_r.wb_taken
        && (entry_r.phase inside {PH_SEND, PH_TXQ, PH_HOME, PH_RETRY});
    o_view.wb_unacked = entry_r.busy && (entry_r.kind == KIND_CLAIMED_WB) && !entry_r.wb_taken
        && !entry_r.timed_out && !entry_r.comp_in
        && (entry_r.phase inside {PH_WDATA, PH_WDATA_Q, PH_WCOMP});
    o_view.upgrade_unsent = entry_r.busy && upgrade && !entry_r.lost
        && ((entry_r.phase == PH_SEND) || (entry_r.phase == PH_RETRY));
    o_view.upgrade_at_home = entry_r.busy && upgrade
        && ((((entry_r.phase == PH_TXQ) || (entry_r.phase == PH_HOME)) && !entry_r.lost)
            || (entry_r.phase == PH_UPDATE) || (entry_r.phase == PH_UPDATING));
    // CompAck still owed counts too, so a recall claim never reaches the home ahead of it
    // SRSP_ERROR holds no snoop or recall message.
    o_view.rsp_unaccepted = entry_r.busy && !entry_r.proto_err
        && ((entry_r.rsp inside {RSP_WANT, RSP_QUEUED, RSP_OUT})
            || (entry_r.phase inside {PH_ACK, PH_ACK_Q, PH_ACK_OUT}));
    o_view.read_class = entry_r.busy && read_kind;
  end

  assign o_entry = entry_r;

  // ASSERTIONS
  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !entry_r.busy);

  a_loads_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_check_load || o_want.check) && (!i_update_load || o_want.update)
    && (!i_tx_load || o_want.tx) && (!i_rsp_load || o_want.rsp)
    && (!i_ack_load || o_want.ack) && (!i_wdata_load || o_want.wdata));

  a_accepts_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_tx_accept || (entry_r.phase == PH_TXQ)) && (!i_rsp_accept || (entry_r.rsp == RSP_QUEUED))
    && (!i_ack_accept || (entry_r.phase == PH_ACK_Q))
    && (!i_wdata_accept || (entry_r.phase == PH_WDATA_Q)));

  a_tx_direct_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_direct |-> i_res_valid && (i_res == DRES_DONE) && (entry_r.phase == PH_CHECK) && head
                    && !bumped_now && (entry_r.kind inside {KIND_READ_SHARED, KIND_READ_UNIQUE}));

  a_update_direct_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update_direct |-> i_rxdat_valid && (entry_r.phase == PH_HOME) && !entry_r.timed_out);

  a_ack_sent_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_sent |-> entry_r.busy && (entry_r.phase == PH_ACK_OUT));

  // A slice response is done at its hand-off to the crossbar, an acquisition's at its first atomic.
  a_rsp_done_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_done |-> entry_r.busy && ((entry_r.rsp == RSP_OUT) || i_rsp_accept));

  a_handoff_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_accept |-> i_rsp_done);

  a_reissue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reissue |-> entry_r.busy && (entry_r.phase == PH_RETRY));

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> entry_r.busy && (entry_r.phase inside {PH_CHECK, PH_UPDATING}));

  a_check_result_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && (entry_r.phase == PH_CHECK) |->
      ((entry_r.kind inside {KIND_READ_SHARED, KIND_READ_UNIQUE, KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR})
          && (i_res inside {DRES_DONE, DRES_WAIT}))
      || ((entry_r.kind == KIND_CLEAN_UNIQUE)
          && (i_res inside {DRES_DONE, DRES_CONVERT, DRES_WAIT}))
      || ((entry_r.kind == KIND_WRITEBACK) && (i_res inside {DRES_DONE, DRES_WB_TAKEN, DRES_WAIT}))
      || ((entry_r.kind == KIND_EVICT) && (i_res inside {DRES_EVICT_DONE, DRES_WAIT})));

  a_update_result_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && (entry_r.phase == PH_UPDATING) |-> i_res inside {DRES_DONE, DRES_REPLAY});

  a_fire_hold_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire_hold |-> acquire || far);

  a_wb_taken_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_taken |-> o_view.wb_claimed);

  // An entry answered SRSP_ERROR makes no check, update or request.
  a_proto_err_inert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_r.busy && entry_r.proto_err |-> (entry_r.phase == PH_DONE) && !o_want.check
        && !o_want.update && !o_want.tx && !o_want.ack && !o_want.wdata && !i_res_valid);

  a_send_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_load |-> head);

  a_claim_ahead_of_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert_ahead |-> entry_r.busy && head && !i_tx_load && (entry_r.phase != PH_TXQ)
                       && (!entry_r.sent || (entry_r.phase == PH_DONE)));

  a_free_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free == (entry_r.busy && head && (entry_upd.phase == PH_DONE) && !entry_upd.line_free
               && !entry_upd.err_pend
               && ((entry_upd.rsp == RSP_NONE) || (entry_upd.rsp == RSP_DONE))));

  a_fabric_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_rxdat_valid || o_view.expect_rxdat) && !(i_rxdat_valid && i_rxrsp_valid));

  // Grants that CompAck answers, counted for the one-ack rule
`ifndef SYNTHESIS
  logic ack_owed_r;
  logic grant_in;

  assign grant_in = (entry_r.phase == PH_HOME)
      && (i_rxdat_valid || (i_rxrsp_valid && (i_rxrsp_op == FRXRSP_COMP) && upgrade));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_alloc) begin
      ack_owed_r <= 1'b0;
    end else if (grant_in) begin
      ack_owed_r <= 1'b1;
    end else if (i_ack_accept) begin
      ack_owed_r <= 1'b0;
    end
  end

  a_one_ack_per_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_accept |-> ack_owed_r);

  a_no_grant_while_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_in |-> !ack_owed_r);
`endif

  // COVER POINTS
`ifndef SYNTHESIS
  logic   chained_r;  // admitted behind another request of its granule
  logic   check_res;

  assign check_res = i_res_valid && (entry_r.phase == PH_CHECK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chained_r <= 1'b0;
    end else if (i_alloc) begin
      chained_r <= i_alloc_info.has_prev;
    end
  end

  c_check_read_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_READ_SHARED));

  c_check_read_unique :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_READ_UNIQUE));

  c_check_clean_unique :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_CLEAN_UNIQUE));

  c_check_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_WRITEBACK));

  c_check_evict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_EVICT));

  c_check_atomic_acq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_ATOMIC_ACQ));

  c_check_at_admission :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc && i_alloc_info.check_issued);

  c_check_at_chain_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_load && (entry_r.phase == PH_CHAIN) && chained_r);

  c_check_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (i_res == DRES_WAIT));

  c_upgrade_converted_at_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_CLEAN_UNIQUE) && (i_res == DRES_CONVERT));

  c_upgrade_lost_after_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lost && (entry_r.kind == KIND_CLEAN_UNIQUE)
    && !(entry_r.phase inside {PH_CHAIN, PH_HOLD, PH_CHECK}));

  c_upgrade_comp_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    upgrade && i_rxrsp_valid && (i_rxrsp_op == FRXRSP_COMP_FAILED));

  c_writeback_claimed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_WRITEBACK) && (i_res == DRES_DONE));

  c_writeback_data_gone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_res && (entry_r.kind == KIND_WRITEBACK) && (i_res == DRES_WB_TAKEN));

  c_writeback_taken_by_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_taken);

  c_claimed_writeback_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_accept && (entry_r.kind == KIND_CLAIMED_WB));

  c_retry_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rxrsp_valid && (i_rxrsp_op == FRXRSP_RETRY_ACK));

  c_reissue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reissue);

  c_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire);
`endif

endmodule
