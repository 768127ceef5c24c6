// Request tracker with per-granule chains between the slice crossbar, the directory and the home
module rpf_req_tracker
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Only the Evict and timeout fields of the configuration concern the tracker.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // ADMISSION
    input  logic         i_adm_valid,
    output logic         o_adm_ready_read,
    output logic         o_adm_ready_wb,
    input  trk_adm_t     i_adm,
    input  fence_stamp_t i_adm_stamp,
    input  logic         i_adm_far,

    // SLICE RESPONSES
    output logic                      o_rsp_valid,
    input  logic                      i_rsp_ready,
    output trk_rsp_t                  o_rsp,
    output granule_t                  o_rsp_granule,
    input  logic                      i_rsp_done_valid,
    input  trk_id_t                   i_rsp_done_entry,
    input  rsp_seq_t [NUM_SLICES-1:0] i_rsp_cleared,

    // LINE BUFFER
    input  logic     i_lb_alloc_ready,
    input  line_id_t i_lb_alloc_line,
    output logic     o_lb_alloc,
    output logic     o_lb_free_valid,
    output line_id_t o_lb_free_line,

    // FABRIC PORT
    output logic       o_txreq_valid,
    input  logic       i_txreq_ready,
    output trk_txreq_t o_txreq,
    input  logic       i_reissue_valid,
    input  trk_id_t    i_reissue_entry,
    output logic       o_ack_valid,
    input  logic       i_ack_ready,
    output fab_txn_t   o_ack_dbid,
    output trk_id_t    o_ack_entry,
    input  logic       i_acked_valid,
    input  trk_id_t    i_acked_entry,
    output logic       o_wdata_valid,
    input  logic       i_wdata_ready,
    output fab_wdata_t o_wdata,
    input  logic       i_rxrsp_valid,
    // Credit types are for the fabric port, and fill poison stays in the line.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_rxrsp_t i_rxrsp,
    input  logic       i_rxdat_valid,
    input  trk_rxdat_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trk_id_t    i_lookup_entry,
    output line_id_t   o_lookup_line,
    output logic       o_lookup_ok,
    output granule_t   o_lookup_granule,
    input  logic       i_first_beat_valid,
    input  trk_id_t    i_first_beat_entry,

    // DIRECTORY SLICES
    output logic     [NUM_DIR_SLICES-1:0] o_dir_check_valid,
    input  logic     [NUM_DIR_SLICES-1:0] i_dir_check_ready,
    output dir_op_t  [NUM_DIR_SLICES-1:0] o_dir_check,
    output logic     [NUM_DIR_SLICES-1:0] o_dir_update_valid,
    input  logic     [NUM_DIR_SLICES-1:0] i_dir_update_ready,
    output dir_op_t  [NUM_DIR_SLICES-1:0] o_dir_update,
    input  logic     [NUM_DIR_SLICES-1:0] i_dir_res_valid,
    input  dir_res_t [NUM_DIR_SLICES-1:0] i_dir_res,
    input  logic     [NUM_DIR_SLICES-1:0] i_dir_cmd_valid,
    input  trk_cmd_t [NUM_DIR_SLICES-1:0] i_dir_cmd,
    input  granule_t [NUM_DIR_SLICES-1:0] i_cam_granule,
    output trk_cam_t [NUM_DIR_SLICES-1:0] o_cam,

    // RECALL ENGINE
    input  logic     i_rcl_cam_valid,
    input  granule_t i_rcl_cam_granule,
    output trk_cam_t o_rcl_cam,
    input  logic     i_rcl_lost_valid,
    input  trk_id_t  i_rcl_lost_entry,
    input  logic     i_rcl_wb_valid,
    output logic     o_rcl_wb_ready,
    input  rcl_wb_t  i_rcl_wb,

    // ATOMIC UNIT
    input  logic          i_atm_exec_valid,
    input  atm_line_t     i_atm_exec_line,
    output atm_line_t     o_atm_far_lookup_line,
    // The lookup's line is the one asked for.
    /* verilator lint_off UNUSEDSIGNAL */
    input  atm_far_t      i_atm_far_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_atm_far_comp_valid,
    output atm_far_comp_t o_atm_far_comp,
    output logic          o_atm_tmo_valid,
    output atm_line_t     o_atm_tmo_line,

    // ERRORS AND EVENTS
    output err_event_t o_err,
    output logic       o_evt_read,
    output logic       o_evt_writeback,
    output logic       o_evt_atomic_far,

    // FENCE ENGINE
    output logic         [NUM_DIR_SLICES-1:0] o_fence_take_valid,
    output fence_stamp_t [NUM_DIR_SLICES-1:0] o_fence_take_stamp,
    output logic                              o_fence_perf_valid,
    output fence_stamp_t                      o_fence_perf
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned D = NUM_DIR_SLICES;

  // ENTRY STATE
  trk_entry_t         entry           [N];
  trk_want_t          want            [N];
  trk_view_t          view            [N];
  logic       [N-1:0] free_vec;
  logic       [N-1:0] busy;
  logic       [N-1:0] read_class;
  granule_t           entry_granule   [N];
  line_id_t           entry_line      [N];
  logic       [N-1:0] wb_claimed;
  logic       [N-1:0] wb_unacked;
  logic       [N-1:0] upgrade_unsent;
  logic       [N-1:0] upgrade_at_home;
  logic       [N-1:0] rsp_unaccepted;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      busy[index] = entry[index].busy;
      read_class[index] = view[index].read_class;
      entry_granule[index] = entry[index].granule;
      entry_line[index] = entry[index].line;
      wb_claimed[index] = view[index].wb_claimed;
      wb_unacked[index] = view[index].wb_unacked;
      upgrade_unsent[index] = view[index].upgrade_unsent;
      upgrade_at_home[index] = view[index].upgrade_at_home;
      rsp_unaccepted[index] = view[index].rsp_unaccepted;
    end
  end

  // TICK
  logic [TICK_W-1:0] prescale_r;
  logic              tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
    end else begin
      prescale_r <= prescale_r + 1'b1;
    end
  end

  assign tick = &prescale_r;

  // ADMISSION
  logic       [N-1:0] alloc_adm;
  logic       [N-1:0] alloc_rcl;
  trk_alloc_t         adm_info;
  trk_alloc_t         rcl_info;
  trk_id_t            adm_slot;
  trk_id_t            rcl_slot;
  logic       [N-1:0] insert_ahead;
  logic       [N-1:0] clear_tail;
  logic       [N-1:0] tx_block;
  logic       [D-1:0] adm_check_offer;
  dir_op_t            adm_check;
  logic       [D-1:0] check_direct;
  logic               adm_slot_repeat;  // a response slot still owes the port this granule

  rpf_trk_admit #(
      .N(N),
      .D(D)
  ) u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_adm_valid     (i_adm_valid),
      .o_adm_ready_read(o_adm_ready_read),
      .o_adm_ready_wb  (o_adm_ready_wb),
      .i_adm           (i_adm),
      .i_adm_far       (i_adm_far),
      .i_lb_alloc_ready(i_lb_alloc_ready),
      .i_lb_alloc_line (i_lb_alloc_line),
      .o_lb_alloc      (o_lb_alloc),
      .i_rcl_wb_valid  (i_rcl_wb_valid),
      .o_rcl_wb_ready  (o_rcl_wb_ready),
      .i_rcl_wb        (i_rcl_wb),
      .i_entry         (entry),
      .i_reads         (read_class),
      .i_slot_repeat   (adm_slot_repeat),
      .i_free          (free_vec),
      .o_check_offer   (adm_check_offer),
      .o_check         (adm_check),
      .i_check_taken   (check_direct),
      .o_alloc_adm     (alloc_adm),
      .o_alloc_rcl     (alloc_rcl),
      .o_adm_info      (adm_info),
      .o_rcl_info      (rcl_info),
      .o_adm_slot      (adm_slot),
      .o_rcl_slot      (rcl_slot),
      .o_insert_ahead  (insert_ahead),
      .o_clear_tail    (clear_tail),
      .o_rcl_block     (tx_block),
      .o_evt_read      (o_evt_read)
  );

  // CHAIN LINKS
  logic [N-1:0] prev_freed;
  logic [N-1:0] prev_replaced;
  logic [N-1:0] upgrade_block;
  logic [N-1:0] upgrade_seen;
  logic [N-1:0] upgrade_seen_r;
  logic [N-1:0] rcl_cam_match;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      prev_freed[index] = free_vec[entry[index].prev];
      prev_replaced[index] = insert_ahead[entry[index].prev];
    end
  end

  // An upgrade that the recall port has just seen unsent waits two cycles for the recall engine
  // to mark it lost, because a CleanUnique must not leave once the recall has taken its copy.
  assign upgrade_seen  = i_rcl_cam_valid ? rcl_cam_match & upgrade_unsent : '0;
  assign upgrade_block = upgrade_seen | upgrade_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upgrade_seen_r <= '0;
    end else begin
      upgrade_seen_r <= upgrade_seen;
    end
  end

  // FABRIC RESPONSES
  trk_id_t rxrsp_entry;
  logic    rxrsp_expected;
  logic    rxrsp_take;
  logic    rxdat_take;
  logic    unknown_rsp;
  logic    unknown_dat;

  assign rxrsp_entry = i_rxrsp.entry;
  assign rxdat_take  = i_rxdat_valid && view[i_rxdat.entry].expect_rxdat;

  always_comb begin
    unique case (i_rxrsp.op)
      FRXRSP_COMP: rxrsp_expected = view[rxrsp_entry].expect_comp;
      FRXRSP_COMP_FAILED: rxrsp_expected = view[rxrsp_entry].expect_comp_failed;
      FRXRSP_DBID_RESP: rxrsp_expected = view[rxrsp_entry].expect_dbid;
      FRXRSP_RETRY_ACK: rxrsp_expected = view[rxrsp_entry].expect_retry;
      default: rxrsp_expected = 1'b0;
    endcase
  end

  assign rxrsp_take = i_rxrsp_valid && rxrsp_expected
      && !(rxdat_take && (i_rxdat.entry == i_rxrsp.entry));

  // The same decode per entry, with the fill matched by each entry's own index and not by a
  // selection on the fill's entry field, because the entry's free follows it.
  logic [N-1:0] rxrsp_hit;
  logic [N-1:0] rxdat_hit;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      rxdat_hit[index] = i_rxdat_valid && (i_rxdat.entry == trk_id_t'(index))
          && view[index].expect_rxdat;
      rxrsp_hit[index] = i_rxrsp_valid && (i_rxrsp.entry == trk_id_t'(index)) && rxrsp_expected
          && !rxdat_hit[index];
    end
  end
  assign unknown_rsp = i_rxrsp_valid && !rxrsp_take;
  assign unknown_dat = i_rxdat_valid && !rxdat_take;

  // DIRECTORY RESULTS AND COMMANDS
  logic     [N-1:0] res_hit;
  dir_res_e         res_code     [N];
  gstate_e          res_state    [N];
  logic     [N-1:0] lost_hit;
  logic     [N-1:0] wb_taken_hit;
  logic     [N-1:0] wb_keep_hit;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      res_hit[index] = 1'b0;
      res_code[index] = DRES_DONE;
      res_state[index] = GS_I;
      lost_hit[index] = i_rcl_lost_valid && (i_rcl_lost_entry == trk_id_t'(index));
      wb_taken_hit[index] = 1'b0;
      wb_keep_hit[index] = 1'b0;
      for (int unsigned slice = 0; slice < D; slice++) begin
        if (i_dir_res_valid[slice] && (i_dir_res[slice].tag == tag_of_entry(
                trk_id_t'(index)
            )) && (i_dir_res[slice].opc inside {DOP_CHECK, DOP_COMPLETE})) begin
          res_hit[index]   = 1'b1;
          res_code[index]  = i_dir_res[slice].res;
          res_state[index] = i_dir_res[slice].state;
        end
        if (i_dir_cmd_valid[slice] && (i_dir_cmd[slice].entry == trk_id_t'(index))) begin
          if (i_dir_cmd[slice].cmd == TCMD_MARK_LOST) begin
            lost_hit[index] = 1'b1;
          end else if (i_dir_cmd[slice].cmd != TCMD_WB_INHERITED) begin
            wb_taken_hit[index] = 1'b1;
            wb_keep_hit[index]  = i_dir_cmd[slice].cmd == TCMD_WB_SUPERSEDED;
          end
        end
      end
    end
  end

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
  localparam int unsigned S = NUM_RSP_SLOTS;

  logic      [S-1:0] slot_valid_r;
  logic      [S-1:0] slot_holds_r;  // not an SRSP_ERROR, so snoop and recall messages wait
  logic      [S-1:0] slot_holding;
  logic      [S-1:0] slot_out_r;  // handed to the crossbar
  logic      [S-1:0] slot_done_r;  // last flit accepted by the slice
  logic      [S-1:0] slot_release;
  logic      [S-1:0] slot_repeat;  // the admitted request repeats this response's granule
  slice_id_t         slot_port_r   [S];
  rsp_seq_t          slot_seq_r    [S];
  rsp_seq_t          handoff_seq_r [NUM_SLICES];
  rsp_seq_t          cleared_r     [NUM_SLICES];
  rsp_slot_t         handoff_slot;
  logic              rsp_load_holds;
  granule_t          slot_granule_r[S];
  rsp_slot_t         slot_pick;
  logic              slot_avail;
  logic              rsp_loaded;
  granule_t          rsp_load_granule;
  slice_id_t         rsp_load_port;
  trk_id_t           rsp_load_idx;
  trk_id_t           rsp_owner_r;
  logic              rsp_handoff;

  // OUTPUT CHANNELS
  logic       [N-1:0] check_load;
  logic       [N-1:0] update_load;
  logic       [N-1:0] tx_load;
  logic       [N-1:0] tx_accept;
  logic       [N-1:0] rsp_load;
  logic       [N-1:0] rsp_accept;
  logic       [N-1:0] ack_load;
  logic       [N-1:0] ack_accept;
  logic       [N-1:0] wdata_load;
  logic       [N-1:0] wdata_accept;
  logic       [N-1:0] line_free_load;
  logic       [N-1:0] err_load;

  dir_op_t            check_payload  [N];
  dir_op_t            update_payload [N];
  trk_txreq_t         tx_payload     [N];
  trk_rsp_t           rsp_payload    [N];
  trk_ack_t           ack_payload    [N];
  fab_wdata_t         wdata_payload  [N];
  line_id_t           free_payload   [N];
  logic       [N-1:0] tx_want;
  logic       [N-1:0] rsp_want;
  logic       [N-1:0] ack_want;
  logic       [N-1:0] wdata_want;
  logic       [N-1:0] line_free_want;
  logic       [N-1:0] err_want;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      check_payload[index] = '{
          opc: DOP_CHECK,
          granule: entry[index].granule,
          tag: tag_of_entry(trk_id_t'(index)),
          req: view[index].dir_req,
          snp_op: FSNP_SHARED,
          state: GS_I,
          dirty: 1'b0,
          line: entry[index].line
      };
      update_payload[index] = check_payload[index];
      update_payload[index].opc = DOP_COMPLETE;
      update_payload[index].state = entry[index].granted;

      tx_payload[index] = '0;
      tx_payload[index].op = view[index].tx_op;
      tx_payload[index].entry = trk_id_t'(index);
      tx_payload[index].addr = {entry[index].granule, GRANULE_OFFSET'(0)};
      tx_payload[index].reissue = entry[index].reissue;

      rsp_payload[index] = '{
          port: entry[index].port,
          entry: trk_id_t'(slot_pick),
          op: view[index].rsp_op,
          txn: entry[index].txn,
          state: view[index].rsp_state,
          has_data: view[index].rsp_has_data,
          poison_all: view[index].rsp_poison_all,
          free_line: view[index].rsp_free_line,
          line: entry[index].line
      };

      ack_payload[index] = '{dbid: entry[index].dbid, entry: trk_id_t'(index)};
      wdata_payload[index] = '{
          dbid: entry[index].dbid,
          line: entry[index].line,
          data_valid: view[index].wdata_valid,
          free_line: view[index].wdata_free
      };
      free_payload[index] = entry[index].line;

      tx_want[index] = want[index].tx;
      rsp_want[index] = want[index].rsp && slot_avail;
      ack_want[index] = want[index].ack;
      wdata_want[index] = want[index].wdata;
      line_free_want[index] = want[index].line_free;
      err_want[index] = want[index].err;
    end
  end

  // DIRECT OFFERS
  // A completed fill goes straight into the update register of its directory slice, and a read
  // checked clean straight into the TXREQ register, when no waiting entry asks for them. Each
  // saves a cycle of entry occupancy on every read. Any claimed writeback arriving stops the
  // direct send, because its granule match over the entries does not fit in front of the
  // TXREQ register. The read then sends from its entry a cycle later.
  trk_id_t         fill_entry;
  logic            fill_offer;
  dir_op_t         fill_update;
  logic    [D-1:0] update_offer;
  logic    [D-1:0] update_direct_d;
  logic    [N-1:0] update_direct;
  logic    [D-1:0] send_ok;
  trk_id_t [D-1:0] send_idx;
  logic            send_offer;
  trk_id_t         send_entry;
  logic            send_direct_taken;
  logic    [N-1:0] send_direct;
  assign fill_entry = i_rxdat.entry;
  assign fill_offer = rxdat_take && (entry[fill_entry].phase == PH_HOME)
      && !entry[fill_entry].timed_out && (entry[fill_entry].kind != KIND_ATOMIC_ACQ);

  always_comb begin
    fill_update = update_payload[fill_entry];
    fill_update.state = i_rxdat.state;
    for (int unsigned slice = 0; slice < D; slice++) begin
      update_offer[slice] = fill_offer && (entry[fill_entry].dslice == dslice_id_t'(slice));
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      update_direct[index] = (update_direct_d != '0) && (fill_entry == trk_id_t'(index));
    end
  end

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
          !entry[send_idx[slice]].has_prev && !entry[send_idx[slice]].bumped &&
          !insert_ahead[send_idx[slice]] && !i_rcl_wb_valid;
      if (send_ok[slice]) begin
        send_offer = 1'b1;
        send_entry = send_idx[slice];
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      send_direct[index] = send_direct_taken && (send_entry == trk_id_t'(index));
    end
  end

  // Checks and updates go out per directory slice, so one slice backing up holds no other.
  logic [N-1:0] check_want   [D];
  logic [N-1:0] update_want  [D];
  logic [N-1:0] check_load_d [D];
  logic [N-1:0] update_load_d[D];
  logic [N-1:0] check_acc_d  [D];
  logic [N-1:0] update_acc_d [D];

  // Responses, write data and line frees take no bypass.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] bypass_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar slice = 0; slice < D; slice++) begin : g_dir
    always_comb begin
      for (int unsigned index = 0; index < N; index++) begin
        check_want[slice][index] = want[index].check
            && (entry[index].dslice == dslice_id_t'(slice));
        update_want[slice][index] = want[index].update
            && (entry[index].dslice == dslice_id_t'(slice));
      end
    end

    rpf_trk_issue #(
        .N(N),
        .PAYLOAD_T(dir_op_t)
    ) u_check (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_want          (check_want[slice]),
        .i_payload       (check_payload),
        .i_bypass_valid  (adm_check_offer[slice]),
        .i_bypass_idx    (adm_slot),
        .i_bypass_payload(adm_check),
        .i_ready         (i_dir_check_ready[slice]),
        .o_valid         (o_dir_check_valid[slice]),
        .o_payload       (o_dir_check[slice]),
        .o_load          (check_load_d[slice]),
        .o_bypass_taken  (check_direct[slice]),
        .o_accept        (check_acc_d[slice])
    );

    rpf_trk_issue #(
        .N(N),
        .PAYLOAD_T(dir_op_t)
    ) u_update (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_want          (update_want[slice]),
        .i_payload       (update_payload),
        .i_bypass_valid  (update_offer[slice]),
        .i_bypass_idx    (fill_entry),
        .i_bypass_payload(fill_update),
        .i_ready         (i_dir_update_ready[slice]),
        .o_valid         (o_dir_update_valid[slice]),
        .o_payload       (o_dir_update[slice]),
        .o_load          (update_load_d[slice]),
        .o_bypass_taken  (update_direct_d[slice]),
        .o_accept        (update_acc_d[slice])
    );
  end

  always_comb begin
    check_load  = '0;
    update_load = '0;
    for (int unsigned slice = 0; slice < D; slice++) begin
      check_load  = check_load | check_load_d[slice];
      update_load = update_load | update_load_d[slice];
    end
  end

  trk_txreq_t txreq_out;
  logic       txreq_held_valid;
  logic       far_hold;

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_txreq_t)
  ) u_txreq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (tx_want),
      .i_payload       (tx_payload),
      .i_bypass_valid  (send_offer),
      .i_bypass_idx    (send_entry),
      .i_bypass_payload(tx_payload[send_entry]),
      .i_ready         (i_txreq_ready && !far_hold),
      .o_valid         (txreq_held_valid),
      .o_payload       (txreq_out),
      .o_load          (tx_load),
      .o_bypass_taken  (send_direct_taken),
      .o_accept        (tx_accept)
  );

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_rsp_t)
  ) u_rsp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (rsp_want),
      .i_payload       (rsp_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (i_rsp_ready),
      .o_valid         (o_rsp_valid),
      .o_payload       (o_rsp),
      .o_load          (rsp_load),
      .o_bypass_taken  (bypass_unused[0]),
      .o_accept        (rsp_accept)
  );

  // FAR ATOMICS
  // The operands of a far atomic stay in the atomic unit, which keeps the atomic queued until its
  // result returns. They are read by line after the TXREQ register, so a reissue sends them again.
  logic          far_comp;
  logic          far_comp_valid_r;
  atm_far_comp_t far_comp_r;
  logic          evt_far_r;
  logic          tx_far_first;
  logic          txreq_loaded_r;

  // The unit registers its lookup of the line in the TXREQ register, so a far flit is held for
  // its first cycle there. Choosing the line ahead of the register put the unit's line states,
  // the TXREQ choice and the unit's operand RAM on one path.
  assign o_atm_far_lookup_line = entry[txreq_out.entry].txn[ATM_LINE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txreq_loaded_r <= 1'b0;
    end else begin
      txreq_loaded_r <= (tx_load != '0) || send_direct_taken;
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

  assign far_comp = rxrsp_take && (i_rxrsp.op == FRXRSP_COMP)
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
      far_comp_r.line <= entry[rxrsp_entry].txn[ATM_LINE_W-1:0];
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

  // TIMEOUTS OF ACQUISITIONS AND FAR ATOMICS
  // One such timeout fires a cycle and the others wait, which the timeout's window allows. The
  // unit hears of it before any fill beat of the acquisition completes its line. The pick is
  // made among the entries at their limit, before the fabric responses of the cycle are decoded,
  // to keep RXRSP off the pick. A picked entry answered in that cycle does not fire.
  logic [N-1:0] fire_due;
  logic [N-1:0] fire_req;
  logic [N-1:0] atm_fire_due;
  logic [N-1:0] atm_fire_req;
  logic [N-1:0] fire_hold;
  trk_id_t      atm_fire_idx;
  logic         atm_fire_any;
  logic         atm_fire;
  logic         atm_tmo_valid_r;
  atm_line_t    atm_tmo_line_r;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      atm_fire_due[index] = fire_due[index]
          && (entry[index].kind inside {KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR});
      atm_fire_req[index] = fire_req[index]
          && (entry[index].kind inside {KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR});
      fire_hold[index] = atm_fire_req[index] && (atm_fire_idx != trk_id_t'(index));
    end
  end

  rpf_pick_first #(
      .N(N)
  ) u_atm_fire_pick (
      .i_vec  (atm_fire_due),
      .o_idx  (atm_fire_idx),
      .o_valid(atm_fire_any)
  );

  assign atm_fire = atm_fire_any && fire_req[atm_fire_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atm_tmo_valid_r <= 1'b0;
    end else begin
      atm_tmo_valid_r <= atm_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (atm_fire_any) begin
      atm_tmo_line_r <= entry[atm_fire_idx].txn[ATM_LINE_W-1:0];
    end
  end

  assign o_atm_tmo_valid = atm_tmo_valid_r;
  assign o_atm_tmo_line  = atm_tmo_line_r;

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
      if (rsp_load[index]) begin
        rsp_load_granule = rsp_load_granule | entry[index].granule;
        rsp_load_port = rsp_load_port | entry[index].port;
        rsp_load_idx = rsp_load_idx | trk_id_t'(index);
      end
    end
  end

  assign rsp_loaded  = |rsp_load;
  assign rsp_handoff = o_rsp_valid && i_rsp_ready;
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

  assign adm_slot_repeat = |slot_repeat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_out_r <= '0;
      slot_done_r <= '0;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        handoff_seq_r[port] <= '0;
        cleared_r[port] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < S; slot++) begin
        if (rsp_loaded && (slot_pick == rsp_slot_t'(slot))) begin
          slot_valid_r[slot] <= 1'b1;
          slot_out_r[slot] <= 1'b0;
          slot_done_r[slot] <= 1'b0;
        end else if (slot_release[slot]) begin
          slot_valid_r[slot] <= 1'b0;
          slot_done_r[slot] <= 1'b0;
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
      rsp_load_holds = rsp_load_holds | (rsp_load[index] && !entry[index].proto_err);
    end
  end

  assign slot_holding = slot_valid_r & slot_holds_r & ~slot_done_r;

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
      atm_done[index] = i_atm_exec_valid && entry[index].busy
          && (entry[index].kind == KIND_ATOMIC_ACQ) && (entry[index].phase == PH_RESPOND)
          && (entry[index].txn[ATM_LINE_W-1:0] == i_atm_exec_line);
    end
  end

  logic [N-1:0] rsp_done;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      rsp_done[index] = rsp_accept[index] || atm_done[index];
    end
  end

  // CompAck goes straight out at the hand-off of the response when no other CompAck waits.
  logic     ack_offer;
  logic     ack_direct_taken;
  trk_ack_t ack_out;

  assign ack_offer = rsp_handoff && (entry[rsp_owner_r].phase == PH_RESPOND);

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(trk_ack_t)
  ) u_ack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (ack_want),
      .i_payload       (ack_payload),
      .i_bypass_valid  (ack_offer),
      .i_bypass_idx    (rsp_owner_r),
      .i_bypass_payload('{dbid: entry[rsp_owner_r].dbid, entry: rsp_owner_r}),
      .i_ready         (i_ack_ready),
      .o_valid         (o_ack_valid),
      .o_payload       (ack_out),
      .o_load          (ack_load),
      .o_bypass_taken  (ack_direct_taken),
      .o_accept        (ack_accept)
  );

  assign o_ack_dbid  = ack_out.dbid;
  assign o_ack_entry = ack_out.entry;

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(fab_wdata_t)
  ) u_wdata (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (wdata_want),
      .i_payload       (wdata_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (i_wdata_ready),
      .o_valid         (o_wdata_valid),
      .o_payload       (o_wdata),
      .o_load          (wdata_load),
      .o_bypass_taken  (bypass_unused[1]),
      .o_accept        (wdata_accept)
  );

  // The free port has no ready, so its register takes a line every cycle it has one.
  logic [N-1:0] line_free_accept;

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(line_id_t)
  ) u_line_free (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (line_free_want),
      .i_payload       (free_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (1'b1),
      .o_valid         (o_lb_free_valid),
      .o_payload       (o_lb_free_line),
      .o_load          (line_free_load),
      .o_bypass_taken  (bypass_unused[2]),
      .o_accept        (line_free_accept)
  );

  // ERRORS
  // Each unexpected-response source keeps its oldest unreported event and drops later ones until
  // it is reported. Timeouts wait in their entries.
  logic       unknown_rsp_r;
  trk_id_t    unknown_rsp_entry_r;
  frxrsp_op_e unknown_rsp_op_r;
  logic       unknown_dat_r;
  trk_id_t    unknown_dat_entry_r;
  trk_id_t    err_idx;
  logic       err_pick_valid;
  logic       report_rsp;
  logic       report_dat;
  logic       report_timeout;
  err_event_t err_nxt;
  err_event_t err_r;

  rpf_pick_first #(
      .N(N)
  ) u_err_pick (
      .i_vec  (err_want),
      .o_idx  (err_idx),
      .o_valid(err_pick_valid)
  );

  assign report_rsp = unknown_rsp_r;
  assign report_dat = unknown_dat_r && !unknown_rsp_r;
  assign report_timeout = err_pick_valid && !unknown_rsp_r && !unknown_dat_r;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      err_load[index] = report_timeout && (err_idx == trk_id_t'(index));
    end
  end

  always_comb begin
    err_nxt = '0;
    if (report_rsp || report_dat) begin
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_UNKNOWN_ID;
      err_nxt.unit = UNIT_FABRIC;
      err_nxt.syndrome = report_rsp ? unexpected_syndrome(
          fab_txn_t'(unknown_rsp_entry_r), unknown_rsp_op_r, RX_CHAN_RSP
      ) : unexpected_syndrome(
          fab_txn_t'(unknown_dat_entry_r), 3'(FDAT_COMP_DATA), RX_CHAN_DAT
      );
    end else if (report_timeout && entry[err_idx].proto_err) begin
      // Logged as the crossbar's, with the slice port in the way field.
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_PROTOCOL;
      err_nxt.unit = UNIT_XBAR;
      err_nxt.addr = {entry[err_idx].granule, GRANULE_OFFSET'(0)};
      err_nxt.syndrome = ERR_SYNDROME_W'(PROTO_SECOND_REQUEST);
      err_nxt.way = way_t'(entry[err_idx].port);
    end else if (report_timeout) begin
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_TRK_TIMEOUT;
      err_nxt.unit = UNIT_TRACKER;
      err_nxt.addr = {entry[err_idx].granule, GRANULE_OFFSET'(0)};
      err_nxt.syndrome = ERR_SYNDROME_W'(err_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unknown_rsp_r <= 1'b0;
      unknown_dat_r <= 1'b0;
      err_r <= '0;
    end else begin
      unknown_rsp_r <= (unknown_rsp_r && !report_rsp) || unknown_rsp;
      unknown_dat_r <= (unknown_dat_r && !report_dat) || unknown_dat;
      err_r <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unknown_rsp && (!unknown_rsp_r || report_rsp)) begin
      unknown_rsp_entry_r <= i_rxrsp.entry;
      unknown_rsp_op_r <= i_rxrsp.op;
    end
    if (unknown_dat && (!unknown_dat_r || report_dat)) begin
      unknown_dat_entry_r <= i_rxdat.entry;
    end
  end

  assign o_err = err_r;

  // ENTRIES
  for (genvar index = 0; index < N; index++) begin : g_entry
    rpf_trk_entry u_entry (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_evict_to_home (i_cfg.evict_to_home),
        .i_timeout       (i_cfg.trk_timeout),
        .i_tick          (tick),
        .i_alloc         (alloc_adm[index] || alloc_rcl[index]),
        .i_alloc_info    (alloc_adm[index] ? adm_info : rcl_info),
        .i_insert_ahead  (insert_ahead[index]),
        .i_insert_id     (rcl_slot),
        .i_prev_freed    (prev_freed[index]),
        .i_prev_replaced (prev_replaced[index]),
        .i_clear_tail    (clear_tail[index]),
        .i_check_load    (check_load[index]),
        .i_update_load   (update_load[index]),
        .i_update_direct (update_direct[index]),
        .i_tx_load       (tx_load[index]),
        .i_tx_direct     (send_direct[index]),
        .i_tx_accept     (tx_accept[index]),
        .i_rsp_load      (rsp_load[index]),
        .i_rsp_accept    (rsp_accept[index]),
        .i_rsp_done      (rsp_done[index]),
        .i_ack_direct    (ack_direct_taken && (rsp_owner_r == trk_id_t'(index))),
        .i_ack_load      (ack_load[index]),
        .i_ack_accept    (ack_accept[index]),
        .i_ack_sent      (i_acked_valid && (i_acked_entry == trk_id_t'(index))),
        .i_wdata_load    (wdata_load[index]),
        .i_wdata_accept  (wdata_accept[index]),
        .i_line_free_load(line_free_load[index]),
        .i_err_load      (err_load[index]),
        .i_res_valid     (res_hit[index]),
        .i_res           (res_code[index]),
        .i_res_state     (res_state[index]),
        .i_lost          (lost_hit[index]),
        .i_wb_taken      (wb_taken_hit[index]),
        .i_wb_keep_line  (wb_keep_hit[index]),
        .i_tx_block      (tx_block[index]),
        .i_upgrade_block (upgrade_block[index]),
        .i_rxrsp_valid   (rxrsp_hit[index]),
        .i_rxrsp_op      (i_rxrsp.op),
        .i_rxrsp_dbid    (i_rxrsp.dbid),
        .i_rxdat_valid   (rxdat_hit[index]),
        .i_rxdat_dbid    (i_rxdat.dbid),
        .i_rxdat_state   (i_rxdat.state),
        .i_reissue       (i_reissue_valid && (i_reissue_entry == trk_id_t'(index))),
        .i_fire_hold     (fire_hold[index]),
        .o_fire_due      (fire_due[index]),
        .o_fire_req      (fire_req[index]),
        .i_first_beat    (i_first_beat_valid && (i_first_beat_entry == trk_id_t'(index))),
        .o_entry         (entry[index]),
        .o_want          (want[index]),
        .o_view          (view[index]),
        .o_free          (free_vec[index])
    );
  end

  // FENCE STAMPS
  rpf_trk_fence #(
      .N(N),
      .D(D)
  ) u_fence (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc_adm),
      .i_alloc_wb   (adm_info.kind == KIND_WRITEBACK),
      .i_alloc_stamp(i_adm_stamp),
      .i_entry      (entry),
      .i_free       (free_vec),
      .i_res_hit    (res_hit),
      .i_res_code   (res_code),
      .i_cmd_valid  (i_dir_cmd_valid),
      .i_cmd        (i_dir_cmd),
      .o_take_valid (o_fence_take_valid),
      .o_take_stamp (o_fence_take_stamp),
      .o_perf_valid (o_fence_perf_valid),
      .o_perf       (o_fence_perf),
      .i_alloc_rcl     (alloc_rcl),
      .i_alloc_rcl_line(rcl_info.line),
      .i_dir_res_valid (i_dir_res_valid),
      .i_dir_res       (i_dir_res)
  );

  // LOOKUP PORTS
  assign o_lookup_line = entry[i_lookup_entry].line;
  assign o_lookup_ok = view[i_lookup_entry].expect_rxdat;
  assign o_lookup_granule = entry[i_lookup_entry].granule;

  for (genvar slice = 0; slice < D; slice++) begin : g_cam
    // Only the recall port's matches feed the upgrade guard.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [N-1:0] cam_match;
    /* verilator lint_on UNUSEDSIGNAL */

    rpf_trk_cam #(
        .N(N),
        .S(S)
    ) u_cam (
        .i_granule        (i_cam_granule[slice]),
        .i_busy           (busy),
        .i_entry_granule  (entry_granule),
        .i_entry_line     (entry_line),
        .i_wb_claimed     (wb_claimed),
        .i_wb_unacked     (wb_unacked),
        .i_upgrade_unsent (upgrade_unsent),
        .i_upgrade_at_home(upgrade_at_home),
        .i_rsp_unaccepted (rsp_unaccepted),
        .i_slot_valid     (slot_holding),
        .i_slot_granule   (slot_granule_r),
        .o_match          (cam_match),
        .o_cam            (o_cam[slice])
    );
  end

  rpf_trk_cam #(
      .N(N),
      .S(S)
  ) u_rcl_cam (
      .i_granule        (i_rcl_cam_granule),
      .i_busy           (busy),
      .i_entry_granule  (entry_granule),
      .i_entry_line     (entry_line),
      .i_wb_claimed     (wb_claimed),
      .i_wb_unacked     (wb_unacked),
      .i_upgrade_unsent (upgrade_unsent),
      .i_upgrade_at_home(upgrade_at_home),
      .i_rsp_unaccepted (rsp_unaccepted),
      .i_slot_valid     (slot_holding),
      .i_slot_granule   (slot_granule_r),
      .o_match          (rcl_cam_match),
      .o_cam            (o_rcl_cam)
  );

  // ASSERTIONS
  a_rcl_lost_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcl_lost_valid |-> !(entry[i_rcl_lost_entry].phase inside {PH_TXQ, PH_HOME}
                           && !entry[i_rcl_lost_entry].as_ru && !entry[i_rcl_lost_entry].lost));

  logic [N-1:0] in_check;
  logic [N-1:0] in_update;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      in_check[index]  = entry[index].phase == PH_CHECK;
      in_update[index] = entry[index].phase == PH_UPDATING;
    end
  end

  for (genvar slice = 0; slice < D; slice++) begin : g_dir_assert
    a_dir_ops_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((check_acc_d[slice] & ~in_check) == '0) && ((update_acc_d[slice] & ~in_update) == '0));
  end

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
    rsp_handoff |-> rsp_accept[rsp_owner_r] && entry[rsp_owner_r].busy
                    && (entry[rsp_owner_r].rsp == RSP_QUEUED)
                    && (slot_granule_r[o_rsp.entry[RSP_SLOT_W-1:0]] == entry[rsp_owner_r].granule));

  a_rx_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rxrsp_hit == (rxrsp_take ? (N)'(1) << i_rxrsp.entry : '0))
    && (rxdat_hit == (rxdat_take ? (N)'(1) << i_rxdat.entry : '0)));

  a_far_lookup_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txreq_valid && (txreq_out.op == FREQ_ATOMIC)
    |-> i_atm_far_lookup.line == entry[txreq_out.entry].txn[ATM_LINE_W-1:0]);

  a_far_comp_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_comp |-> entry[rxrsp_entry].phase == PH_HOME);

  a_line_free_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_free_accept));

  a_err_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(err_load));

  // CHAIN INTEGRITY
  // Every granule in use has one head, each link stays inside its granule, the tail flag marks
  // the entry without a successor, and all but one entry of a granule have a successor, which
  // rules out a cycle beside the chain.
`ifndef SYNTHESIS
  logic [N-1:0] has_next;
  logic [N-1:0] chain_ok;
  int unsigned members;
  int unsigned heads;
  int unsigned linked;

  always_comb begin
    has_next = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (busy[index] && entry[index].has_prev) begin
        has_next[entry[index].prev] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      members = 0;
      heads   = 0;
      linked  = 0;
      for (int unsigned other = 0; other < N; other++) begin
        if (busy[other] && (entry[other].granule == entry[index].granule)) begin
          members++;
          heads += int'(!entry[other].has_prev);
          linked += int'(has_next[other]);
        end
      end
      chain_ok[index] = !busy[index]
          || ((heads == 1) && (linked + 1 == members) && (entry[index].is_tail == !has_next[index])
              && (!entry[index].has_prev
                  || (busy[entry[index].prev] && (entry[index].prev != trk_id_t'(index))
                      && (entry[entry[index].prev].granule == entry[index].granule))));
    end
  end

  a_chain_integrity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &chain_ok);
`endif

endmodule
