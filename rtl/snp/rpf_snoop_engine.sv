// Fabric snoop trackers: directory lookup, forward to the owning slice and answer to the home
module rpf_snoop_engine
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_snp_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the snoop timeout and the starvation limit concern the snoop engine.
    input  cfg_t                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // fabric snoops and answers
    input  logic                                i_req_valid,
    output logic                                o_req_ready,
    input  snp_req_t                            i_req,
    output logic                                o_txrsp_valid,
    input  logic                                i_txrsp_ready,
    output snp_txrsp_t                          o_txrsp,
    output logic                                o_txdat_valid,
    input  logic                                i_txdat_ready,
    output snp_txdat_t                          o_txdat,
    // directory slices
    output logic           [NUM_DIR_SLICES-1:0] o_dir_lookup_valid,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_lookup_ready,
    output dir_op_t        [NUM_DIR_SLICES-1:0] o_dir_lookup,
    output logic           [NUM_DIR_SLICES-1:0] o_dir_update_valid,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_update_ready,
    output dir_op_t        [NUM_DIR_SLICES-1:0] o_dir_update,
    input  logic           [NUM_DIR_SLICES-1:0] i_dir_res_valid,
    input  dir_res_t       [NUM_DIR_SLICES-1:0] i_dir_res,
    // slices through the crossbar
    output logic                                o_msg_valid,
    input  logic                                i_msg_ready,
    output slice_snp_t                          o_msg,
    input  snp_id_t                             i_line_lookup_id,
    output line_id_t                            o_line_lookup_line,
    input  logic                                i_msg_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Poison travels in the line, so the summary bit is not needed.
    input  slice_snp_rsp_t                      i_msg_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // recall engine lookup
    input  granule_t                            i_cam_granule,
    output logic                                o_cam_hit,
    // line buffer, snoop class
    input  logic                                i_lb_alloc_ready,
    input  line_id_t                            i_lb_alloc_line,
    output logic                                o_lb_alloc,
    output logic                                o_lb_free_valid,
    output line_id_t                            o_lb_free_line,
    // errors and events
    output err_event_t                          o_err,
    output logic                                o_evt_dir_answered,
    output logic                                o_evt_forwarded,
    // fence stamps of writebacks whose data a snoop took
    input  logic           [NUM_DIR_SLICES-1:0] i_fence_take_valid,
    input  fence_stamp_t   [NUM_DIR_SLICES-1:0] i_fence_take_stamp,
    output logic                                o_fence_perf_valid,
    output fence_stamp_t                        o_fence_perf,
    output logic                                o_txdat_stamp_valid,
    output fence_stamp_t                        o_txdat_stamp
);

  localparam int unsigned T = NUM_SNP_TRACKERS;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned OP_TAG_W = 8;

  // TRACKERS
  snp_state_e state_r[T];
  snp_state_e state_nxt[T];
  fsnp_op_e op_r[T];
  fab_txn_t txn_r[T];
  granule_t granule_r[T];
  dslice_id_t dslice_r[T];
  ssnp_op_e fwd_op_r[T];
  ssnp_op_e fwd_op_nxt[T];
  line_id_t line_r[T];
  line_id_t line_nxt[T];
  gstate_e kept_r[T];  // state the agent keeps after the snoop
  gstate_e kept_nxt[T];
  logic [RETRY_W-1:0] retry_r[T];
  logic [RETRY_W-1:0] retry_nxt[T];
  logic [TIMER_W-1:0] timer_r[T];
  logic [TIMER_W-1:0] timer_nxt[T];
  logic [T-1:0] has_line_r;
  logic [T-1:0] has_line_nxt;
  logic [T-1:0] dirty_r;
  logic [T-1:0] dirty_nxt;
  logic [T-1:0] sent_r;  // a message went to the slice
  logic [T-1:0] sent_nxt;
  logic [T-1:0] answered_r;  // an answer to the home is queued or gone
  logic [T-1:0] answered_nxt;
  logic [T-1:0] timed_out_r;
  logic [T-1:0] timed_out_nxt;
  logic [T-1:0] rsp_pend_r;
  logic [T-1:0] rsp_pend_nxt;
  logic [T-1:0] rsp_dir_r;
  logic [T-1:0] rsp_dir_nxt;
  logic [T-1:0] dat_pend_r;
  logic [T-1:0] dat_pend_nxt;
  logic [T-1:0] dat_poison_r;
  logic [T-1:0] dat_poison_nxt;
  logic [T-1:0] free_pend_r;
  logic [T-1:0] free_pend_nxt;

  // ACCEPTANCE
  logic [T-1:0] free_vec;
  snp_id_t alloc_idx;
  logic free_any;
  logic open_r;  // acceptance open, closed one cycle for a queued lookup
  logic open_nxt;
  logic accept;
  dslice_id_t req_dslice;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      free_vec[t] = (state_r[t] == SNP_FREE);
    end
  end

  rpf_pick_first #(
      .N(T)
  ) u_pick_free (
      .i_vec  (free_vec),
      .o_idx  (alloc_idx),
      .o_valid(free_any)
  );

  assign o_req_ready = free_any && open_r;
  assign accept = i_req_valid && o_req_ready;
  assign req_dslice = dslice_of_granule(i_req.granule);

  // LOOKUP ISSUE
  // A new snoop goes straight to the lookup register of its directory slice. A queued lookup
  // that loses to a new snoop closes acceptance for one cycle, so it cannot starve.
  logic    [D-1:0] lk_valid_r;
  dir_op_t [D-1:0] lk_r;
  logic    [D-1:0] lk_free;
  logic    [D-1:0] lk_new;
  logic    [D-1:0] lk_load_new;
  logic    [D-1:0] lk_load_queued;
  logic    [T-1:0] queued_vec     [D];
  snp_id_t         queued_idx     [D];
  logic    [D-1:0] queued_any;

  for (genvar d = 0; d < D; d++) begin : g_lookup
    always_comb begin
      for (int unsigned t = 0; t < T; t++) begin
        queued_vec[d][t] = (state_r[t] == SNP_QUEUED) && (dslice_r[t] == DSLICE_W'(d));
      end
    end

    rpf_pick_first #(
        .N(T)
    ) u_pick_queued (
        .i_vec  (queued_vec[d]),
        .o_idx  (queued_idx[d]),
        .o_valid(queued_any[d])
    );

    assign lk_free[d] = !lk_valid_r[d] || i_dir_lookup_ready[d];
    assign lk_new[d] = accept && (req_dslice == DSLICE_W'(d));
    assign lk_load_new[d] = lk_new[d] && lk_free[d];
    assign lk_load_queued[d] = !lk_new[d] && lk_free[d] && queued_any[d];
  end

  assign open_nxt = !(|(lk_new & queued_any));

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      if (lk_load_new[d]) begin
        lk_r[d] <= '0;
        lk_r[d].opc <= DOP_SNP_LOOKUP;
        lk_r[d].granule <= i_req.granule;
        lk_r[d].tag <= OP_TAG_W'(alloc_idx);
        lk_r[d].snp_op <= i_req.op;
      end else if (lk_load_queued[d]) begin
        lk_r[d] <= '0;
        lk_r[d].opc <= DOP_SNP_LOOKUP;
        lk_r[d].granule <= granule_r[queued_idx[d]];
        lk_r[d].tag <= OP_TAG_W'(queued_idx[d]);
        lk_r[d].snp_op <= op_r[queued_idx[d]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_valid_r <= '0;
    end else begin
      lk_valid_r <= (lk_valid_r & ~i_dir_lookup_ready) | lk_load_new | lk_load_queued;
    end
  end

  assign o_dir_lookup_valid = lk_valid_r;
  assign o_dir_lookup = lk_r;

  // DIRECTORY RESULTS
  // Every op of a tracker goes to the slice of its granule, so its result is found there. The
  // returned tag is decoded one-hot, and nothing is indexed by it.
  logic     [T-1:0] res_hit;
  dir_res_t         res_of    [T];
  snp_id_t          res_tag   [D];
  logic     [T-1:0] res_named [D];
  logic     [T-1:0] in_lookup;
  logic     [T-1:0] awaited;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      in_lookup[t] = (state_r[t] == SNP_LOOKUP);
      awaited[t]   = in_lookup[t] || (state_r[t] == SNP_UPDATE);
    end
    for (int unsigned d = 0; d < D; d++) begin
      res_tag[d]   = i_dir_res[d].tag[SNP_ID_W-1:0];
      res_named[d] = '0;
      if (i_dir_res_valid[d] && (i_dir_res[d].tag[OP_TAG_W-1:SNP_ID_W] == '0)) begin
        res_named[d] = T'(1) << res_tag[d];
      end
    end
    for (int unsigned t = 0; t < T; t++) begin
      res_of[t]  = i_dir_res[dslice_r[t]];
      res_hit[t] = res_named[dslice_r[t]][t] && awaited[t];
    end
  end

  // Directory answers that may go straight to the home in the cycle after P3
  logic       [D-1:0] dir_answer;
  fab_txn_t           answer_txn    [D];
  dslice_id_t         direct_dslice;
  logic               direct_any;
  logic       [T-1:0] direct_vec;
  fab_txn_t           direct_txn;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      dir_answer[d] = (i_dir_res[d].opc == DOP_SNP_LOOKUP) &&
          (i_dir_res[d].res == DRES_ANSWER_DIR) && (|(res_named[d] & in_lookup & ~timed_out_r));
      answer_txn[d] = '0;
      for (int unsigned t = 0; t < T; t++) begin
        if (res_named[d][t]) begin
          answer_txn[d] = answer_txn[d] | txn_r[t];
        end
      end
    end
  end

  rpf_pick_first #(
      .N(D)
  ) u_pick_direct (
      .i_vec  (dir_answer),
      .o_idx  (direct_dslice),
      .o_valid(direct_any)
  );

  assign direct_vec = res_named[direct_dslice];
  assign direct_txn = answer_txn[direct_dslice];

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

  assign rsp_dir_vec = rsp_pend_r & rsp_dir_r;
  assign rsp_fwd_vec = rsp_pend_r & ~rsp_dir_r;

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

  assign starve_limit = (i_cfg.starve_limit == '0) ? 8'd1 : i_cfg.starve_limit;
  assign fwd_urgent = (fwd_wait_r >= starve_limit);
  assign txrsp_free = !txrsp_valid_r || i_txrsp_ready;
  assign dir_idle = !rsp_dir_any && !direct_any;
  assign sel_fwd = txrsp_free && rsp_fwd_any && (dir_idle || (fwd_urgent && fwd_escape_r));
  assign sel_pend_dir = txrsp_free && !sel_fwd && rsp_dir_any;
  assign sel_direct = txrsp_free && !sel_fwd && !rsp_dir_any && direct_any;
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
    rsp_fwd_flit.txn = txn_r[rsp_fwd_idx];
    rsp_fwd_flit.state = kept_r[rsp_fwd_idx];
    rsp_fwd_flit.from_dir = rsp_dir_r[rsp_fwd_idx];
    rsp_dir_flit.txn = txn_r[rsp_dir_idx];
    rsp_dir_flit.state = kept_r[rsp_dir_idx];
    rsp_dir_flit.from_dir = rsp_dir_r[rsp_dir_idx];
  end

  always_ff @(posedge i_clk) begin
    if (sel_direct) begin
      txrsp_r.txn <= direct_txn;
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
  logic       txdat_valid_r;
  snp_txdat_t txdat_r;
  logic       txdat_fwd_r;  // a message went to the slice for this answer
  granule_t   txdat_granule_r;
  logic       txdat_load;
  snp_id_t    txdat_idx;
  logic       txdat_any;

  rpf_rr_arb #(
      .N(T)
  ) u_arb_txdat (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (dat_pend_r),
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
      txdat_r.txn <= txn_r[txdat_idx];
      txdat_r.state <= dat_poison_r[txdat_idx] ? GS_I : kept_r[txdat_idx];
      txdat_r.line <= line_r[txdat_idx];
      txdat_r.poison_all <= dat_poison_r[txdat_idx];
      txdat_r.free_line <= !dat_poison_r[txdat_idx];
      txdat_fwd_r <= sent_r[txdat_idx];
      txdat_granule_r <= granule_r[txdat_idx];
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

  // SNOOP LINES
  logic    [T-1:0] line_vec;
  snp_id_t         line_idx;
  logic            line_any;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      line_vec[t] = (state_r[t] == SNP_LINE);
    end
  end

  rpf_pick_first #(
      .N(T)
  ) u_pick_line (
      .i_vec  (line_vec),
      .o_idx  (line_idx),
      .o_valid(line_any)
  );

  assign o_lb_alloc = line_any && i_lb_alloc_ready;

  logic     lb_free_valid_r;
  line_id_t lb_free_line_r;
  snp_id_t  free_idx;
  logic     free_line_any;

  rpf_pick_first #(
      .N(T)
  ) u_pick_free_line (
      .i_vec  (free_pend_r),
      .o_idx  (free_idx),
      .o_valid(free_line_any)
  );

  always_ff @(posedge i_clk) begin
    if (free_line_any) begin
      lb_free_line_r <= line_r[free_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_free_valid_r <= 1'b0;
    end else begin
      lb_free_valid_r <= free_line_any;
    end
  end

  assign o_lb_free_valid = lb_free_valid_r;
  assign o_lb_free_line  = lb_free_line_r;

  // SLICE MESSAGES
  logic               msg_valid_r;
  slice_snp_t         msg_r;
  logic       [T-1:0] send_vec;
  snp_id_t            send_idx;
  logic               send_any;
  logic               msg_load;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      send_vec[t] = (state_r[t] == SNP_SEND);
    end
  end

  rpf_rr_arb #(
      .N(T)
  ) u_arb_send (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (send_vec),
      .i_advance    (msg_load),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index is enough.
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_idx  (send_idx),
      .o_grant_valid(send_any)
  );

  assign msg_load = send_any && (!msg_valid_r || i_msg_ready);

  always_ff @(posedge i_clk) begin
    if (msg_load) begin
      msg_r.port <= l2_slice_of_granule(granule_r[send_idx]);
      msg_r.msg.op <= fwd_op_r[send_idx];
      msg_r.msg.id <= msg_id_of_snoop(send_idx);
      msg_r.msg.granule <= granule_r[send_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r <= 1'b0;
    end else begin
      msg_valid_r <= (msg_valid_r && !i_msg_ready) || msg_load;
    end
  end

  assign o_msg_valid = msg_valid_r;
  assign o_msg = msg_r;

  assign o_line_lookup_line = line_r[i_line_lookup_id];

  // SLICE ANSWERS
  snp_id_t ans_idx;
  logic    ans_id_ok;
  logic    ans_ok;
  logic    ans_bad_state;
  logic    ans_dirty_no_line;
  gstate_e ans_kept;

  assign ans_idx = i_msg_rsp.id[SNP_ID_W-1:0];
  assign ans_id_ok = !msg_is_recall(
      i_msg_rsp.id
  ) && (i_msg_rsp.id[SNP_MSG_ID_W-1:SNP_ID_W] == '0) && (state_r[ans_idx] == SNP_SLICE);
  assign ans_ok = i_msg_rsp_valid && ans_id_ok;

  // Only SnpShared lets the slice keep S. Anything else it claims to keep counts as I.
  assign ans_bad_state = (i_msg_rsp.state != GS_I) &&
      ((i_msg_rsp.state != GS_S) || (fwd_op_r[ans_idx] != SSNP_SHARED));
  assign ans_kept = ((i_msg_rsp.state == GS_S) && (fwd_op_r[ans_idx] == SSNP_SHARED)) ? GS_S : GS_I;
  assign ans_dirty_no_line = i_msg_rsp.dirty && !has_line_r[ans_idx];

  // OUTCOME ISSUE
  logic    [D-1:0] up_valid_r;
  dir_op_t [D-1:0] up_r;
  logic    [T-1:0] outcome_vec [D];
  snp_id_t         outcome_idx [D];
  logic    [D-1:0] outcome_any;
  logic    [D-1:0] up_load;

  for (genvar d = 0; d < D; d++) begin : g_update
    always_comb begin
      for (int unsigned t = 0; t < T; t++) begin
        outcome_vec[d][t] = (state_r[t] == SNP_OUTCOME) && (dslice_r[t] == DSLICE_W'(d));
      end
    end

    rpf_pick_first #(
        .N(T)
    ) u_pick_outcome (
        .i_vec  (outcome_vec[d]),
        .o_idx  (outcome_idx[d]),
        .o_valid(outcome_any[d])
    );

    assign up_load[d] = outcome_any[d] && (!up_valid_r[d] || i_dir_update_ready[d]);
  end

  // A timed-out snoop records I, whatever the slice kept.
  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      if (up_load[d]) begin
        up_r[d] <= '0;
        up_r[d].opc <= DOP_SNP_OUTCOME;
        up_r[d].granule <= granule_r[outcome_idx[d]];
        up_r[d].tag <= OP_TAG_W'(outcome_idx[d]);
        up_r[d].snp_op <= op_r[outcome_idx[d]];
        up_r[d].state <= timed_out_r[outcome_idx[d]] ? GS_I : kept_r[outcome_idx[d]];
        up_r[d].dirty <= dirty_r[outcome_idx[d]];
        up_r[d].line <= line_r[outcome_idx[d]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_valid_r <= '0;
    end else begin
      up_valid_r <= (up_valid_r & ~i_dir_update_ready) | up_load;
    end
  end

  assign o_dir_update_valid = up_valid_r;
  assign o_dir_update = up_r;

  // TIMEOUT
  logic [TICK_W-1:0] tick_r;
  logic              tick;
  logic [     T-1:0] answer_now;
  logic [     T-1:0] fire;

  assign tick = (tick_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end

  // The timer counts ticks from acceptance. The Nth tick fires it, 16N-15 to 16N cycles
  // after acceptance, unless an answer is queued in that cycle.
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      answer_now[t] = res_hit[t] && ((state_r[t] == SNP_UPDATE) ||
          (res_of[t].res == DRES_ANSWER_DIR) || (res_of[t].res == DRES_TAKE_DATA));
      fire[t] = tick && (i_cfg.snp_timeout != '0) && (state_r[t] != SNP_FREE) &&
          !answered_r[t] && !answer_now[t] && ((timer_r[t] + 1'b1) == i_cfg.snp_timeout);
    end
  end

  // TRACKER NEXT STATE
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      state_nxt[t] = state_r[t];
      fwd_op_nxt[t] = fwd_op_r[t];
      line_nxt[t] = line_r[t];
      kept_nxt[t] = kept_r[t];
      retry_nxt[t] = retry_r[t];
      timer_nxt[t] = timer_r[t];
      has_line_nxt[t] = has_line_r[t];
      dirty_nxt[t] = dirty_r[t];
      sent_nxt[t] = sent_r[t];
      answered_nxt[t] = answered_r[t];
      timed_out_nxt[t] = timed_out_r[t];
      rsp_pend_nxt[t] = rsp_pend_r[t];
      rsp_dir_nxt[t] = rsp_dir_r[t];
      dat_pend_nxt[t] = dat_pend_r[t];
      dat_poison_nxt[t] = dat_poison_r[t];
      free_pend_nxt[t] = free_pend_r[t];

      // Acceptance
      if (accept && (alloc_idx == SNP_ID_W'(t))) begin
        timer_nxt[t] = '0;
        has_line_nxt[t] = 1'b0;
        dirty_nxt[t] = 1'b0;
        sent_nxt[t] = 1'b0;
        answered_nxt[t] = 1'b0;
        timed_out_nxt[t] = 1'b0;
        rsp_pend_nxt[t] = 1'b0;
        dat_pend_nxt[t] = 1'b0;
        free_pend_nxt[t] = 1'b0;
      end

      // Lookup retries
      if ((state_r[t] == SNP_QUEUED) && lk_load_queued[dslice_r[t]] &&
          (queued_idx[dslice_r[t]] == SNP_ID_W'(t))) begin
        state_nxt[t] = SNP_LOOKUP;
      end
      if (state_r[t] == SNP_RETRY) begin
        if (retry_r[t] == '0) begin
          state_nxt[t] = SNP_QUEUED;
        end else begin
          retry_nxt[t] = retry_r[t] - 1'b1;
        end
      end

      // Lookup result
      if (res_hit[t] && (state_r[t] == SNP_LOOKUP)) begin
        case (res_of[t].res)
          DRES_ANSWER_DIR: begin
            state_nxt[t] = SNP_DRAIN;
            answered_nxt[t] = 1'b1;
            if (!timed_out_r[t] && !(sel_direct && direct_vec[t])) begin
              rsp_pend_nxt[t] = 1'b1;
              rsp_dir_nxt[t] = 1'b1;
              kept_nxt[t] = GS_I;
            end
          end
          DRES_TAKE_DATA: begin
            state_nxt[t] = SNP_DRAIN;
            line_nxt[t]  = res_of[t].line;
            if (timed_out_r[t]) begin
              free_pend_nxt[t] = 1'b1;
            end else begin
              dat_pend_nxt[t] = 1'b1;
              dat_poison_nxt[t] = 1'b0;
              kept_nxt[t] = GS_I;
            end
            answered_nxt[t] = 1'b1;
          end
          DRES_FORWARD: begin
            fwd_op_nxt[t] = res_of[t].fwd_op;
            has_line_nxt[t] = res_of[t].ue || res_of[t].state[1];
            state_nxt[t] = (res_of[t].ue || res_of[t].state[1]) ? SNP_LINE : SNP_SEND;
          end
          default: begin
            if (timed_out_r[t]) begin
              state_nxt[t] = SNP_DRAIN;
            end else begin
              state_nxt[t] = SNP_RETRY;
              retry_nxt[t] = RETRY_W'(RETRY_DELAY - 1);
            end
          end
        endcase
      end

      // Forward
      if (o_lb_alloc && (line_idx == SNP_ID_W'(t))) begin
        state_nxt[t] = SNP_SEND;
        line_nxt[t]  = i_lb_alloc_line;
      end
      if (msg_load && (send_idx == SNP_ID_W'(t))) begin
        state_nxt[t] = SNP_SLICE;
        sent_nxt[t]  = 1'b1;
      end
      if (ans_ok && (ans_idx == SNP_ID_W'(t))) begin
        state_nxt[t] = SNP_OUTCOME;
        kept_nxt[t]  = ans_kept;
        dirty_nxt[t] = i_msg_rsp.dirty && has_line_r[t];
      end
      if ((state_r[t] == SNP_OUTCOME) && up_load[dslice_r[t]] &&
          (outcome_idx[dslice_r[t]] == SNP_ID_W'(t))) begin
        state_nxt[t] = SNP_UPDATE;
      end

      // Outcome applied
      if (res_hit[t] && (state_r[t] == SNP_UPDATE)) begin
        state_nxt[t] = SNP_DRAIN;
        answered_nxt[t] = 1'b1;
        if (timed_out_r[t]) begin
          free_pend_nxt[t] = has_line_r[t];
        end else if (dirty_r[t]) begin
          dat_pend_nxt[t]   = 1'b1;
          dat_poison_nxt[t] = 1'b0;
        end else begin
          rsp_pend_nxt[t]  = 1'b1;
          rsp_dir_nxt[t]   = 1'b0;
          free_pend_nxt[t] = has_line_r[t];
        end
      end

      // Answers and lines leaving
      if (rsp_load_pend && (rsp_load_idx == SNP_ID_W'(t))) begin
        rsp_pend_nxt[t] = 1'b0;
      end
      if (txdat_load && (txdat_idx == SNP_ID_W'(t))) begin
        dat_pend_nxt[t] = 1'b0;
      end
      if (free_line_any && (free_idx == SNP_ID_W'(t))) begin
        free_pend_nxt[t] = 1'b0;
      end

      // Timeout
      if (tick && (state_r[t] != SNP_FREE) && !answered_r[t] && (timer_r[t] != '1)) begin
        timer_nxt[t] = timer_r[t] + 1'b1;
      end
      if (fire[t]) begin
        timed_out_nxt[t]  = 1'b1;
        answered_nxt[t]   = 1'b1;
        dat_pend_nxt[t]   = 1'b1;
        dat_poison_nxt[t] = 1'b1;
      end

      if ((state_nxt[t] == SNP_DRAIN) && !rsp_pend_nxt[t] && !dat_pend_nxt[t] &&
          !free_pend_nxt[t]) begin
        state_nxt[t] = SNP_FREE;
      end

      // Only a free tracker is accepted and no other event reaches it, so its new state is set
      // last, off the chain above.
      if (accept && (alloc_idx == SNP_ID_W'(t))) begin
        state_nxt[t] = lk_free[req_dslice] ? SNP_LOOKUP : SNP_QUEUED;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < T; t++) begin
      if (accept && (alloc_idx == SNP_ID_W'(t))) begin
        op_r[t] <= i_req.op;
        txn_r[t] <= i_req.txn;
        granule_r[t] <= i_req.granule;
        dslice_r[t] <= req_dslice;
      end
      fwd_op_r[t] <= fwd_op_nxt[t];
      line_r[t]   <= line_nxt[t];
      kept_r[t]   <= kept_nxt[t];
    end
    has_line_r <= has_line_nxt;
    dirty_r <= dirty_nxt;
    rsp_dir_r <= rsp_dir_nxt;
    dat_poison_r <= dat_poison_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < T; t++) begin
        state_r[t] <= SNP_FREE;
        retry_r[t] <= '0;
        timer_r[t] <= '0;
      end
      sent_r <= '0;
      answered_r <= '0;
      timed_out_r <= '0;
      rsp_pend_r <= '0;
      dat_pend_r <= '0;
      free_pend_r <= '0;
      open_r <= 1'b1;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        state_r[t] <= state_nxt[t];
        retry_r[t] <= retry_nxt[t];
        timer_r[t] <= timer_nxt[t];
      end
      sent_r <= sent_nxt;
      answered_r <= answered_nxt;
      timed_out_r <= timed_out_nxt;
      rsp_pend_r <= rsp_pend_nxt;
      dat_pend_r <= dat_pend_nxt;
      free_pend_r <= free_pend_nxt;
      open_r <= open_nxt;
    end
  end

  // RECALL ENGINE LOOKUP
  logic [T-1:0] cam_vec;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      cam_vec[t] = ((state_r[t] == SNP_LINE) || (state_r[t] == SNP_SEND) ||
                    (state_r[t] == SNP_SLICE)) && (granule_r[t] == i_cam_granule);
    end
  end

  assign o_cam_hit = |cam_vec;

  // ERRORS
  // A timeout is logged when its poisoned answer leaves. A slice error in the same cycle waits
  // one entry deep, and a further one is dropped.
  logic       txrsp_done;
  logic       txdat_done;
  logic       timeout_done;
  logic       ans_err;
  err_event_t ans_err_event;
  err_event_t err_r;
  err_event_t err_hold_r;

  assign txrsp_done = txrsp_valid_r && i_txrsp_ready;
  assign txdat_done = txdat_valid_r && i_txdat_ready;
  assign timeout_done = txdat_done && txdat_r.poison_all;
  assign ans_err = i_msg_rsp_valid && (!ans_id_ok || ans_bad_state || ans_dirty_no_line);

  always_comb begin
    ans_err_event = '0;
    ans_err_event.valid = ans_err;
    ans_err_event.err = ERR_PROTOCOL;
    ans_err_event.unit = UNIT_SNOOP;
    if (!ans_id_ok) begin
      ans_err_event.syndrome = PROTO_UNKNOWN_ID;
    end else begin
      ans_err_event.addr = {granule_r[ans_idx], GRANULE_OFFSET'(0)};
      ans_err_event.syndrome = ans_bad_state ? PROTO_BAD_STATE : PROTO_DIRTY_NO_LINE;
    end
  end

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
        err_r.syndrome <= txdat_r.txn;
      end else if (err_hold_r.valid) begin
        err_r <= err_hold_r;
      end else begin
        err_r <= ans_err_event;
      end
      if (err_hold_r.valid && !timeout_done) begin
        err_hold_r <= ans_err_event;
      end else if (!err_hold_r.valid && timeout_done) begin
        err_hold_r <= ans_err_event;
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

  // FENCE STAMPS
  // The tracker hands over a writeback's stamp one cycle after the directory result that took
  // its data. The stamp moves into the TXDAT register with the answer, taken straight from the
  // hand-over when both meet, and goes to the fabric port beside the flit, which reports the
  // write performed once the flit is on the link. A snoop that already timed out sends no data
  // for it, so its stamp is reported at once.
  snp_id_t      [D-1:0] take_id_r;
  logic         [D-1:0] take_res_r;
  logic         [T-1:0] take_now;
  fence_stamp_t         take_stamp_now      [T];
  logic         [T-1:0] stamp_valid_r;
  logic         [T-1:0] stamp_valid_nxt;
  fence_stamp_t         stamp_r             [T];
  logic                 txdat_stamp_valid_r;
  fence_stamp_t         txdat_stamp_r;
  logic                 orphan;
  fence_stamp_t         orphan_stamp;
  logic                 fence_perf_valid_r;
  fence_stamp_t         fence_perf_r;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      take_now[t] = 1'b0;
      take_stamp_now[t] = i_fence_take_stamp[0];
      for (int unsigned d = 0; d < D; d++) begin
        if (i_fence_take_valid[d] && take_id_r[d] == SNP_ID_W'(t)) begin
          take_now[t] = 1'b1;
          take_stamp_now[t] = i_fence_take_stamp[d];
        end
      end
    end
  end

  always_comb begin
    stamp_valid_nxt = stamp_valid_r | (take_now & ~timed_out_r);
    if (txdat_load) begin
      stamp_valid_nxt[txdat_idx] = 1'b0;
    end
    orphan = |(take_now & timed_out_r);
    orphan_stamp = i_fence_take_stamp[0];
    for (int unsigned t = 0; t < T; t++) begin
      if (take_now[t] && timed_out_r[t]) begin
        orphan_stamp = take_stamp_now[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      take_id_r[d] <= i_dir_res[d].tag[SNP_ID_W-1:0];
    end
    for (int unsigned t = 0; t < T; t++) begin
      if (take_now[t]) begin
        stamp_r[t] <= take_stamp_now[t];
      end
    end
    if (txdat_load) begin
      txdat_stamp_r <= take_now[txdat_idx] ? take_stamp_now[txdat_idx] : stamp_r[txdat_idx];
    end
    if (orphan) begin
      fence_perf_r <= orphan_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_res_r <= '0;
      stamp_valid_r <= '0;
      txdat_stamp_valid_r <= 1'b0;
      fence_perf_valid_r <= 1'b0;
    end else begin
      take_res_r <= i_dir_res_valid;
      stamp_valid_r <= stamp_valid_nxt;
      if (txdat_load) begin
        txdat_stamp_valid_r <= stamp_valid_r[txdat_idx] || take_now[txdat_idx];
      end
      fence_perf_valid_r <= orphan;
    end
  end

  assign o_fence_perf_valid = fence_perf_valid_r;
  assign o_fence_perf = fence_perf_r;
  assign o_txdat_stamp_valid = txdat_valid_r && txdat_stamp_valid_r;
  assign o_txdat_stamp = txdat_stamp_r;

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_take_assert
    a_fence_take_follows_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_take_valid[d] |-> take_res_r[d] && !stamp_valid_r[take_id_r[d]] &&
          state_r[take_id_r[d]] != SNP_FREE);
  end

  a_fence_stamp_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stamp_valid_r & free_vec) == '0);

  a_fence_orphan_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take_now & timed_out_r));

  // The stamp holds with its flit
  a_fence_stamp_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txdat_valid && !i_txdat_ready |=> $stable(
      {o_txdat_stamp_valid, o_txdat_stamp}
  ));

  a_txrsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txrsp_valid && !i_txrsp_ready |=> o_txrsp_valid && $stable(
      o_txrsp
  ));

  // A forwarded answer goes ahead of a directory answer only once it starves.
  a_dir_answer_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_fwd && !dir_idle |-> fwd_urgent && fwd_escape_r);

  a_txdat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txdat_valid && !i_txdat_ready |=> o_txdat_valid && $stable(
      o_txdat
  ));

  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));

  for (genvar d = 0; d < D; d++) begin : g_assert
    a_lookup_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_lookup_valid[d] && !i_dir_lookup_ready[d]
      |=> o_dir_lookup_valid[d] && $stable(
        o_dir_lookup[d]
    ));

    a_update_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_update_valid[d] && !i_dir_update_ready[d]
      |=> o_dir_update_valid[d] && $stable(
        o_dir_update[d]
    ));

    a_lookup_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_lookup_valid[d] |-> dslice_of_granule(
        o_dir_lookup[d].granule
    ) == DSLICE_W'(d));

    // Every result on our valid belongs to a tracker with an op in that slice.
    a_result_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dir_res_valid[d] |-> (i_dir_res[d].tag[OP_TAG_W-1:SNP_ID_W] == '0) &&
      res_hit[res_tag[d]] && (dslice_r[res_tag[d]] == DSLICE_W'(d)));

    a_result_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dir_res_valid[d] && (state_r[res_tag[d]] == SNP_UPDATE)
      |-> i_dir_res[d].opc == DOP_SNP_OUTCOME);
  end

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> i_lb_alloc_ready);

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> state_r[alloc_idx] == SNP_FREE);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  // The home sends one snoop per granule at a time, so at most one tracker is at a slice for it.
  a_cam_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_vec));

endmodule
