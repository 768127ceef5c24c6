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
    input  logic                                i_txdat_sent,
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
    // directory slice lookups of writeback and Evict checks
    input  granule_t       [NUM_DIR_SLICES-1:0] i_dir_cam_granule,
    output logic           [NUM_DIR_SLICES-1:0] o_dir_cam_fwd,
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
  logic [T-1:0] held_r;  // waits for a response to be accepted by its slice, timer paused
  logic [T-1:0] held_nxt;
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
  logic [T-1:0] waited_r;  // a lookup came back to retry
  logic [T-1:0] waited_nxt;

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
        lk_r[d].retry <= waited_r[queued_idx[d]];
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

  // ANSWERS
  logic               sel_direct;
  logic               rsp_load_pend;
  snp_id_t            rsp_load_idx;
  logic               txdat_load;
  snp_id_t            txdat_idx;
  logic               ans_err;
  err_event_t         ans_err_event;
  logic       [D-1:0] dir_cam_flight;

  rpf_snp_answer u_answer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_starve_limit    (i_cfg.starve_limit),
      .i_txn             (txn_r),
      .i_kept            (kept_r),
      .i_line            (line_r),
      .i_granule         (granule_r),
      .i_rsp_pend        (rsp_pend_r),
      .i_rsp_dir         (rsp_dir_r),
      .i_dat_pend        (dat_pend_r),
      .i_dat_poison      (dat_poison_r),
      .i_sent            (sent_r),
      .i_direct_any      (direct_any),
      .i_direct_txn      (direct_txn),
      .o_sel_direct      (sel_direct),
      .o_rsp_load_pend   (rsp_load_pend),
      .o_rsp_load_idx    (rsp_load_idx),
      .o_txdat_load      (txdat_load),
      .o_txdat_idx       (txdat_idx),
      .o_txrsp_valid     (o_txrsp_valid),
      .i_txrsp_ready     (i_txrsp_ready),
      .o_txrsp           (o_txrsp),
      .o_txdat_valid     (o_txdat_valid),
      .i_txdat_ready     (i_txdat_ready),
      .o_txdat           (o_txdat),
      .i_txdat_sent      (i_txdat_sent),
      .i_cam_granule     (i_dir_cam_granule),
      .o_cam_flight      (dir_cam_flight),
      .i_ans_err         (ans_err_event),
      .o_err             (o_err),
      .o_evt_dir_answered(o_evt_dir_answered),
      .o_evt_forwarded   (o_evt_forwarded)
  );

  // SNOOP LINES AND SLICE MESSAGES
  logic    [T-1:0] line_vec;
  logic    [T-1:0] send_vec;
  snp_id_t         line_idx;
  snp_id_t         free_idx;
  logic            free_line_any;
  snp_id_t         send_idx;
  logic            msg_load;
  line_id_t        send_lookup_line;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      line_vec[t] = (state_r[t] == SNP_LINE);
      send_vec[t] = (state_r[t] == SNP_SEND);
    end
  end

  rpf_snp_send u_send (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_line_wait       (line_vec),
      .i_send_wait       (send_vec),
      .i_free_pend       (free_pend_r),
      .i_line            (line_r),
      .i_granule         (granule_r),
      .i_fwd_op          (fwd_op_r),
      .o_line_idx        (line_idx),
      .o_free_idx        (free_idx),
      .o_free_line_any   (free_line_any),
      .o_send_idx        (send_idx),
      .o_msg_load        (msg_load),
      .i_lb_alloc_ready  (i_lb_alloc_ready),
      .o_lb_alloc        (o_lb_alloc),
      .o_lb_free_valid   (o_lb_free_valid),
      .o_lb_free_line    (o_lb_free_line),
      .o_msg_valid       (o_msg_valid),
      .i_msg_ready       (i_msg_ready),
      .o_msg             (o_msg),
      .i_line_lookup_id  (i_line_lookup_id),
      .o_line_lookup_line(send_lookup_line)
  );

  // The dirty beats of an answer to a message without a line are dropped at the port.
  assign o_line_lookup_line = has_line_r[i_line_lookup_id] ? send_lookup_line : NO_LINE;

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
      answer_now[t] = res_hit[t] && (((state_r[t] == SNP_UPDATE) && (res_of[t].res != DRES_REPLAY))
          || (res_of[t].res == DRES_ANSWER_DIR) || (res_of[t].res == DRES_TAKE_DATA));
      fire[t] = tick && (i_cfg.snp_timeout != '0) && (state_r[t] != SNP_FREE) &&
          !answered_r[t] && !held_r[t] && !answer_now[t] &&
          ((timer_r[t] + 1'b1) == i_cfg.snp_timeout);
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
      held_nxt[t] = held_r[t];
      timed_out_nxt[t] = timed_out_r[t];
      rsp_pend_nxt[t] = rsp_pend_r[t];
      rsp_dir_nxt[t] = rsp_dir_r[t];
      dat_pend_nxt[t] = dat_pend_r[t];
      dat_poison_nxt[t] = dat_poison_r[t];
      free_pend_nxt[t] = free_pend_r[t];
      waited_nxt[t] = waited_r[t];

      // Acceptance
      if (accept && (alloc_idx == SNP_ID_W'(t))) begin
        timer_nxt[t] = '0;
        has_line_nxt[t] = 1'b0;
        dirty_nxt[t] = 1'b0;
        sent_nxt[t] = 1'b0;
        answered_nxt[t] = 1'b0;
        held_nxt[t] = 1'b0;
        timed_out_nxt[t] = 1'b0;
        rsp_pend_nxt[t] = 1'b0;
        dat_pend_nxt[t] = 1'b0;
        free_pend_nxt[t] = 1'b0;
        waited_nxt[t] = 1'b0;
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
        held_nxt[t] = (res_of[t].res == DRES_HOLD_RSP) && !timed_out_r[t];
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
              waited_nxt[t] = 1'b1;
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

      // Outcome applied, or replayed
      // A recall entry allocated just ahead of the outcome cannot yet be named at P3, so the
      // directory replays the outcome. Dropping it would leave the entry holding the granule.
      if (res_hit[t] && (state_r[t] == SNP_UPDATE) && (res_of[t].res == DRES_REPLAY)) begin
        state_nxt[t] = SNP_OUTCOME;
      end else if (res_hit[t] && (state_r[t] == SNP_UPDATE)) begin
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
      if (tick && (state_r[t] != SNP_FREE) && !answered_r[t] && !held_r[t] &&
          (timer_r[t] != '1)) begin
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
      held_r <= '0;
      timed_out_r <= '0;
      rsp_pend_r <= '0;
      dat_pend_r <= '0;
      free_pend_r <= '0;
      waited_r <= '0;
      open_r <= 1'b1;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        state_r[t] <= state_nxt[t];
        retry_r[t] <= retry_nxt[t];
        timer_r[t] <= timer_nxt[t];
      end
      sent_r <= sent_nxt;
      answered_r <= answered_nxt;
      held_r <= held_nxt;
      timed_out_r <= timed_out_nxt;
      rsp_pend_r <= rsp_pend_nxt;
      dat_pend_r <= dat_pend_nxt;
      free_pend_r <= free_pend_nxt;
      waited_r <= waited_nxt;
      open_r <= open_nxt;
    end
  end

  // OPEN SNOOPS
  // From the lookup until the outcome is applied
  logic [T-1:0] fwd_open;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      fwd_open[t] = state_r[t] inside {SNP_LOOKUP, SNP_LINE, SNP_SEND, SNP_SLICE, SNP_OUTCOME,
                                       SNP_UPDATE};
    end
  end

  // RECALL ENGINE LOOKUP
  // The hit lasts until the outcome is applied, not just until the slice answers. The outcome of
  // an invalidating snoop marks the granule I in its recall entry, so a recall message committed
  // before then would reach a slice that already holds I.
  logic [T-1:0] cam_vec;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      cam_vec[t] = fwd_open[t] && (granule_r[t] == i_cam_granule);
    end
  end

  assign o_cam_hit = |cam_vec;

  // DIRECTORY SLICE LOOKUP
  // A writeback or Evict check waits while a snoop of its granule may still be forwarded or is
  // at the slice, because its completion would reach the slice ahead of the message and the
  // slice would then answer without the data. A lookup still in the pipeline counts too.
  // The check also waits until a data answer for the granule is on the link, because a writeback
  // whose data that answer carries is performed at its check, and its fence must not pass the data.
  logic [T-1:0] dir_cam_vec[D];

  for (genvar d = 0; d < D; d++) begin : g_dir_cam
    always_comb begin
      for (int unsigned t = 0; t < T; t++) begin
        dir_cam_vec[d][t] = (fwd_open[t] || dat_pend_r[t]) &&
            (granule_r[t] == i_dir_cam_granule[d]);
      end
    end

    assign o_dir_cam_fwd[d] = (|dir_cam_vec[d]) || dir_cam_flight[d];
  end

  // SLICE ERRORS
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

  // FENCE STAMPS
  snp_id_t [D-1:0] fence_res_tag;

  for (genvar d = 0; d < D; d++) begin : g_res_tag
    assign fence_res_tag[d] = res_tag[d];
  end

  rpf_snp_fence u_fence (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dir_res_valid    (i_dir_res_valid),
      .i_dir_res_tag      (fence_res_tag),
      .i_fence_take_valid (i_fence_take_valid),
      .i_fence_take_stamp (i_fence_take_stamp),
      .i_free             (free_vec),
      .i_timed_out        (timed_out_r),
      .i_txdat_load       (txdat_load),
      .i_txdat_idx        (txdat_idx),
      .i_txdat_valid      (o_txdat_valid),
      .o_fence_perf_valid (o_fence_perf_valid),
      .o_fence_perf       (o_fence_perf),
      .o_txdat_stamp_valid(o_txdat_stamp_valid),
      .o_txdat_stamp      (o_txdat_stamp)
  );

  // ASSERTIONS
  // The stamp holds with its flit
  a_fence_stamp_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txdat_valid && !i_txdat_ready |=> $stable(
      {o_txdat_stamp_valid, o_txdat_stamp}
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

    // The arbiter ranks only retries below waiting updates, so a first lookup never says retry.
    a_first_lookup_ranked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lk_load_new[d] |=> !o_dir_lookup[d].retry);

    a_result_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dir_res_valid[d] && (state_r[res_tag[d]] == SNP_UPDATE)
      |-> i_dir_res[d].opc == DOP_SNP_OUTCOME);
  end

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> state_r[alloc_idx] == SNP_FREE);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  // A snoop held for a response only waits for its next lookup, and never times out meanwhile.
  for (genvar t = 0; t < T; t++) begin : g_held_assert
    a_held_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[t] |-> (state_r[t] inside {SNP_RETRY, SNP_QUEUED, SNP_LOOKUP}) && !timed_out_r[t]
                    && !fire[t]);
  end

  // A snoop that went to its slice shows in the recall lookup until its outcome is applied.
  for (genvar t = 0; t < T; t++) begin : g_cam_assert
    a_cam_to_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_r[t] && !(state_r[t] inside {SNP_FREE, SNP_DRAIN}) && (granule_r[t] == i_cam_granule)
      |-> o_cam_hit);
  end

  // The home sends one snoop per granule at a time, so at most one tracker is at a slice for it.
  a_cam_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_vec));

endmodule
