// Probe filter and system-coherence agent between the GPU L2 slices and the coherent fabric
module rpf_top
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // SLICE PORTS
    input  logic      [  NUM_SLICES-1:0] i_sreq_valid,
    output logic      [  NUM_SLICES-1:0] o_sreq_ready,
    input  sreq_t     [  NUM_SLICES-1:0] i_sreq,
    output logic      [  NUM_SLICES-1:0] o_srsp_valid,
    input  logic      [  NUM_SLICES-1:0] i_srsp_ready,
    output srsp_t     [  NUM_SLICES-1:0] o_srsp,
    output logic      [  NUM_SLICES-1:0] o_ssnp_valid,
    input  logic      [  NUM_SLICES-1:0] i_ssnp_ready,
    output ssnp_t     [  NUM_SLICES-1:0] o_ssnp,
    input  logic      [  NUM_SLICES-1:0] i_ssnp_rsp_valid,
    output logic      [  NUM_SLICES-1:0] o_ssnp_rsp_ready,
    input  ssnp_rsp_t [  NUM_SLICES-1:0] i_ssnp_rsp,
    // FABRIC TX
    output logic                         o_txreq_valid,
    output freq_t                        o_txreq,
    input  logic                         i_txreq_lcrd,
    output logic                         o_txrsp_valid,
    output ftxrsp_t                      o_txrsp,
    input  logic                         i_txrsp_lcrd,
    output logic                         o_txdat_valid,
    output fdat_t                        o_txdat,
    input  logic                         i_txdat_lcrd,
    // FABRIC RX
    input  logic                         i_rxsnp_valid,
    input  fsnp_t                        i_rxsnp,
    output logic                         o_rxsnp_lcrd,
    input  logic                         i_rxrsp_valid,
    input  frxrsp_t                      i_rxrsp,
    output logic                         o_rxrsp_lcrd,
    input  logic                         i_rxdat_valid,
    input  fdat_t                        i_rxdat,
    output logic                         o_rxdat_lcrd,
    // APB
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic      [  APB_ADDR_W-1:0] i_paddr,
    input  logic      [  APB_DATA_W-1:0] i_pwdata,
    input  logic      [APB_DATA_W/8-1:0] i_pstrb,
    input  logic      [             2:0] i_pprot,
    output logic                         o_pready,
    output logic      [  APB_DATA_W-1:0] o_prdata,
    output logic                         o_pslverr,
    output logic                         o_irq
);

  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned RCL_WR_WAIT = 8;  // cycles before a poisoned recall write goes first
  localparam int unsigned RCL_WR_AGE_W = $clog2(RCL_WR_WAIT + 1);

  // CONFIGURATION AND STATUS
  cfg_t         cfg;
  inj_t         inj;
  logic [D-1:0] dir_init_done;
  logic         init_done;

  assign init_done = &dir_init_done;

  // DIRECTORY SOURCES
  logic [D-1:0] snp_lookup_valid;
  logic [D-1:0] snp_lookup_ready;
  dir_op_t [D-1:0] snp_lookup;
  logic [D-1:0] snp_update_valid;
  logic [D-1:0] snp_update_ready;
  dir_op_t [D-1:0] snp_update;
  logic [D-1:0] trk_update_valid;
  logic [D-1:0] trk_update_ready;
  dir_op_t [D-1:0] trk_update;
  logic [D-1:0] trk_check_valid;
  logic [D-1:0] trk_check_ready;
  dir_op_t [D-1:0] trk_check;
  logic [D-1:0] rcl_update_valid;
  logic [D-1:0] rcl_update_ready;
  dir_op_t [D-1:0] rcl_update;
  logic [D-1:0] rcl_release_valid;
  logic [D-1:0] rcl_release_ready;
  dir_op_t [D-1:0] rcl_release;

  // DIRECTORY RESULTS AND SIDE EFFECTS
  logic [D-1:0] snp_res_valid;
  logic [D-1:0] trk_res_valid;
  logic [D-1:0] rcl_res_valid;
  dir_res_t [D-1:0] dir_res;
  granule_t [D-1:0] trk_cam_granule;
  trk_cam_t [D-1:0] trk_cam;
  region_t [D-1:0] rcl_cam_region;
  gidx_t [D-1:0] rcl_cam_gidx;
  rcl_cam_t [D-1:0] rcl_cam;
  logic [D-1:0] trk_cmd_valid;
  trk_cmd_t [D-1:0] trk_cmd;
  logic [D-1:0] rcl_alloc_valid;
  rcl_alloc_t [D-1:0] rcl_alloc;
  logic [D-1:0] rcl_slot_avail;
  logic [D-1:0] rcl_cmd_valid;
  rcl_cmd_t [D-1:0] rcl_cmd;
  logic [D-1:0] dir_starve;
  err_event_t [D-1:0] dir_err;
  logic [D-1:0] dir_evt_ce;
  logic [D-1:0] dir_evt_ue;
  err_ext_t [D-1:0] dir_err_ext;
  dir_ras_t [D-1:0] dir_ras;
  ras_dir_t [D-1:0] ras_dir;
  inj_t ras_inj;

  // LINE BUFFER
  logic [NUM_LINE_CLASSES-1:0] lb_alloc_ready;
  line_id_t [NUM_LINE_CLASSES-1:0] lb_alloc_line;
  logic [NUM_LINE_CLASSES-1:0] lb_alloc;
  logic [LB_FREE_PORTS-1:0] lb_free_valid;
  line_id_t [LB_FREE_PORTS-1:0] lb_free_line;
  logic [LB_PORTS-1:0] lb_wr_valid;
  logic [LB_PORTS-1:0] lb_wr_ready;
  lb_wr_t [LB_PORTS-1:0] lb_wr;
  logic [LB_PORTS-1:0] lb_rd_valid;
  logic [LB_PORTS-1:0] lb_rd_ready;
  lb_rd_t [LB_PORTS-1:0] lb_rd;
  logic [LB_PORTS-1:0] lb_rdata_valid;
  lb_rdata_t [LB_PORTS-1:0] lb_rdata;
  // The free count is for a status register that the map does not have yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_ID_W:0] lb_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // TRACKER CHANNELS
  logic adm_valid;
  logic adm_ready_read;
  logic adm_ready_wb;
  trk_adm_t adm;
  logic trk_rsp_valid;
  logic trk_rsp_ready;
  trk_rsp_t trk_rsp;
  granule_t trk_rsp_granule;
  logic rsp_done_valid;
  trk_id_t rsp_done_entry;
  rsp_seq_t [NUM_SLICES-1:0] rsp_cleared;
  logic txreq_valid;
  logic txreq_ready;
  trk_txreq_t txreq;
  logic reissue_valid;
  trk_id_t reissue_entry;
  logic ack_valid;
  logic ack_ready;
  fab_txn_t ack_dbid;
  trk_id_t ack_entry;
  logic acked_valid;
  trk_id_t acked_entry;
  logic wdata_valid;
  logic wdata_ready;
  fab_wdata_t wdata;
  logic trk_rxrsp_valid;
  trk_rxrsp_t trk_rxrsp;
  logic trk_rxdat_valid;
  trk_rxdat_t trk_rxdat;
  trk_id_t fill_lookup_entry;
  logic fill_first_valid;
  trk_id_t fill_first_entry;
  line_id_t fill_lookup_line;
  logic fill_lookup_ok;
  granule_t fill_lookup_granule;
  logic rcl_trk_cam_valid;
  granule_t rcl_trk_cam_granule;
  trk_cam_t rcl_trk_cam;
  logic rcl_lost_valid;
  trk_id_t rcl_lost_entry;
  logic rcl_wb_valid;
  logic rcl_wb_ready;
  rcl_wb_t rcl_wb;
  err_event_t trk_err;
  logic trk_evt_read;
  logic trk_evt_writeback;

  // SNOOP ENGINE CHANNELS
  logic snp_req_valid;
  logic snp_req_ready;
  snp_req_t snp_req;
  logic snp_txrsp_valid;
  logic snp_txrsp_ready;
  snp_txrsp_t snp_txrsp;
  logic snp_txdat_valid;
  logic snp_txdat_sent;  // last beat of a SnpRespData on the link
  logic snp_txdat_ready;
  snp_txdat_t snp_txdat;
  logic snp_msg_valid;
  logic snp_msg_ready;
  slice_snp_t snp_msg;
  snp_id_t snp_line_lookup_id;
  line_id_t snp_line_lookup_line;
  logic snp_msg_rsp_valid;
  slice_snp_rsp_t snp_msg_rsp;
  granule_t snp_cam_granule;
  logic snp_cam_hit;
  logic [D-1:0] snp_dir_cam_fwd;
  err_event_t snp_err;
  logic snp_evt_dir_answered;
  logic snp_evt_forwarded;

  // RECALL ENGINE CHANNELS
  logic rcl_msg_valid;
  logic rcl_msg_ready;
  slice_snp_t rcl_msg;
  snp_msg_id_t rcl_line_lookup_id;
  line_id_t rcl_line_lookup_line;
  logic rcl_msg_rsp_valid;
  slice_snp_rsp_t rcl_msg_rsp;
  err_event_t rcl_err;
  logic rcl_evt_recall;

  // XBAR AND FABRIC EVENTS
  err_event_t xbar_err;
  // The protocol counter reads the crossbar's error record instead.
  /* verilator lint_off UNUSEDSIGNAL */
  logic xbar_evt_protocol;
  /* verilator lint_on UNUSEDSIGNAL */
  err_event_t fab_err;
  err_event_t fab_err_pair;
  logic fab_evt_parity;
  logic fab_evt_poison;

  // ATOMIC UNIT CHANNELS
  logic atm_adm_valid;
  logic atm_adm_ready;
  rpf_xbar_pkg::xbar_adm_t atm_adm;
  logic atm_rsp_valid;
  logic atm_rsp_ready;
  srsp_short_t atm_rsp;
  logic atm_acq_valid;
  logic atm_acq_pending;
  atm_acq_t atm_acq;
  logic atm_exec_valid;
  atm_line_t atm_exec_line;
  logic atm_wb_valid;
  logic atm_wb_ready;
  rcl_wb_t atm_wb;
  granule_t [D-1:0] atm_cam_granule;
  atm_cam_t [D-1:0] atm_cam;
  logic [D-1:0] atm_cmd_valid;
  atm_cmd_t [D-1:0] atm_cmd;
  logic atm_lb_snp_alloc;
  logic atm_lb_wb_alloc;
  logic atm_lb_wr_valid;
  lb_wr_t atm_lb_wr;
  logic atm_evt_near;
  logic atm_fence_perf_valid;
  fence_stamp_t atm_fence_perf;
  logic atm_far_valid;
  // The tracker reads the far atomic's fields through its own lookup.
  /* verilator lint_off UNUSEDSIGNAL */
  atm_far_t atm_far;
  /* verilator lint_on UNUSEDSIGNAL */
  atm_line_t atm_far_lookup_line;
  atm_far_t atm_far_lookup;
  logic atm_far_comp_valid;
  atm_far_comp_t atm_far_comp;
  logic atm_tmo_valid;
  atm_line_t atm_tmo_line;
  logic trk_evt_atomic_far;

  // SHARED CHANNELS
  // Acquisitions enter the tracker on the crossbar's admission channel and go
  // first, and the crossbar admits nothing to the tracker while one may be on
  // its way, which keeps each granule's chain in admission order. Atomic-unit
  // lines share the crossbar's line-buffer write port, where the unit goes
  // first, and the snoop and writeback allocation ports, where it goes last.
  // Its claimed writebacks share the recall engine's channel, behind it.
  logic xbar_adm_valid;
  trk_adm_t xbar_adm;
  logic xbar_lb_alloc;
  logic xbar_lb_wr_valid;
  lb_wr_t xbar_lb_wr;
  logic snp_lb_alloc;
  logic rcl_wb_out_valid;
  rcl_wb_t rcl_wb_out;
  logic rcl_wb_out_ready;
  logic lb_wr_xbar_wait_r;  // crossbar write offered, not taken
  logic lb_wr_pick_atm;
  logic rcl_lb_wr_valid;
  lb_wr_t rcl_lb_wr;
  logic lb_wr_rcl_wait_r;  // recall engine's poisoned write offered, not taken
  logic lb_wr_pick_rcl;
  logic lb_wr_atm_wait_r;  // atomic-unit write offered, not taken
  logic [RCL_WR_AGE_W-1:0] lb_wr_rcl_age_r;  // cycles the poisoned write has waited
  logic lb_wr_rcl_first;
  logic rcl_wb_atm_wait_r;  // atomic-unit writeback offered, not taken
  logic rcl_wb_pick_rcl;

  trk_adm_t acq_adm;

  // A far atomic enters on the same channel as an acquisition, and the unit offers one at a time.
  always_comb begin
    acq_adm = '0;
    acq_adm.op = SREQ_ATOMIC;
    acq_adm.txn = SLICE_TXN_W'(atm_far_valid ? atm_far.line : atm_acq.line);
    acq_adm.granule = atm_far_valid ? granule_of(atm_far.addr) : atm_acq.granule;
  end

  assign adm_valid = atm_acq_valid || atm_far_valid || xbar_adm_valid;
  assign adm = (atm_acq_valid || atm_far_valid) ? acq_adm : xbar_adm;
  assign lb_alloc[LCLASS_WB] = xbar_lb_alloc || atm_lb_wb_alloc;
  assign lb_alloc[LCLASS_SNOOP] = snp_lb_alloc || atm_lb_snp_alloc;
  assign lb_wr_valid[LB_PORT_XBAR] = lb_wr_pick_atm || lb_wr_pick_rcl || xbar_lb_wr_valid;
  assign lb_wr[LB_PORT_XBAR] = lb_wr_pick_rcl ? rcl_lb_wr : lb_wr_pick_atm ? atm_lb_wr : xbar_lb_wr;
  assign rcl_wb_valid = rcl_wb_pick_rcl || atm_wb_valid;
  assign rcl_wb = rcl_wb_pick_rcl ? rcl_wb_out : atm_wb;
  assign rcl_wb_out_ready = rcl_wb_ready && rcl_wb_pick_rcl;
  assign atm_wb_ready = rcl_wb_ready && !rcl_wb_pick_rcl;

  // SHARED PORT HOLDS
  // A write or claimed writeback that was offered and not taken keeps its port
  // until it transfers, because the sources hold their payload while they wait
  // and a switch to the other source would change it under a valid.
  assign lb_wr_pick_atm = atm_lb_wr_valid && !lb_wr_xbar_wait_r && !lb_wr_rcl_wait_r &&
      !lb_wr_rcl_first;

  // The recall engine's poisoned data after a recall timeout takes the port when it is idle, and
  // ahead of the other two once it has waited RCL_WR_WAIT cycles, so steady writeback and atomic
  // traffic cannot hold back the region's return to service.
  assign lb_wr_rcl_first = rcl_lb_wr_valid && (lb_wr_rcl_age_r == RCL_WR_AGE_W'(RCL_WR_WAIT)) &&
      !lb_wr_xbar_wait_r && !lb_wr_atm_wait_r;
  assign lb_wr_pick_rcl = rcl_lb_wr_valid &&
      (lb_wr_rcl_wait_r || lb_wr_rcl_first || (!atm_lb_wr_valid && !xbar_lb_wr_valid));
  assign rcl_wb_pick_rcl = rcl_wb_out_valid && !rcl_wb_atm_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_wr_xbar_wait_r <= 1'b0;
      rcl_wb_atm_wait_r <= 1'b0;
      lb_wr_rcl_wait_r  <= 1'b0;
      lb_wr_atm_wait_r  <= 1'b0;
      lb_wr_rcl_age_r   <= '0;
    end else begin
      lb_wr_xbar_wait_r <= !lb_wr_pick_atm && !lb_wr_pick_rcl && xbar_lb_wr_valid &&
          !lb_wr_ready[LB_PORT_XBAR];
      lb_wr_rcl_wait_r  <= lb_wr_pick_rcl && !lb_wr_ready[LB_PORT_XBAR];
      lb_wr_atm_wait_r  <= lb_wr_pick_atm && !lb_wr_ready[LB_PORT_XBAR];
      if (!rcl_lb_wr_valid || lb_wr_pick_rcl) begin
        lb_wr_rcl_age_r <= '0;
      end else if (lb_wr_rcl_age_r != RCL_WR_AGE_W'(RCL_WR_WAIT)) begin
        lb_wr_rcl_age_r <= lb_wr_rcl_age_r + 1'b1;
      end
      rcl_wb_atm_wait_r <= !rcl_wb_pick_rcl && atm_wb_valid && !rcl_wb_ready;
    end
  end

  // FENCE ENGINE CHANNELS
  // The admission payload carries atomic fields that a fence leaves unused.
  /* verilator lint_off UNUSEDSIGNAL */
  rpf_xbar_pkg::xbar_adm_t                                    fence_adm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       fence_adm_valid;
  logic                                                       fence_adm_ready;
  logic                                                       fence_rsp_valid;
  logic                                                       fence_rsp_ready;
  srsp_short_t                                                fence_rsp;
  logic                    [   NUM_STREAMS-1:0]               fence_write_block;
  logic                    [    NUM_SLICES-1:0]               fence_done_valid;
  logic                    [    NUM_SLICES-1:0][STREAM_W-1:0] fence_done_stream;
  logic                    [    NUM_SLICES-1:0]               fence_taken;
  logic                    [    NUM_SLICES-1:0]               fence_write_valid;
  fence_stamp_t            [    NUM_SLICES-1:0]               fence_write;
  logic                    [    NUM_SLICES-1:0]               fence_open_valid;
  fence_open_t             [    NUM_SLICES-1:0]               fence_open;
  logic                                                       fence_cancel_valid;
  fence_stamp_t                                               fence_cancel;
  fence_stamp_t                                               trk_adm_stamp;
  logic                    [NUM_DIR_SLICES-1:0]               fence_take_valid;
  fence_stamp_t            [NUM_DIR_SLICES-1:0]               fence_take_stamp;
  logic                                                       trk_fence_perf_valid;
  fence_stamp_t                                               trk_fence_perf;
  logic                                                       snp_fence_perf_valid;
  fence_stamp_t                                               snp_fence_perf;
  logic                                                       snp_txdat_stamp_valid;
  fence_stamp_t                                               snp_txdat_stamp;
  logic                                                       fab_fence_perf_valid;
  fence_stamp_t                                               fab_fence_perf;

  // SLICE CROSSBAR
  rpf_slice_xbar u_slice_xbar (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_done           (init_done),
      .i_sreq_valid          (i_sreq_valid),
      .o_sreq_ready          (o_sreq_ready),
      .i_sreq                (i_sreq),
      .o_srsp_valid          (o_srsp_valid),
      .i_srsp_ready          (i_srsp_ready),
      .o_srsp                (o_srsp),
      .o_ssnp_valid          (o_ssnp_valid),
      .i_ssnp_ready          (i_ssnp_ready),
      .o_ssnp                (o_ssnp),
      .i_ssnp_rsp_valid      (i_ssnp_rsp_valid),
      .o_ssnp_rsp_ready      (o_ssnp_rsp_ready),
      .i_ssnp_rsp            (i_ssnp_rsp),
      .o_trk_adm_valid       (xbar_adm_valid),
      .i_trk_adm_ready_read  (adm_ready_read && !atm_acq_pending),
      .i_trk_adm_ready_wb    (adm_ready_wb && !atm_acq_pending),
      .o_trk_adm             (xbar_adm),
      .o_trk_adm_stamp       (trk_adm_stamp),
      .i_trk_rsp_valid       (trk_rsp_valid),
      .o_trk_rsp_ready       (trk_rsp_ready),
      .i_trk_rsp             (trk_rsp),
      .i_trk_rsp_granule     (trk_rsp_granule),
      .o_trk_rsp_done_valid  (rsp_done_valid),
      .o_trk_rsp_done_entry  (rsp_done_entry),
      .o_trk_rsp_cleared     (rsp_cleared),
      .o_atm_adm_valid       (atm_adm_valid),
      .i_atm_adm_ready       (atm_adm_ready),
      .o_atm_adm             (atm_adm),
      .o_fence_adm_valid     (fence_adm_valid),
      .i_fence_adm_ready     (fence_adm_ready),
      .o_fence_adm           (fence_adm),
      .i_atm_rsp_valid       (atm_rsp_valid),
      .o_atm_rsp_ready       (atm_rsp_ready),
      .i_atm_rsp             (atm_rsp),
      .i_fence_rsp_valid     (fence_rsp_valid),
      .o_fence_rsp_ready     (fence_rsp_ready),
      .i_fence_rsp           (fence_rsp),
      .i_fence_write_block   (fence_write_block),
      .i_fence_done_valid    (fence_done_valid),
      .i_fence_done_stream   (fence_done_stream),
      .o_fence_write_valid   (fence_write_valid),
      .o_fence_write         (fence_write),
      .o_fence_open_valid    (fence_open_valid),
      .o_fence_open          (fence_open),
      .o_fence_cancel_valid  (fence_cancel_valid),
      .o_fence_cancel        (fence_cancel),
      .o_fence_taken         (fence_taken),
      .i_snp_msg_valid       (snp_msg_valid),
      .o_snp_msg_ready       (snp_msg_ready),
      .i_snp_msg             (snp_msg),
      .o_snp_line_lookup_id  (snp_line_lookup_id),
      .i_snp_line_lookup_line(snp_line_lookup_line),
      .o_snp_msg_rsp_valid   (snp_msg_rsp_valid),
      .o_snp_msg_rsp         (snp_msg_rsp),
      .i_rcl_msg_valid       (rcl_msg_valid),
      .o_rcl_msg_ready       (rcl_msg_ready),
      .i_rcl_msg             (rcl_msg),
      .o_rcl_line_lookup_id  (rcl_line_lookup_id),
      .i_rcl_line_lookup_line(rcl_line_lookup_line),
      .o_rcl_msg_rsp_valid   (rcl_msg_rsp_valid),
      .o_rcl_msg_rsp         (rcl_msg_rsp),
      .i_lb_alloc_ready      (lb_alloc_ready[LCLASS_WB]),
      .i_lb_alloc_line       (lb_alloc_line[LCLASS_WB]),
      .o_lb_alloc            (xbar_lb_alloc),
      .o_lb_wr_valid         (xbar_lb_wr_valid),
      .i_lb_wr_ready         (lb_wr_ready[LB_PORT_XBAR] && !lb_wr_pick_atm && !lb_wr_pick_rcl),
      .o_lb_wr               (xbar_lb_wr),
      .o_lb_rd_valid         (lb_rd_valid[LB_PORT_XBAR]),
      .i_lb_rd_ready         (lb_rd_ready[LB_PORT_XBAR]),
      .o_lb_rd               (lb_rd[LB_PORT_XBAR]),
      .i_lb_rdata_valid      (lb_rdata_valid[LB_PORT_XBAR]),
      .i_lb_rdata            (lb_rdata[LB_PORT_XBAR]),
      .o_lb_free_valid       (lb_free_valid[LB_FREE_XBAR]),
      .o_lb_free_line        (lb_free_line[LB_FREE_XBAR]),
      .o_err                 (xbar_err),
      .o_evt_protocol        (xbar_evt_protocol)
  );

  // FABRIC PORT
  rpf_fabric_port u_fabric_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (init_done),
      .i_cfg              (cfg),
      .o_txreq_valid      (o_txreq_valid),
      .o_txreq            (o_txreq),
      .i_txreq_lcrd       (i_txreq_lcrd),
      .o_txrsp_valid      (o_txrsp_valid),
      .o_txrsp            (o_txrsp),
      .i_txrsp_lcrd       (i_txrsp_lcrd),
      .o_txdat_valid      (o_txdat_valid),
      .o_txdat            (o_txdat),
      .i_txdat_lcrd       (i_txdat_lcrd),
      .i_rxsnp_valid      (i_rxsnp_valid),
      .i_rxsnp            (i_rxsnp),
      .o_rxsnp_lcrd       (o_rxsnp_lcrd),
      .i_rxrsp_valid      (i_rxrsp_valid),
      .i_rxrsp            (i_rxrsp),
      .o_rxrsp_lcrd       (o_rxrsp_lcrd),
      .i_rxdat_valid      (i_rxdat_valid),
      .i_rxdat            (i_rxdat),
      .o_rxdat_lcrd       (o_rxdat_lcrd),
      .i_trk_txreq_valid  (txreq_valid),
      .o_trk_txreq_ready  (txreq_ready),
      .i_trk_txreq        (txreq),
      .o_trk_reissue_valid(reissue_valid),
      .o_trk_reissue_entry(reissue_entry),
      .i_trk_ack_valid    (ack_valid),
      .o_trk_ack_ready    (ack_ready),
      .i_trk_ack_dbid     (ack_dbid),
      .i_trk_ack_entry    (ack_entry),
      .o_trk_acked_valid  (acked_valid),
      .o_trk_acked_entry  (acked_entry),
      .i_trk_wdata_valid  (wdata_valid),
      .o_trk_wdata_ready  (wdata_ready),
      .i_trk_wdata        (wdata),
      .o_trk_rxrsp_valid  (trk_rxrsp_valid),
      .o_trk_rxrsp        (trk_rxrsp),
      .o_trk_rxdat_valid  (trk_rxdat_valid),
      .o_trk_rxdat        (trk_rxdat),
      .o_trk_lookup_entry (fill_lookup_entry),
      .i_trk_lookup_line  (fill_lookup_line),
      .i_trk_lookup_ok    (fill_lookup_ok),
      .i_trk_granule      (fill_lookup_granule),
      .o_trk_first_valid  (fill_first_valid),
      .o_trk_first_entry  (fill_first_entry),
      .o_snp_req_valid    (snp_req_valid),
      .i_snp_req_ready    (snp_req_ready),
      .o_snp_req          (snp_req),
      .i_snp_rsp_valid    (snp_txrsp_valid),
      .o_snp_rsp_ready    (snp_txrsp_ready),
      .i_snp_rsp          (snp_txrsp),
      .i_snp_dat_valid    (snp_txdat_valid),
      .o_snp_dat_ready    (snp_txdat_ready),
      .i_snp_dat          (snp_txdat),
      .i_dir_starve       (dir_starve),
      .o_lb_wr_valid      (lb_wr_valid[LB_PORT_FABRIC]),
      .i_lb_wr_ready      (lb_wr_ready[LB_PORT_FABRIC]),
      .o_lb_wr            (lb_wr[LB_PORT_FABRIC]),
      .o_lb_rd_valid      (lb_rd_valid[LB_PORT_FABRIC]),
      .i_lb_rd_ready      (lb_rd_ready[LB_PORT_FABRIC]),
      .o_lb_rd            (lb_rd[LB_PORT_FABRIC]),
      .i_lb_rdata_valid   (lb_rdata_valid[LB_PORT_FABRIC]),
      .i_lb_rdata         (lb_rdata[LB_PORT_FABRIC]),
      .o_lb_free_valid    (lb_free_valid[LB_FREE_FABRIC]),
      .o_lb_free_line     (lb_free_line[LB_FREE_FABRIC]),
      .o_err              (fab_err),
      .o_evt_parity       (fab_evt_parity),
      .o_evt_poison       (fab_evt_poison),
      .o_err_pair         (fab_err_pair),
      .i_snp_dat_stamp_valid(snp_txdat_stamp_valid),
      .i_snp_dat_stamp      (snp_txdat_stamp),
      .o_fence_perf_valid   (fab_fence_perf_valid),
      .o_fence_perf         (fab_fence_perf)
  );

  // LINE BUFFER
  rpf_line_buffer u_line_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_ready(lb_alloc_ready),
      .o_alloc_line (lb_alloc_line),
      .i_alloc      (lb_alloc),
      .i_free_valid (lb_free_valid),
      .i_free_line  (lb_free_line),
      .i_wr_valid   (lb_wr_valid),
      .o_wr_ready   (lb_wr_ready),
      .i_wr         (lb_wr),
      .i_rd_valid   (lb_rd_valid),
      .o_rd_ready   (lb_rd_ready),
      .i_rd         (lb_rd),
      .o_rdata_valid(lb_rdata_valid),
      .o_rdata      (lb_rdata),
      .o_free_count (lb_free_count)
  );

  // REQUEST TRACKER
  rpf_req_tracker u_req_tracker (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_adm_valid       (adm_valid),
      .o_adm_ready_read  (adm_ready_read),
      .o_adm_ready_wb    (adm_ready_wb),
      .i_adm             (adm),
      .i_adm_stamp       (trk_adm_stamp),
      .i_adm_far         (atm_far_valid),
      .o_rsp_valid       (trk_rsp_valid),
      .i_rsp_ready       (trk_rsp_ready),
      .o_rsp             (trk_rsp),
      .o_rsp_granule     (trk_rsp_granule),
      .i_rsp_done_valid  (rsp_done_valid),
      .i_rsp_done_entry  (rsp_done_entry),
      .i_rsp_cleared     (rsp_cleared),
      .i_lb_alloc_ready  (lb_alloc_ready[LCLASS_FILL]),
      .i_lb_alloc_line   (lb_alloc_line[LCLASS_FILL]),
      .o_lb_alloc        (lb_alloc[LCLASS_FILL]),
      .o_lb_free_valid   (lb_free_valid[LB_FREE_TRACKER]),
      .o_lb_free_line    (lb_free_line[LB_FREE_TRACKER]),
      .o_txreq_valid     (txreq_valid),
      .i_txreq_ready     (txreq_ready),
      .o_txreq           (txreq),
      .i_reissue_valid   (reissue_valid),
      .i_reissue_entry   (reissue_entry),
      .o_ack_valid       (ack_valid),
      .i_ack_ready       (ack_ready),
      .o_ack_dbid        (ack_dbid),
      .o_ack_entry       (ack_entry),
      .i_acked_valid     (acked_valid),
      .i_acked_entry     (acked_entry),
      .o_wdata_valid     (wdata_valid),
      .i_wdata_ready     (wdata_ready),
      .o_wdata           (wdata),
      .i_rxrsp_valid     (trk_rxrsp_valid),
      .i_rxrsp           (trk_rxrsp),
      .i_rxdat_valid     (trk_rxdat_valid),
      .i_rxdat           (trk_rxdat),
      .i_lookup_entry    (fill_lookup_entry),
      .o_lookup_line     (fill_lookup_line),
      .o_lookup_ok       (fill_lookup_ok),
      .o_lookup_granule  (fill_lookup_granule),
      .i_first_beat_valid(fill_first_valid),
      .i_first_beat_entry(fill_first_entry),
      .o_dir_check_valid (trk_check_valid),
      .i_dir_check_ready (trk_check_ready),
      .o_dir_check       (trk_check),
      .o_dir_update_valid(trk_update_valid),
      .i_dir_update_ready(trk_update_ready),
      .o_dir_update      (trk_update),
      .i_dir_res_valid   (trk_res_valid),
      .i_dir_res         (dir_res),
      .i_snp_res_valid   (snp_res_valid),
      .i_dir_cmd_valid   (trk_cmd_valid),
      .i_dir_cmd         (trk_cmd),
      .i_cam_granule     (trk_cam_granule),
      .o_cam             (trk_cam),
      .i_rcl_cam_valid   (rcl_trk_cam_valid),
      .i_rcl_cam_granule (rcl_trk_cam_granule),
      .o_rcl_cam         (rcl_trk_cam),
      .i_rcl_lost_valid  (rcl_lost_valid),
      .i_rcl_lost_entry  (rcl_lost_entry),
      .i_rcl_wb_valid    (rcl_wb_valid),
      .o_rcl_wb_ready    (rcl_wb_ready),
      .i_rcl_wb          (rcl_wb),
      .i_atm_exec_valid  (atm_exec_valid),
      .i_atm_exec_line   (atm_exec_line),
      .o_atm_far_lookup_line(atm_far_lookup_line),
      .i_atm_far_lookup  (atm_far_lookup),
      .o_atm_far_comp_valid(atm_far_comp_valid),
      .o_atm_far_comp    (atm_far_comp),
      .o_atm_tmo_valid   (atm_tmo_valid),
      .o_atm_tmo_line    (atm_tmo_line),
      .o_err             (trk_err),
      .o_evt_read        (trk_evt_read),
      .o_evt_writeback   (trk_evt_writeback),
      .o_evt_atomic_far  (trk_evt_atomic_far),
      .o_fence_take_valid(fence_take_valid),
      .o_fence_take_stamp(fence_take_stamp),
      .o_fence_perf_valid(trk_fence_perf_valid),
      .o_fence_perf      (trk_fence_perf)
  );

  // SNOOP ENGINE
  assign snp_txdat_sent = o_txdat_valid && (o_txdat.op == FDAT_SNP_RESP_DATA) && o_txdat.beat;

  rpf_snoop_engine u_snoop_engine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_req_valid       (snp_req_valid),
      .o_req_ready       (snp_req_ready),
      .i_req             (snp_req),
      .o_txrsp_valid     (snp_txrsp_valid),
      .i_txrsp_ready     (snp_txrsp_ready),
      .o_txrsp           (snp_txrsp),
      .o_txdat_valid     (snp_txdat_valid),
      .i_txdat_ready     (snp_txdat_ready),
      .o_txdat           (snp_txdat),
      .i_txdat_sent      (snp_txdat_sent),
      .o_dir_lookup_valid(snp_lookup_valid),
      .i_dir_lookup_ready(snp_lookup_ready),
      .o_dir_lookup      (snp_lookup),
      .o_dir_update_valid(snp_update_valid),
      .i_dir_update_ready(snp_update_ready),
      .o_dir_update      (snp_update),
      .i_dir_res_valid   (snp_res_valid),
      .i_dir_res         (dir_res),
      .o_msg_valid       (snp_msg_valid),
      .i_msg_ready       (snp_msg_ready),
      .o_msg             (snp_msg),
      .i_line_lookup_id  (snp_line_lookup_id),
      .o_line_lookup_line(snp_line_lookup_line),
      .i_msg_rsp_valid   (snp_msg_rsp_valid),
      .i_msg_rsp         (snp_msg_rsp),
      .i_cam_granule     (snp_cam_granule),
      .o_cam_hit         (snp_cam_hit),
      .i_dir_cam_granule (trk_cam_granule),
      .o_dir_cam_fwd     (snp_dir_cam_fwd),
      .i_lb_alloc_ready  (lb_alloc_ready[LCLASS_SNOOP]),
      .i_lb_alloc_line   (lb_alloc_line[LCLASS_SNOOP]),
      .o_lb_alloc        (snp_lb_alloc),
      .o_lb_free_valid   (lb_free_valid[LB_FREE_SNOOP]),
      .o_lb_free_line    (lb_free_line[LB_FREE_SNOOP]),
      .o_err             (snp_err),
      .o_evt_dir_answered(snp_evt_dir_answered),
      .o_evt_forwarded   (snp_evt_forwarded),
      .i_fence_take_valid(fence_take_valid),
      .i_fence_take_stamp(fence_take_stamp),
      .o_fence_perf_valid(snp_fence_perf_valid),
      .o_fence_perf      (snp_fence_perf),
      .o_txdat_stamp_valid(snp_txdat_stamp_valid),
      .o_txdat_stamp      (snp_txdat_stamp)
  );

  // FENCE ENGINE
  // Performed writes: withdrawn writes from the crossbar, the tracker, the snoop engine, the
  // atomic unit and the fabric port's TXDAT.
  rpf_fence_engine #(
      .PERF_PORTS(5)
  ) u_fence_engine (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write_valid(fence_write_valid),
      .i_write(fence_write),
      .i_open_valid(fence_open_valid),
      .i_open(fence_open),
      .o_write_block(fence_write_block),
      .i_adm_valid(fence_adm_valid),
      .o_adm_ready(fence_adm_ready),
      .i_adm_port(fence_adm.port),
      .i_adm_txn(fence_adm.txn),
      .i_adm_stamp(fence_adm.stamp),
      .i_perf_valid({
        fab_fence_perf_valid,
        atm_fence_perf_valid,
        snp_fence_perf_valid,
        trk_fence_perf_valid,
        fence_cancel_valid
      }),
      .i_perf({fab_fence_perf, atm_fence_perf, snp_fence_perf, trk_fence_perf, fence_cancel}),
      .o_rsp_valid(fence_rsp_valid),
      .i_rsp_ready(fence_rsp_ready),
      .o_rsp(fence_rsp),
      .i_taken(fence_taken),
      .o_done_valid(fence_done_valid),
      .o_done_stream(fence_done_stream)
  );

  // RECALL ENGINE
  rpf_recall_engine u_recall_engine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_alloc_valid     (rcl_alloc_valid),
      .i_alloc           (rcl_alloc),
      .o_slot_avail      (rcl_slot_avail),
      .i_cmd_valid       (rcl_cmd_valid),
      .i_cmd             (rcl_cmd),
      .o_dir_upd_valid   (rcl_update_valid),
      .i_dir_upd_ready   (rcl_update_ready),
      .o_dir_upd         (rcl_update),
      .o_dir_rel_valid   (rcl_release_valid),
      .i_dir_rel_ready   (rcl_release_ready),
      .o_dir_rel         (rcl_release),
      .i_dir_res_valid   (rcl_res_valid),
      .i_dir_res         (dir_res),
      .i_cam_region      (rcl_cam_region),
      .i_cam_gidx        (rcl_cam_gidx),
      .o_cam             (rcl_cam),
      .o_msg_valid       (rcl_msg_valid),
      .i_msg_ready       (rcl_msg_ready),
      .o_msg             (rcl_msg),
      .i_line_lookup_id  (rcl_line_lookup_id),
      .o_line_lookup_line(rcl_line_lookup_line),
      .i_msg_rsp_valid   (rcl_msg_rsp_valid),
      .i_msg_rsp         (rcl_msg_rsp),
      .o_trk_cam_valid   (rcl_trk_cam_valid),
      .o_trk_cam_granule (rcl_trk_cam_granule),
      .i_trk_cam         (rcl_trk_cam),
      .o_trk_lost_valid  (rcl_lost_valid),
      .o_trk_lost_entry  (rcl_lost_entry),
      .o_snp_cam_granule (snp_cam_granule),
      .i_snp_cam_hit     (snp_cam_hit),
      .i_lb_alloc_ready  (lb_alloc_ready[LCLASS_RECALL]),
      .i_lb_alloc_line   (lb_alloc_line[LCLASS_RECALL]),
      .o_lb_alloc        (lb_alloc[LCLASS_RECALL]),
      .o_lb_free_valid   (lb_free_valid[LB_FREE_RECALL]),
      .o_lb_free_line    (lb_free_line[LB_FREE_RECALL]),
      .o_wb_valid        (rcl_wb_out_valid),
      .i_wb_ready        (rcl_wb_out_ready),
      .o_wb              (rcl_wb_out),
      .o_err             (rcl_err),
      .o_evt_recall      (rcl_evt_recall),
      .i_pin_msg_valid   (o_ssnp_valid),
      .i_pin_msg         (o_ssnp),
      .i_pin_rsp_valid   (i_ssnp_rsp_valid & o_ssnp_rsp_ready),
      .i_pin_rsp         (i_ssnp_rsp),
      .o_lb_wr_valid     (rcl_lb_wr_valid),
      .i_lb_wr_ready     (lb_wr_ready[LB_PORT_XBAR] && lb_wr_pick_rcl),
      .o_lb_wr           (rcl_lb_wr)
  );

  // DIRECTORY SLICES
  for (genvar dslice = 0; dslice < D; dslice++) begin : g_dir
    rpf_dir_slice #(
        .DSLICE(dslice)
    ) u_dir_slice (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .i_inj             (ras_inj),
        .o_init_done       (dir_init_done[dslice]),
        .i_snp_lookup_valid(snp_lookup_valid[dslice]),
        .o_snp_lookup_ready(snp_lookup_ready[dslice]),
        .i_snp_lookup      (snp_lookup[dslice]),
        .i_snp_update_valid(snp_update_valid[dslice]),
        .o_snp_update_ready(snp_update_ready[dslice]),
        .i_snp_update      (snp_update[dslice]),
        .i_trk_update_valid(trk_update_valid[dslice]),
        .o_trk_update_ready(trk_update_ready[dslice]),
        .i_trk_update      (trk_update[dslice]),
        .i_rcl_update_valid(rcl_update_valid[dslice]),
        .o_rcl_update_ready(rcl_update_ready[dslice]),
        .i_rcl_update      (rcl_update[dslice]),
        .i_trk_check_valid (trk_check_valid[dslice]),
        .o_trk_check_ready (trk_check_ready[dslice]),
        .i_trk_check       (trk_check[dslice]),
        .i_rcl_op_valid    (rcl_release_valid[dslice]),
        .o_rcl_op_ready    (rcl_release_ready[dslice]),
        .i_rcl_op          (rcl_release[dslice]),
        .o_snp_res_valid   (snp_res_valid[dslice]),
        .o_trk_res_valid   (trk_res_valid[dslice]),
        .o_rcl_res_valid   (rcl_res_valid[dslice]),
        .o_res             (dir_res[dslice]),
        .o_trk_cam_granule (trk_cam_granule[dslice]),
        .i_trk_cam         (trk_cam[dslice]),
        .o_rcl_cam_region  (rcl_cam_region[dslice]),
        .o_rcl_cam_gidx    (rcl_cam_gidx[dslice]),
        .i_rcl_cam         (rcl_cam[dslice]),
        .o_atm_cam_granule (atm_cam_granule[dslice]),
        .i_atm_cam         (atm_cam[dslice]),
        .i_snp_cam_fwd     (snp_dir_cam_fwd[dslice]),
        .o_trk_cmd_valid   (trk_cmd_valid[dslice]),
        .o_trk_cmd         (trk_cmd[dslice]),
        .o_rcl_alloc_valid (rcl_alloc_valid[dslice]),
        .o_rcl_alloc       (rcl_alloc[dslice]),
        .i_rcl_slot_avail  (rcl_slot_avail[dslice]),
        .o_rcl_cmd_valid   (rcl_cmd_valid[dslice]),
        .o_rcl_cmd         (rcl_cmd[dslice]),
        .o_atm_cmd_valid   (atm_cmd_valid[dslice]),
        .o_atm_cmd         (atm_cmd[dslice]),
        .o_starve          (dir_starve[dslice]),
        .o_err             (dir_err[dslice]),
        .o_evt_ce          (dir_evt_ce[dslice]),
        .o_evt_ue          (dir_evt_ue[dslice]),
        .o_err_ext         (dir_err_ext[dslice]),
        .o_ras             (dir_ras[dslice]),
        .i_ras             (ras_dir[dslice])
    );
  end

  // ATOMIC UNIT
  rpf_atomic_unit u_atomic_unit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_adm_valid       (atm_adm_valid),
      .o_adm_ready       (atm_adm_ready),
      .i_adm             (atm_adm),
      .o_rsp_valid       (atm_rsp_valid),
      .i_rsp_ready       (atm_rsp_ready),
      .o_rsp             (atm_rsp),
      .o_acq_valid       (atm_acq_valid),
      .i_acq_ready       (adm_ready_read),
      .o_acq             (atm_acq),
      .o_acq_pending     (atm_acq_pending),
      .i_acq_fill_line   (lb_alloc_line[LCLASS_FILL]),
      .i_fill_valid      (lb_wr_valid[LB_PORT_FABRIC] && lb_wr_ready[LB_PORT_FABRIC]),
      .i_fill            (lb_wr[LB_PORT_FABRIC]),
      .o_exec_valid      (atm_exec_valid),
      .o_exec_line       (atm_exec_line),
      .i_tmo_valid       (atm_tmo_valid),
      .i_tmo_line        (atm_tmo_line),
      .o_wb_valid        (atm_wb_valid),
      .i_wb_ready        (atm_wb_ready),
      .o_wb              (atm_wb),
      .o_far_valid       (atm_far_valid),
      .i_far_ready       (adm_ready_read),
      .o_far             (atm_far),
      .i_far_comp_valid  (atm_far_comp_valid),
      .i_far_comp        (atm_far_comp),
      .i_far_lookup_line (atm_far_lookup_line),
      .o_far_lookup      (atm_far_lookup),
      .i_cam_granule     (atm_cam_granule),
      .o_cam             (atm_cam),
      .i_cmd_valid       (atm_cmd_valid),
      .i_cmd             (atm_cmd),
      .i_lb_snp_ready    (lb_alloc_ready[LCLASS_SNOOP] && !snp_lb_alloc),
      .i_lb_snp_line     (lb_alloc_line[LCLASS_SNOOP]),
      .o_lb_snp_alloc    (atm_lb_snp_alloc),
      .i_lb_wb_ready     (lb_alloc_ready[LCLASS_WB] && !xbar_lb_alloc),
      .i_lb_wb_line      (lb_alloc_line[LCLASS_WB]),
      .o_lb_wb_alloc     (atm_lb_wb_alloc),
      .o_lb_wr_valid     (atm_lb_wr_valid),
      .i_lb_wr_ready     (lb_wr_ready[LB_PORT_XBAR] && lb_wr_pick_atm),
      .o_lb_wr           (atm_lb_wr),
      .o_fence_perf_valid(atm_fence_perf_valid),
      .o_fence_perf      (atm_fence_perf),
      .o_evt_near        (atm_evt_near)
  );

  // RAS UNIT
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic                        inj_done;
  logic                        ue_busy;
  logic                        ue_done;

  rpf_ras u_ras (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .i_scrub_enable  (cfg.scrub_enable),
      .i_scrub_interval(scrub_interval),
      .i_inj           (inj),
      .o_inj_done      (inj_done),
      .o_inj           (ras_inj),
      .i_dir           (dir_ras),
      .o_dir           (ras_dir),
      .o_ue_busy       (ue_busy),
      .o_ue_done       (ue_done)
  );

  // REGISTERS
  logic xbar_evt_poison;

  assign xbar_evt_poison = xbar_err.valid && xbar_err.err == ERR_POISON;

  rpf_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .i_init_done       (init_done),
      .o_cfg             (cfg),
      .o_scrub_interval  (scrub_interval),
      .o_inj             (inj),
      .i_inj_done        (inj_done),
      .i_ue_busy         (ue_busy),
      .i_ue_done         (ue_done),
      .i_err             ({fab_err_pair, dir_err, rcl_err, snp_err, trk_err, xbar_err, fab_err}),
      .i_err_ext         (dir_err_ext),
      .i_evt_dir_ce      (dir_evt_ce),
      .i_evt_dir_ue      (dir_evt_ue),
      .i_evt_parity      (fab_evt_parity),
      .i_evt_poison      ({xbar_evt_poison, fab_evt_poison}),
      .i_evt_dir_answered(snp_evt_dir_answered),
      .i_evt_forwarded   (snp_evt_forwarded),
      .i_evt_recall      (rcl_evt_recall),
      .i_evt_read        (trk_evt_read),
      .i_evt_writeback   (trk_evt_writeback),
      .i_evt_atomic_near (atm_evt_near),
      .i_evt_atomic_far  (trk_evt_atomic_far)
  );

  // ASSERTIONS
  a_lb_wr_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({lb_wr_pick_atm, lb_wr_pick_rcl}));

  a_lb_wr_stalled_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_wr_valid[LB_PORT_XBAR] && !lb_wr_ready[LB_PORT_XBAR] |=>
        lb_wr_valid[LB_PORT_XBAR] && $stable(lb_wr[LB_PORT_XBAR]));

  // COVER POINTS
`ifndef SYNTHESIS
  localparam int unsigned NUM_ERR_TYPES = 11;

  logic [3:0] fence_seen;  // kind and scope of the fences taken this cycle
  err_event_t [rpf_regs_pkg::NUM_ERR_SOURCES-1:0] err_all;
  logic [NUM_ERR_TYPES:1] error_seen;  // error type codes raised this cycle

  assign err_all = {fab_err_pair, dir_err, rcl_err, snp_err, trk_err, xbar_err, fab_err};

  always_comb begin
    error_seen = '0;
    for (int unsigned code = 1; code <= NUM_ERR_TYPES; code++) begin
      for (int unsigned source = 0; source < rpf_regs_pkg::NUM_ERR_SOURCES; source++) begin
        if (err_all[source].valid && (rpf_regs_pkg::type_code(
                err_all[source].err, err_all[source].unit
            ) == 4'(code))) begin
          error_seen[code] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    fence_seen = '0;
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      if (i_sreq_valid[port] && o_sreq_ready[port] && (i_sreq[port].op == SREQ_FENCE)) begin
        fence_seen[{i_sreq[port].fence_kind, i_sreq[port].fence_scope}] = 1'b1;
      end
    end
  end

  c_fence_acquire_device :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_seen[{FENCE_ACQUIRE, SCOPE_DEVICE}]);

  c_fence_acquire_system :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_seen[{FENCE_ACQUIRE, SCOPE_SYSTEM}]);

  c_fence_release_device :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_seen[{FENCE_RELEASE, SCOPE_DEVICE}]);

  c_fence_release_system :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fence_seen[{FENCE_RELEASE, SCOPE_SYSTEM}]);

  c_far_atomic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txreq_valid && (o_txreq.op == FREQ_ATOMIC));

  c_error_1_hdr_parity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[1]);

  c_error_2_tag_fatal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[2]);

  c_error_3_dir_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[3]);

  c_error_4_trk_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[4]);

  c_error_5_snp_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[5]);

  c_error_6_recall_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[6]);

  c_error_7_unexpected_rsp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[7]);

  c_error_8_slice_protocol :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[8]);

  c_error_9_data_parity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[9]);

  c_error_10_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[10]);

  c_error_11_dir_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    error_seen[11]);

  // PARKED FENCE STAMPS
  // A stamp parked under a recall claim's line leaves only when a snoop takes the claim or the
  // claim is allocated in the tracker, so the line must hold the claim while the stamp waits.
  // Neither unit has a port for its half, so both are read by name here, in simulation only.
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_parked_assert
    a_parked_stamp_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_req_tracker.u_fence.parked_valid_r[line] |->
          u_recall_engine.u_lines.state_r[line] inside
          {rpf_rcl_pkg::LN_CLAIM, rpf_rcl_pkg::LN_ARM, rpf_rcl_pkg::LN_OFFER});
  end
`endif

endmodule
