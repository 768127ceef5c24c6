// Link layer between the agent and the coherent fabric
module rpf_fabric_port
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the starvation limit concerns the fabric port.
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // FABRIC TX
    output logic                            o_txreq_valid,
    output freq_t                           o_txreq,
    input  logic                            i_txreq_lcrd,
    output logic                            o_txrsp_valid,
    output ftxrsp_t                         o_txrsp,
    input  logic                            i_txrsp_lcrd,
    output logic                            o_txdat_valid,
    output fdat_t                           o_txdat,
    input  logic                            i_txdat_lcrd,
    // FABRIC RX
    input  logic                            i_rxsnp_valid,
    input  fsnp_t                           i_rxsnp,
    output logic                            o_rxsnp_lcrd,
    input  logic                            i_rxrsp_valid,
    input  frxrsp_t                         i_rxrsp,
    output logic                            o_rxrsp_lcrd,
    input  logic                            i_rxdat_valid,
    input  fdat_t                           i_rxdat,
    output logic                            o_rxdat_lcrd,
    // REQUEST TRACKER
    input  logic                            i_trk_txreq_valid,
    output logic                            o_trk_txreq_ready,
    input  trk_txreq_t                      i_trk_txreq,
    output logic                            o_trk_reissue_valid,
    output trk_id_t                         o_trk_reissue_entry,
    input  logic                            i_trk_ack_valid,
    output logic                            o_trk_ack_ready,
    input  fab_txn_t                        i_trk_ack_dbid,
    input  trk_id_t                         i_trk_ack_entry,
    output logic                            o_trk_acked_valid,
    output trk_id_t                         o_trk_acked_entry,
    input  logic                            i_trk_wdata_valid,
    output logic                            o_trk_wdata_ready,
    input  fab_wdata_t                      i_trk_wdata,
    output logic                            o_trk_rxrsp_valid,
    output trk_rxrsp_t                      o_trk_rxrsp,
    output logic                            o_trk_rxdat_valid,
    output trk_rxdat_t                      o_trk_rxdat,
    output trk_id_t                         o_trk_lookup_entry,
    input  line_id_t                        i_trk_lookup_line,
    input  logic                            i_trk_lookup_ok,
    input  granule_t                        i_trk_granule,
    output logic                            o_trk_first_valid,
    output trk_id_t                         o_trk_first_entry,
    // SNOOP ENGINE
    output logic                            o_snp_req_valid,
    input  logic                            i_snp_req_ready,
    output snp_req_t                        o_snp_req,
    input  logic                            i_snp_rsp_valid,
    output logic                            o_snp_rsp_ready,
    input  snp_txrsp_t                      i_snp_rsp,
    input  logic                            i_snp_dat_valid,
    output logic                            o_snp_dat_ready,
    input  snp_txdat_t                      i_snp_dat,
    // DIRECTORY SLICES
    input  logic       [NUM_DIR_SLICES-1:0] i_dir_starve,
    // LINE BUFFER
    output logic                            o_lb_wr_valid,
    input  logic                            i_lb_wr_ready,
    output lb_wr_t                          o_lb_wr,
    output logic                            o_lb_rd_valid,
    input  logic                            i_lb_rd_ready,
    output lb_rd_t                          o_lb_rd,
    input  logic                            i_lb_rdata_valid,
    input  lb_rdata_t                       i_lb_rdata,
    output logic                            o_lb_free_valid,
    output line_id_t                        o_lb_free_line,
    // ERRORS AND EVENTS
    output err_event_t                      o_err,
    output logic                            o_evt_parity,
    output logic                            o_evt_poison,
    output err_event_t                      o_err_pair,
    // FENCE STAMPS
    input  logic                            i_snp_dat_stamp_valid,
    input  fence_stamp_t                    i_snp_dat_stamp,
    output logic                            o_fence_perf_valid,
    output fence_stamp_t                    o_fence_perf
);

  // LINK ENABLE
  // No RX credit leaves, and no request is taken, before the directory
  // slices are initialised. TX credits are counted from reset on.
  logic enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else if (i_init_done) begin
      enable_r <= 1'b1;
    end
  end

  // RXSNP CREDITS WITHHELD
  // Every return is held while a directory slice starves or a TXRSP flit has
  // waited too long. The credit register after it keeps this off the pins.
  logic txrsp_starved;
  logic snp_withhold;

  assign snp_withhold = (i_dir_starve != '0) || txrsp_starved;

  // RECEIVE
  logic                             retry_valid;
  pcrd_type_e                       retry_type;
  trk_id_t                          retry_entry;
  logic                             grant_valid;
  pcrd_type_e                       grant_type;
  err_event_t [NUM_ERR_SOURCES-1:0] err_new;
  logic                             rsp_evt_poison;
  logic                             dat_evt_poison;

  rpf_fab_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable_r),
      .i_rxsnp_valid    (i_rxsnp_valid),
      .i_rxsnp          (i_rxsnp),
      .o_rxsnp_lcrd     (o_rxsnp_lcrd),
      .i_rxrsp_valid    (i_rxrsp_valid),
      .i_rxrsp          (i_rxrsp),
      .o_rxrsp_lcrd     (o_rxrsp_lcrd),
      .i_snp_withhold   (snp_withhold),
      .o_snp_req_valid  (o_snp_req_valid),
      .i_snp_req_ready  (i_snp_req_ready),
      .o_snp_req        (o_snp_req),
      .o_trk_rxrsp_valid(o_trk_rxrsp_valid),
      .o_trk_rxrsp      (o_trk_rxrsp),
      .o_retry_valid    (retry_valid),
      .o_retry_type     (retry_type),
      .o_retry_entry    (retry_entry),
      .o_grant_valid    (grant_valid),
      .o_grant_type     (grant_type),
      .o_snp_err        (err_new[ESRC_SNP_HDR]),
      .o_rsp_err        (err_new[ESRC_RSP_HDR]),
      .o_rsp_id_err     (err_new[ESRC_RSP_ID]),
      .o_evt_poison     (rsp_evt_poison)
  );

  rpf_fab_rxdat u_rxdat (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (enable_r),
      .i_rxdat_valid     (i_rxdat_valid),
      .i_rxdat           (i_rxdat),
      .o_rxdat_lcrd      (o_rxdat_lcrd),
      .o_trk_lookup_entry(o_trk_lookup_entry),
      .i_trk_lookup_line (i_trk_lookup_line),
      .i_trk_lookup_ok   (i_trk_lookup_ok),
      .i_trk_granule     (i_trk_granule),
      .o_trk_rxdat_valid (o_trk_rxdat_valid),
      .o_trk_rxdat       (o_trk_rxdat),
      .o_trk_first_valid (o_trk_first_valid),
      .o_trk_first_entry (o_trk_first_entry),
      .o_lb_wr_valid     (o_lb_wr_valid),
      .i_lb_wr_ready     (i_lb_wr_ready),
      .o_lb_wr           (o_lb_wr),
      .o_hdr_err         (err_new[ESRC_DAT_HDR]),
      .o_word_err        (err_new[ESRC_DAT_WORD]),
      .o_id_err          (err_new[ESRC_DAT_ID]),
      .o_poison_err      (err_new[ESRC_DAT_POISON]),
      .o_evt_poison      (dat_evt_poison)
  );

  // POISON EVENTS
  // RXRSP and RXDAT can both bring poison in one cycle, but the event output
  // counts one flit a cycle, so the second event waits in a count.
  localparam int unsigned POISON_WAIT_W = 8;

  logic [POISON_WAIT_W-1:0] poison_wait_r;
  logic [              1:0] poison_arrive;
  logic                     poison_lost;

  assign poison_arrive = {1'b0, rsp_evt_poison} + {1'b0, dat_evt_poison};
  assign o_evt_poison  = (poison_arrive != '0) || (poison_wait_r != '0);
  assign poison_lost   = (poison_arrive == 2'd2) && (poison_wait_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_wait_r <= '0;
    end else if (!poison_lost) begin
      poison_wait_r <= poison_wait_r + POISON_WAIT_W'(poison_arrive) - POISON_WAIT_W'(o_evt_poison);
    end
  end

  // RETRY BANK
  logic       [NUM_PCRD_TYPES-1:0] banked;
  logic                            spend_valid;
  pcrd_type_e                      spend_type;

  rpf_retry_bank u_retry_bank (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_retry_valid  (retry_valid),
      .i_retry_type   (retry_type),
      .i_retry_entry  (retry_entry),
      .i_grant_valid  (grant_valid),
      .i_grant_type   (grant_type),
      .i_spend_valid  (spend_valid),
      .i_spend_type   (spend_type),
      .o_banked       (banked),
      .o_reissue_valid(o_trk_reissue_valid),
      .o_reissue_entry(o_trk_reissue_entry)
  );

  // TRANSMIT
  logic   write_accept;
  order_t write_accept_count;
  order_t write_sent_count;
  order_t fwd_accept_count;
  order_t fwd_sent_count;

  rpf_fab_txreq u_txreq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (enable_r),
      .o_txreq_valid    (o_txreq_valid),
      .o_txreq          (o_txreq),
      .i_txreq_lcrd     (i_txreq_lcrd),
      .i_trk_txreq_valid(i_trk_txreq_valid),
      .o_trk_txreq_ready(o_trk_txreq_ready),
      .i_trk_txreq      (i_trk_txreq),
      .i_banked         (banked),
      .o_spend_valid    (spend_valid),
      .o_spend_type     (spend_type)
  );

  rpf_fab_txrsp u_txrsp (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (enable_r),
      .o_txrsp_valid       (o_txrsp_valid),
      .o_txrsp             (o_txrsp),
      .i_txrsp_lcrd        (i_txrsp_lcrd),
      .i_snp_rsp_valid     (i_snp_rsp_valid),
      .o_snp_rsp_ready     (o_snp_rsp_ready),
      .i_snp_rsp           (i_snp_rsp),
      .i_trk_ack_valid     (i_trk_ack_valid),
      .o_trk_ack_ready     (o_trk_ack_ready),
      .i_trk_ack_dbid      (i_trk_ack_dbid),
      .i_trk_ack_entry     (i_trk_ack_entry),
      .o_trk_acked_valid   (o_trk_acked_valid),
      .o_trk_acked_entry   (o_trk_acked_entry),
      .i_write_accept      (write_accept),
      .i_write_accept_count(write_accept_count),
      .i_write_sent_count  (write_sent_count),
      .o_fwd_accept_count  (fwd_accept_count),
      .o_fwd_sent_count    (fwd_sent_count),
      .i_starve_limit      (i_cfg.starve_limit),
      .o_starved           (txrsp_starved)
  );

  rpf_fab_txdat u_txdat (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (enable_r),
      .o_txdat_valid       (o_txdat_valid),
      .o_txdat             (o_txdat),
      .i_txdat_lcrd        (i_txdat_lcrd),
      .i_trk_wdata_valid   (i_trk_wdata_valid),
      .o_trk_wdata_ready   (o_trk_wdata_ready),
      .i_trk_wdata         (i_trk_wdata),
      .i_snp_dat_valid     (i_snp_dat_valid),
      .o_snp_dat_ready     (o_snp_dat_ready),
      .i_snp_dat           (i_snp_dat),
      .o_lb_rd_valid       (o_lb_rd_valid),
      .i_lb_rd_ready       (i_lb_rd_ready),
      .o_lb_rd             (o_lb_rd),
      .i_lb_rdata_valid    (i_lb_rdata_valid),
      .i_lb_rdata          (i_lb_rdata),
      .o_lb_free_valid     (o_lb_free_valid),
      .o_lb_free_line      (o_lb_free_line),
      .i_fwd_accept_count  (fwd_accept_count),
      .i_fwd_sent_count    (fwd_sent_count),
      .o_write_accept      (write_accept),
      .o_write_accept_count(write_accept_count),
      .o_write_sent_count  (write_sent_count),
      .i_snp_dat_stamp_valid(i_snp_dat_stamp_valid),
      .i_snp_dat_stamp      (i_snp_dat_stamp),
      .o_fence_perf_valid   (o_fence_perf_valid),
      .o_fence_perf         (o_fence_perf)
  );

  // ERROR REPORTS
  rpf_fab_err u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_err       (err_new),
      .o_err       (o_err),
      .o_evt_parity(o_evt_parity),
      .o_err_pair  (o_err_pair)
  );

  // ASSERTIONS
  a_no_poison_event_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !poison_lost)
  else $warning("rpf_fabric_port: a poison event was lost to overflow");

  a_no_rx_credit_withheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_withhold |=> !o_rxsnp_lcrd);

  a_nothing_taken_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enable_r |-> !(o_trk_txreq_ready || o_trk_ack_ready || o_trk_wdata_ready
      || o_snp_rsp_ready || o_snp_dat_ready));

endmodule
