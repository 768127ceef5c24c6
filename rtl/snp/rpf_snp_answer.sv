// Answers to the home on TXRSP and TXDAT, with the error and event reports they raise
module rpf_snp_answer
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_snp_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic       [                 7:0] i_starve_limit,
    // trackers
    input  fab_txn_t                          i_txn             [NUM_SNP_TRACKERS],
    input  gstate_e                           i_kept            [NUM_SNP_TRACKERS],
    input  line_id_t                          i_line            [NUM_SNP_TRACKERS],
    input  granule_t                          i_granule         [NUM_SNP_TRACKERS],
    input  logic       [NUM_SNP_TRACKERS-1:0] i_rsp_pend,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_rsp_dir,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_dat_pend,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_dat_poison,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_sent,
    // directory answers straight from P3
    input  logic                              i_direct_any,
    input  fab_txn_t                          i_direct_txn,
    output logic                              o_sel_direct,
    // answers taken from the trackers
    output logic                              o_rsp_load_pend,
    output snp_id_t                           o_rsp_load_idx,
    output logic                              o_txdat_load,
    output snp_id_t                           o_txdat_idx,
    // fabric answers
    output logic                              o_txrsp_valid,
    input  logic                              i_txrsp_ready,
    output snp_txrsp_t                        o_txrsp,
    output logic                              o_txdat_valid,
    input  logic                              i_txdat_ready,
    output snp_txdat_t                        o_txdat,
    input  logic                              i_txdat_sent,  // SnpRespData last beat sent
    // data answers not yet on the link, for writeback and Evict checks
    input  granule_t   [  NUM_DIR_SLICES-1:0] i_cam_granule,
    output logic       [  NUM_DIR_SLICES-1:0] o_cam_flight,
    // errors and events
    input  err_event_t                        i_ans_err,
    output err_event_t                        o_err,
    output logic                              o_evt_dir_answered,
    output logic                              o_evt_forwarded
);

  localparam int unsigned T = NUM_SNP_TRACKERS;

  // TXRSP
  // Directory answers always go first, and a forwarded answer takes a cycle that none of them
  // needs. A forwarded answer that has waited the starvation limit may take one cycle from them,
  // so that the fabric port sees it waiting and withholds RXSNP credits. This is allowed again
  // only after a cycle with nothing to send, because every cycle taken from a stream of
  // directory answers delays all of the answers behind it until the stream pauses.
  logic               txrsp_valid_r;
  snp_txrsp_t         txrsp_r;
  logic               txrsp_free;
  logic       [T-1:0] rsp_dir_vec;
  logic       [T-1:0] rsp_fwd_vec;
  snp_id_t            rsp_dir_idx;
  logic               rsp_dir_any;
  snp_id_t            rsp_fwd_idx;
  logic               rsp_fwd_any;
  logic       [  7:0] fwd_wait_r;
  logic       [  7:0] fwd_wait_nxt;
  logic       [  7:0] starve_limit;
  logic               fwd_urgent;
  logic               fwd_escape_r;  // a starving forwarded answer may take a cycle
  logic               dir_idle;
  logic               sel_fwd;
  logic               sel_pend_dir;
  logic               sel_direct;
  logic               rsp_load_pend;
  snp_id_t            rsp_load_idx;

  assign rsp_dir_vec = i_rsp_pend & i_rsp_dir;
  assign rsp_fwd_vec = i_rsp_pend & ~i_rsp_dir;

  // Round robin, so a directory answer held back once cannot be passed by later ones for good
  rpf_rr_arb #(
      .N(T)
  ) u_arb_rsp_dir (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rsp_dir_vec),
      .i_advance    (sel_pend_dir),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index is enough.
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_idx  (rsp_dir_idx),
      .o_grant_valid(rsp_dir_any)
  );

  rpf_rr_arb #(
      .N(T)
  ) u_arb_rsp_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rsp_fwd_vec),
      .i_advance    (sel_fwd),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index is enough.
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_idx  (rsp_fwd_idx),
      .o_grant_valid(rsp_fwd_any)
  );

  assign starve_limit = (i_starve_limit == '0) ? 8'd1 : i_starve_limit;
  assign fwd_urgent = (fwd_wait_r >= starve_limit);
  assign txrsp_free = !txrsp_valid_r || i_txrsp_ready;
  assign dir_idle = !rsp_dir_any && !i_direct_any;
  assign sel_fwd = txrsp_free && rsp_fwd_any && (dir_idle || (fwd_urgent && fwd_escape_r));
  assign sel_pend_dir = txrsp_free && !sel_fwd && rsp_dir_any;
  assign sel_direct = txrsp_free && !sel_fwd && !rsp_dir_any && i_direct_any;
  assign rsp_load_pend = sel_fwd || sel_pend_dir;
  assign rsp_load_idx = sel_fwd ? rsp_fwd_idx : rsp_dir_idx;

  always_comb begin
    fwd_wait_nxt = '0;
    if (rsp_fwd_any && !sel_fwd && (fwd_wait_r != '1)) begin
      fwd_wait_nxt = fwd_wait_r + 8'd1;
    end else if (rsp_fwd_any && !sel_fwd) begin
      fwd_wait_nxt = fwd_wait_r;
    end
  end

  // The queued candidates are read from registers ahead of the choice.
  snp_txrsp_t rsp_fwd_flit;
  snp_txrsp_t rsp_dir_flit;

  always_comb begin
    rsp_fwd_flit.txn = i_txn[rsp_fwd_idx];
    rsp_fwd_flit.state = i_kept[rsp_fwd_idx];
    rsp_fwd_flit.from_dir = i_rsp_dir[rsp_fwd_idx];
    rsp_dir_flit.txn = i_txn[rsp_dir_idx];
    rsp_dir_flit.state = i_kept[rsp_dir_idx];
    rsp_dir_flit.from_dir = i_rsp_dir[rsp_dir_idx];
  end

  always_ff @(posedge i_clk) begin
    if (sel_direct) begin
      txrsp_r.txn <= i_direct_txn;
      txrsp_r.state <= GS_I;
      txrsp_r.from_dir <= 1'b1;
    end else if (sel_fwd) begin
      txrsp_r <= rsp_fwd_flit;
    end else if (sel_pend_dir) begin
      txrsp_r <= rsp_dir_flit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txrsp_valid_r <= 1'b0;
      fwd_wait_r <= '0;
      fwd_escape_r <= 1'b1;
    end else begin
      txrsp_valid_r <= (txrsp_valid_r && !i_txrsp_ready) || sel_direct || rsp_load_pend;
      fwd_wait_r <= fwd_wait_nxt;
      if (txrsp_free && dir_idle && !rsp_fwd_any) begin
        fwd_escape_r <= 1'b1;
      end else if (sel_fwd && !dir_idle) begin
        fwd_escape_r <= 1'b0;
      end
    end
  end

  assign o_txrsp_valid = txrsp_valid_r;
  assign o_txrsp = txrsp_r;

  // TXDAT
  logic               txdat_valid_r;
  snp_txdat_t         txdat_r;
  logic               txdat_fwd_r;  // a message went to the slice for this answer
  granule_t           txdat_granule_r;
  logic               txdat_load;
  snp_id_t            txdat_idx;
  logic               txdat_any;
  logic               flight_full;
  logic       [T-1:0] dat_req;

  assign dat_req = flight_full ? '0 : i_dat_pend;

  rpf_rr_arb #(
      .N(T)
  ) u_arb_txdat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (dat_req),
      .i_advance    (txdat_load),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index is enough.
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_idx  (txdat_idx),
      .o_grant_valid(txdat_any)
  );

  assign txdat_load = txdat_any && (!txdat_valid_r || i_txdat_ready);

  always_ff @(posedge i_clk) begin
    if (txdat_load) begin
      txdat_r.txn <= i_txn[txdat_idx];
      txdat_r.state <= i_dat_poison[txdat_idx] ? GS_I : i_kept[txdat_idx];
      txdat_r.line <= i_line[txdat_idx];
      txdat_r.poison_all <= i_dat_poison[txdat_idx];
      txdat_r.free_line <= !i_dat_poison[txdat_idx];
      txdat_fwd_r <= i_sent[txdat_idx];
      txdat_granule_r <= i_granule[txdat_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txdat_valid_r <= 1'b0;
    end else begin
      txdat_valid_r <= (txdat_valid_r && !i_txdat_ready) || txdat_load;
    end
  end

  assign o_txdat_valid = txdat_valid_r;
  assign o_txdat = txdat_r;

  // DATA IN FLIGHT
  // The fabric port queues TXDAT behind this register, and an answer can wait there for link
  // credits after its tracker is free. Its granule is kept here, in load order, until its last
  // beat is on the link, so that a writeback check cannot count the write performed before the
  // data has left. FLIGHT covers this register, the fabric port's queue of four and its two
  // pipeline stages, and loads stop while it is full.
  localparam int unsigned FLIGHT = 8;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);

  logic     [  FLIGHT-1:0] flight_valid_r;
  granule_t                flight_granule_r[FLIGHT];
  logic     [FLIGHT_W-1:0] flight_head_r;
  logic     [FLIGHT_W-1:0] flight_tail_r;

  assign flight_full = flight_valid_r[flight_tail_r];

  always_ff @(posedge i_clk) begin
    if (txdat_load) begin
      flight_granule_r[flight_tail_r] <= i_granule[txdat_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_valid_r <= '0;
      flight_head_r  <= '0;
      flight_tail_r  <= '0;
    end else begin
      if (i_txdat_sent) begin
        flight_valid_r[flight_head_r] <= 1'b0;
        flight_head_r <= flight_head_r + 1'b1;
      end
      if (txdat_load) begin
        flight_valid_r[flight_tail_r] <= 1'b1;
        flight_tail_r <= flight_tail_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NUM_DIR_SLICES; d++) begin
      o_cam_flight[d] = 1'b0;
      for (int unsigned f = 0; f < FLIGHT; f++) begin
        o_cam_flight[d] |= flight_valid_r[f] && (flight_granule_r[f] == i_cam_granule[d]);
      end
    end
  end


  // ERRORS
  // A timeout is logged when its poisoned answer leaves. A slice error in the same cycle waits
  // one entry deep, and a further one is dropped.
  logic       txrsp_done;
  logic       txdat_done;
  logic       timeout_done;
  err_event_t err_r;
  err_event_t err_hold_r;

  assign txrsp_done   = txrsp_valid_r && i_txrsp_ready;
  assign txdat_done   = txdat_valid_r && i_txdat_ready;
  assign timeout_done = txdat_done && txdat_r.poison_all;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
      err_hold_r <= '0;
    end else begin
      err_r <= '0;
      if (timeout_done) begin
        err_r.valid <= 1'b1;
        err_r.err <= ERR_SNP_TIMEOUT;
        err_r.unit <= UNIT_SNOOP;
        err_r.addr <= {txdat_granule_r, GRANULE_OFFSET'(0)};
        err_r.syndrome <= ERR_SYNDROME_W'(txdat_r.txn);
      end else if (err_hold_r.valid) begin
        err_r <= err_hold_r;
      end else begin
        err_r <= i_ans_err;
      end
      if (err_hold_r.valid && !timeout_done) begin
        err_hold_r <= i_ans_err;
      end else if (!err_hold_r.valid && timeout_done) begin
        err_hold_r <= i_ans_err;
      end
    end
  end

  assign o_err = err_r;

  // EVENTS
  // Two answers can leave in one cycle, so a pulse owed is kept for the next.
  logic [OWED_W-1:0] dir_owed_r;
  logic [OWED_W-1:0] fwd_owed_r;
  logic [  OWED_W:0] dir_total;
  logic [  OWED_W:0] fwd_total;
  logic              evt_dir_r;
  logic              evt_fwd_r;

  assign dir_total = (OWED_W + 1)'(dir_owed_r) +
      (OWED_W + 1)'(txrsp_done && txrsp_r.from_dir) + (OWED_W + 1)'(txdat_done && !txdat_fwd_r);
  assign fwd_total = (OWED_W + 1)'(fwd_owed_r) +
      (OWED_W + 1)'(txrsp_done && !txrsp_r.from_dir) + (OWED_W + 1)'(txdat_done && txdat_fwd_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_owed_r <= '0;
      fwd_owed_r <= '0;
      evt_dir_r  <= 1'b0;
      evt_fwd_r  <= 1'b0;
    end else begin
      evt_dir_r  <= (dir_total != '0);
      evt_fwd_r  <= (fwd_total != '0);
      dir_owed_r <= (dir_total == '0) ? '0 : OWED_W'(dir_total - 1'b1);
      fwd_owed_r <= (fwd_total == '0) ? '0 : OWED_W'(fwd_total - 1'b1);
    end
  end

  assign o_evt_dir_answered = evt_dir_r;
  assign o_evt_forwarded = evt_fwd_r;

  assign o_sel_direct = sel_direct;
  assign o_rsp_load_pend = rsp_load_pend;
  assign o_rsp_load_idx = rsp_load_idx;
  assign o_txdat_load = txdat_load;
  assign o_txdat_idx = txdat_idx;

  // ASSERTIONS
  a_txrsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txrsp_valid && !i_txrsp_ready |=> o_txrsp_valid && $stable(
      o_txrsp
  ));

  // A forwarded answer goes ahead of a directory answer only once it starves.
  a_dir_answer_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_fwd && !dir_idle |-> fwd_urgent && fwd_escape_r);

  // Every SnpRespData on the link was loaded here first.
  a_flight_sent_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_txdat_sent |-> flight_valid_r[flight_head_r]);

  a_txdat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txdat_valid && !i_txdat_ready |=> o_txdat_valid && $stable(
      o_txdat
  ));

endmodule
