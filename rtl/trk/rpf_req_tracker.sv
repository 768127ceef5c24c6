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
    input  trk_rxrsp_t i_rxrsp,
    input  logic       i_rxdat_valid,
    input  trk_rxdat_t i_rxdat,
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
    input  logic     [NUM_DIR_SLICES-1:0] i_snp_res_valid,  // snoop results on the same bus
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
    input  atm_far_t      i_atm_far_lookup,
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
  // to mark it lost, because a CleanUnique must not leave once the recall has taken its copy. In
  // the cycle of the lookup the match only vetoes the upgrade's load into the TXREQ register,
  // which keeps the lookup off the TXREQ choice. The entry sees the registered match after that.
  assign upgrade_seen = i_rcl_cam_valid ? rcl_cam_match & upgrade_unsent : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upgrade_seen_r <= '0;
    end else begin
      upgrade_seen_r <= upgrade_seen;
    end
  end

  // FABRIC AND DIRECTORY DECODE
  logic             rxrsp_take;
  logic             rxdat_take;
  logic     [N-1:0] rxrsp_hit;
  logic     [N-1:0] rxdat_hit;
  logic     [N-1:0] res_hit;
  dir_res_e         res_code     [N];
  gstate_e          res_state    [N];
  logic     [N-1:0] lost_hit;
  logic     [N-1:0] wb_taken_hit;
  logic     [N-1:0] wb_keep_hit;
  logic     [N-1:0] fire_due;
  logic     [N-1:0] fire_req;
  logic     [N-1:0] fire_hold;
  logic     [N-1:0] err_want;
  logic     [N-1:0] err_load;

  rpf_trk_rx #(
      .N(N),
      .D(D)
  ) u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry         (entry),
      .i_view          (view),
      .i_rxrsp_valid   (i_rxrsp_valid),
      .i_rxrsp         (i_rxrsp),
      .i_rxdat         (i_rxdat),
      .i_rxdat_valid   (i_rxdat_valid),
      .o_rxrsp_take    (rxrsp_take),
      .o_rxdat_take    (rxdat_take),
      .o_rxrsp_hit     (rxrsp_hit),
      .o_rxdat_hit     (rxdat_hit),
      .i_dir_res_valid (i_dir_res_valid),
      .i_dir_res       (i_dir_res),
      .i_dir_cmd_valid (i_dir_cmd_valid),
      .i_dir_cmd       (i_dir_cmd),
      .i_rcl_lost_valid(i_rcl_lost_valid),
      .i_rcl_lost_entry(i_rcl_lost_entry),
      .o_res_hit       (res_hit),
      .o_res_code      (res_code),
      .o_res_state     (res_state),
      .o_lost_hit      (lost_hit),
      .o_wb_taken_hit  (wb_taken_hit),
      .o_wb_keep_hit   (wb_keep_hit),
      .i_fire_due      (fire_due),
      .i_fire_req      (fire_req),
      .o_fire_hold     (fire_hold),
      .o_atm_tmo_valid (o_atm_tmo_valid),
      .o_atm_tmo_line  (o_atm_tmo_line),
      .i_err_want      (err_want),
      .o_err_load      (err_load),
      .o_err           (o_err)
  );

  // OUTPUT CHANNELS
  localparam int unsigned S = NUM_RSP_SLOTS;

  logic       [N-1:0] check_want;
  logic       [N-1:0] update_want;
  logic       [N-1:0] check_load;
  logic       [N-1:0] update_load;
  logic       [N-1:0] update_direct;
  logic       [N-1:0] tx_want;
  logic       [N-1:0] tx_load;
  logic       [N-1:0] tx_accept;
  logic       [N-1:0] send_direct;
  logic       [N-1:0] rsp_want;
  logic       [N-1:0] rsp_load;
  logic       [N-1:0] rsp_accept;
  logic       [N-1:0] rsp_done;
  logic       [N-1:0] ack_want;
  logic       [N-1:0] ack_direct;
  logic       [N-1:0] ack_load;
  logic       [N-1:0] ack_accept;
  logic       [N-1:0] wdata_want;
  logic       [N-1:0] wdata_load;
  logic       [N-1:0] wdata_accept;
  logic       [N-1:0] line_free_want;
  logic       [N-1:0] line_free_load;
  logic       [S-1:0] slot_holding;
  granule_t           slot_granule   [S];

  trk_txreq_t         tx_payload     [N];
  fab_wdata_t         wdata_payload  [N];
  line_id_t           free_payload   [N];

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      tx_payload[index] = '0;
      tx_payload[index].op = view[index].tx_op;
      tx_payload[index].entry = trk_id_t'(index);
      tx_payload[index].addr = {entry[index].granule, GRANULE_OFFSET'(0)};
      tx_payload[index].reissue = entry[index].reissue;

      wdata_payload[index] = '{
          dbid: entry[index].dbid,
          line: entry[index].line,
          data_valid: view[index].wdata_valid,
          free_line: view[index].wdata_free
      };
      free_payload[index] = entry[index].line;

      check_want[index] = want[index].check;
      update_want[index] = want[index].update;
      tx_want[index] = want[index].tx;
      rsp_want[index] = want[index].rsp;
      ack_want[index] = want[index].ack;
      wdata_want[index] = want[index].wdata;
      line_free_want[index] = want[index].line_free;
      err_want[index] = want[index].err;
    end
  end

  rpf_trk_dirop #(
      .N(N),
      .D(D)
  ) u_dirop (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_entry           (entry),
      .i_view            (view),
      .i_check_want      (check_want),
      .i_update_want     (update_want),
      .o_check_load      (check_load),
      .o_update_load     (update_load),
      .o_update_direct   (update_direct),
      .i_check_offer     (adm_check_offer),
      .i_check_idx       (adm_slot),
      .i_check           (adm_check),
      .o_check_taken     (check_direct),
      .i_rxdat_take      (rxdat_take),
      .i_rxdat           (i_rxdat),
      .o_dir_check_valid (o_dir_check_valid),
      .i_dir_check_ready (i_dir_check_ready),
      .o_dir_check       (o_dir_check),
      .o_dir_update_valid(o_dir_update_valid),
      .i_dir_update_ready(i_dir_update_ready),
      .o_dir_update      (o_dir_update)
  );

  rpf_trk_txreq #(
      .N(N),
      .D(D)
  ) u_tx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_entry              (entry),
      .i_want               (tx_want),
      .i_upgrade_seen       (upgrade_seen),
      .i_rcl_block          (tx_block),
      .i_payload            (tx_payload),
      .i_insert_ahead       (insert_ahead),
      .o_load               (tx_load),
      .o_send_direct        (send_direct),
      .o_accept             (tx_accept),
      .i_dir_res_valid      (i_dir_res_valid),
      .i_dir_res            (i_dir_res),
      .i_rcl_wb_valid       (i_rcl_wb_valid),
      .o_txreq_valid        (o_txreq_valid),
      .i_txreq_ready        (i_txreq_ready),
      .o_txreq              (o_txreq),
      .i_rxrsp_take         (rxrsp_take),
      .i_rxrsp              (i_rxrsp),
      .o_atm_far_lookup_line(o_atm_far_lookup_line),
      .i_atm_far_lookup     (i_atm_far_lookup),
      .o_atm_far_comp_valid (o_atm_far_comp_valid),
      .o_atm_far_comp       (o_atm_far_comp),
      .o_evt_writeback      (o_evt_writeback),
      .o_evt_atomic_far     (o_evt_atomic_far)
  );

  rpf_trk_rsp #(
      .N(N),
      .S(S)
  ) u_rsp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry         (entry),
      .i_view          (view),
      .i_rsp_want      (rsp_want),
      .i_ack_want      (ack_want),
      .o_rsp_load      (rsp_load),
      .o_rsp_accept    (rsp_accept),
      .o_rsp_done      (rsp_done),
      .o_ack_direct    (ack_direct),
      .o_ack_load      (ack_load),
      .o_ack_accept    (ack_accept),
      .i_adm           (i_adm),
      .o_slot_repeat   (adm_slot_repeat),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp           (o_rsp),
      .o_rsp_granule   (o_rsp_granule),
      .i_rsp_done_valid(i_rsp_done_valid),
      .i_rsp_done_entry(i_rsp_done_entry),
      .i_rsp_cleared   (i_rsp_cleared),
      .o_slot_holding  (slot_holding),
      .o_slot_granule  (slot_granule),
      .i_atm_exec_valid(i_atm_exec_valid),
      .i_atm_exec_line (i_atm_exec_line),
      .o_ack_valid     (o_ack_valid),
      .i_ack_ready     (i_ack_ready),
      .o_ack_dbid      (o_ack_dbid),
      .o_ack_entry     (o_ack_entry)
  );

  // WRITE DATA AND LINE FREES
  // Neither takes a bypass.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] bypass_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(fab_wdata_t)
  ) u_wdata (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (wdata_want),
      .i_veto          ('0),
      .i_drop          ('0),
      .i_payload       (wdata_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (i_wdata_ready),
      .o_valid         (o_wdata_valid),
      .o_payload       (o_wdata),
      .o_load          (wdata_load),
      .o_bypass_taken  (bypass_unused[0]),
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
      .i_veto          ('0),
      .i_drop          ('0),
      .i_payload       (free_payload),
      .i_bypass_valid  (1'b0),
      .i_bypass_idx    ('0),
      .i_bypass_payload('0),
      .i_ready         (1'b1),
      .o_valid         (o_lb_free_valid),
      .o_payload       (o_lb_free_line),
      .o_load          (line_free_load),
      .o_bypass_taken  (bypass_unused[1]),
      .o_accept        (line_free_accept)
  );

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
        .i_ack_direct    (ack_direct[index]),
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
        .i_upgrade_block (upgrade_seen_r[index]),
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (alloc_adm),
      .i_alloc_wb      (adm_info.kind == KIND_WRITEBACK),
      .i_alloc_stamp   (i_adm_stamp),
      .i_entry         (entry),
      .i_free          (free_vec),
      .i_res_hit       (res_hit),
      .i_res_code      (res_code),
      .i_cmd_valid     (i_dir_cmd_valid),
      .i_cmd           (i_dir_cmd),
      .o_take_valid    (o_fence_take_valid),
      .o_take_stamp    (o_fence_take_stamp),
      .o_perf_valid    (o_fence_perf_valid),
      .o_perf          (o_fence_perf),
      .i_alloc_rcl     (alloc_rcl),
      .i_alloc_rcl_line(rcl_info.line),
      .i_snp_res_valid (i_snp_res_valid),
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
        .i_slot_granule   (slot_granule),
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
      .i_slot_granule   (slot_granule),
      .o_match          (rcl_cam_match),
      .o_cam            (o_rcl_cam)
  );

  // ASSERTIONS
  a_rcl_lost_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcl_lost_valid |-> !(entry[i_rcl_lost_entry].phase inside {PH_TXQ, PH_HOME}
                           && !entry[i_rcl_lost_entry].as_ru && !entry[i_rcl_lost_entry].lost));

  a_line_free_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_free_accept));

  // The TXREQ choice drops an entry whose granule a claimed writeback joins in the same cycle.
  a_send_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tx_load & tx_block) == '0);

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
