// Recall message timers per slice port, and the poisoned data of timed-out granules
module rpf_rcl_timers
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic        [TIMEOUT_FIELD_W-1:0] i_threshold,
    // message at the issue stage's decision
    input  logic                              i_send_valid,
    input  rcl_id_t                           i_send_entry,
    input  gidx_t                             i_send_gidx,
    input  granule_t                          i_send_granule,
    input  logic                              i_send_lined,
    input  line_id_t                          i_send_line,
    output logic                              o_send_hold,
    // slice pins
    input  logic        [     NUM_SLICES-1:0] i_pin_msg_valid,
    input  ssnp_t       [     NUM_SLICES-1:0] i_pin_msg,
    input  logic        [     NUM_SLICES-1:0] i_pin_rsp_valid,
    input  ssnp_rsp_t   [     NUM_SLICES-1:0] i_pin_rsp,
    // answers reported to the engine
    input  logic                              i_answer_valid,
    input  snp_msg_id_t                       i_answer_id,
    output logic                              o_answer_discard,
    // crossbar line lookup
    input  snp_msg_id_t                       i_lookup_id,
    output logic                              o_lookup_bucket,
    output line_id_t                          o_bucket_line,
    // timeouts
    input  logic                              i_fire_allowed,
    output logic                              o_fire_valid,
    output rcl_id_t                           o_fire_entry,
    output gidx_t                             o_fire_gidx,
    output logic                              o_fire_lined,
    output logic                              o_poison_done,
    output rcl_id_t                           o_poison_entry,
    output gidx_t                             o_poison_gidx,
    output line_id_t                          o_poison_line,
    // line buffer
    input  logic                              i_lb_alloc_ready,
    input  line_id_t                          i_lb_alloc_line,
    output logic                              o_lb_want,
    output logic                              o_lb_alloc,
    output logic                              o_lb_wr_valid,
    input  logic                              i_lb_wr_ready,
    output lb_wr_t                            o_lb_wr
);

  localparam int unsigned P = NUM_SLICES;
  localparam int unsigned K = RCL_TIMERS_PER_PORT;
  localparam int unsigned T = P * K;
  localparam int unsigned T_W = $clog2(T);
  localparam int unsigned K_W = $clog2(K);
  localparam int unsigned TICK_W = 4;  // 16 cycles a unit

  // TIMER TABLE
  // Timer k of port p is entry p * K + k. A timer is taken when its message is committed, runs
  // from the first cycle the message is valid at the pins, and is given back when the answer's
  // first flit reaches the pins. A fired timer stays until its late answer has passed the
  // crossbar, so the message ID and the crossbar's line lookup stay accounted for.
  timer_state_e                       state_r                                   [T];
  timer_state_e                       state_nxt                                 [T];
  rcl_id_t                            entry_r                                   [T];
  gidx_t                              gidx_r                                    [T];
  logic         [              T-1:0] lined_r;
  line_id_t                           line_r                                    [T];
  logic         [         TICK_W-1:0] tick_r                                    [T];
  logic         [TIMEOUT_FIELD_W-1:0] count_r                                   [T];
  logic         [              T-1:0] poison_r;  // poisoned data still to write
  logic         [              T-1:0] poison_nxt;

  function automatic snp_msg_id_t timer_id(logic [T_W-1:0] index);
    return msg_id_of_recall(entry_r[index], gidx_r[index]);
  endfunction

  // PINS
  // Both pin channels are registered, so a message starts its timer, and an answer stops it, one
  // cycle after the pins. The crossbar looks up an answer's line two cycles after the pins at
  // the earliest, by when the timer has either stopped or fired.
  logic        [P-1:0] pin_msg_valid_r;
  snp_msg_id_t         pin_msg_id_r    [P];
  logic        [P-1:0] pin_rsp_valid_r;
  snp_msg_id_t         pin_rsp_id_r    [P];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_msg_valid_r <= '0;
      pin_rsp_valid_r <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        pin_msg_valid_r[p] <= i_pin_msg_valid[p] && (i_pin_msg[p].op == SSNP_RECALL);
        pin_rsp_valid_r[p] <= i_pin_rsp_valid[p] && msg_is_recall(i_pin_rsp[p].id);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < P; p++) begin
      pin_msg_id_r[p] <= i_pin_msg[p].id;
      pin_rsp_id_r[p] <= i_pin_rsp[p].id;
    end
  end

  // THRESHOLD
  // The threshold is taken into a register, so the compare below starts from a register and a
  // new value applies one cycle after the register file has it.
  logic [TIMEOUT_FIELD_W-1:0] threshold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= '0;
    end else begin
      threshold_r <= i_threshold;
    end
  end

  // MATCHES
  logic [T-1:0] started;
  logic [T-1:0] answered;
  logic [T-1:0] expired;
  logic [T-1:0] fired;
  logic [T-1:0] report_due;
  logic [T-1:0] discard_vec;
  logic [T-1:0] lookup_vec;
  logic [T-1:0] id_fired_vec;
  logic [T-1:0] id_busy_vec;
  snp_msg_id_t send_id;

  assign send_id = msg_id_of_recall(i_send_entry, i_send_gidx);

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned k = 0; k < K; k++) begin
        started[p*K+k] = (state_r[p*K+k] == TM_QUEUED) && pin_msg_valid_r[p] &&
            (pin_msg_id_r[p] == timer_id(T_W'(p * K + k)));
        answered[p*K+k] = pin_rsp_valid_r[p] && (pin_rsp_id_r[p] == timer_id(T_W'(p * K + k)));
      end
    end
    for (int unsigned t = 0; t < T; t++) begin
      expired[t] = (state_r[t] == TM_RUN) && (threshold_r != '0) && (count_r[t] >= threshold_r);
      fired[t] = (state_r[t] == TM_FIRED_PIN) || (state_r[t] == TM_FIRED_REPORT) ||
          (state_r[t] == TM_FIRED_DONE);
      report_due[t] = (state_r[t] == TM_FIRED_REPORT);
      discard_vec[t] = i_answer_valid && report_due[t] && (i_answer_id == timer_id(T_W'(t)));
      lookup_vec[t] = fired[t] && (i_lookup_id == timer_id(T_W'(t)));
      id_fired_vec[t] = fired[t] && (send_id == timer_id(T_W'(t)));
      id_busy_vec[t] = (state_r[t] != TM_FREE) && (send_id == timer_id(T_W'(t)));
    end
  end

  assign o_answer_discard = |discard_vec;
  assign o_lookup_bucket  = |lookup_vec;

  // ALLOCATION AND HOLD
  // A message waits while its port has no free timer, or while a fired message with its ID is
  // still outstanding, because the slice would then hold two messages with one ID.
  slice_id_t           send_port;
  logic      [  K-1:0] port_free [P];
  logic      [K_W-1:0] free_idx  [P];
  logic      [  P-1:0] free_any;
  logic      [  T-1:0] alloc_vec;

  assign send_port = l2_slice_of_granule(i_send_granule);

  for (genvar p = 0; p < P; p++) begin : g_port
    always_comb begin
      for (int unsigned k = 0; k < K; k++) begin
        port_free[p][k] = (state_r[p*K+k] == TM_FREE);
      end
    end

    rpf_pick_first #(
        .N(K)
    ) u_pick_free (
        .i_vec  (port_free[p]),
        .o_idx  (free_idx[p]),
        .o_valid(free_any[p])
    );
  end

  assign o_send_hold = !free_any[send_port] || (|id_fired_vec);

  always_comb begin
    alloc_vec = '0;
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned k = 0; k < K; k++) begin
        alloc_vec[p*K+k] = i_send_valid && (send_port == slice_id_t'(p)) && free_any[p] &&
            (free_idx[p] == K_W'(k));
      end
    end
  end

  // BUCKET LINE
  // A late dirty answer is written by the crossbar into the line its lookup names. Lookups for a
  // fired message name one line taken for the purpose at the first expiry and kept until reset,
  // which no one reads.
  logic     bucket_valid_r;
  line_id_t bucket_line_r;

  assign o_lb_want = !bucket_valid_r && (|expired);
  assign o_lb_alloc = o_lb_want && i_lb_alloc_ready;
  assign o_bucket_line = bucket_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_valid_r <= 1'b0;
    end else if (o_lb_alloc) begin
      bucket_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_lb_alloc) begin
      bucket_line_r <= i_lb_alloc_line;
    end
  end

  // FIRING
  // One expired timer fires a cycle, in turn. An answer at the pins in the same cycle wins.
  logic [  T-1:0] fire_req;
  logic [  T-1:0] fire_grant;
  logic [T_W-1:0] fire_idx;
  logic           fire_any;

  assign fire_req = expired & ~answered & {T{bucket_valid_r && i_fire_allowed}};

  rpf_rr_arb #(
      .N(T)
  ) u_arb_fire (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (fire_req),
      .i_advance    (fire_any),
      .o_grant      (fire_grant),
      .o_grant_idx  (fire_idx),
      .o_grant_valid(fire_any)
  );

  assign o_fire_valid = fire_any;
  assign o_fire_entry = entry_r[fire_idx];
  assign o_fire_gidx  = gidx_r[fire_idx];
  assign o_fire_lined = lined_r[fire_idx];

  // POISONED DATA
  // The line reserved for a timed-out message gets zero data with every word poisoned, one
  // granule at a time. The granule counts as answered once both beats are written.
  logic [  T-1:0] write_vec;
  logic [T_W-1:0] write_pick;
  logic           write_any;
  logic           writing_r;
  logic           beat_r;
  logic [T_W-1:0] write_idx_r;
  logic           beat_done;
  logic           write_done;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      write_vec[t] = poison_r[t] && !(writing_r && (write_idx_r == T_W'(t)));
    end
  end

  rpf_pick_first #(
      .N(T)
  ) u_pick_write (
      .i_vec  (write_vec),
      .o_idx  (write_pick),
      .o_valid(write_any)
  );

  assign o_lb_wr_valid = writing_r;
  assign o_lb_wr.line = line_r[write_idx_r];
  assign o_lb_wr.beat = beat_r;
  assign o_lb_wr.poison = '1;
  assign o_lb_wr.data = '0;
  assign beat_done = writing_r && i_lb_wr_ready;
  assign write_done = beat_done && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= 1'b0;
      beat_r <= 1'b0;
    end else if (!writing_r) begin
      writing_r <= write_any;
      beat_r <= 1'b0;
    end else if (beat_done) begin
      writing_r <= !beat_r;
      beat_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!writing_r && write_any) begin
      write_idx_r <= write_pick;
    end
  end

  assign o_poison_done  = write_done;
  assign o_poison_entry = entry_r[write_idx_r];
  assign o_poison_gidx  = gidx_r[write_idx_r];
  assign o_poison_line  = line_r[write_idx_r];

  // NEXT STATE
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      state_nxt[t]  = state_r[t];
      poison_nxt[t] = poison_r[t];
      case (state_r[t])
        TM_FREE: if (alloc_vec[t]) state_nxt[t] = TM_QUEUED;
        TM_QUEUED: if (started[t]) state_nxt[t] = TM_RUN;
        TM_RUN: begin
          if (answered[t]) begin
            state_nxt[t] = TM_FREE;
          end else if (fire_grant[t]) begin
            state_nxt[t]  = TM_FIRED_PIN;
            poison_nxt[t] = lined_r[t];
          end
        end
        TM_FIRED_PIN: if (answered[t]) state_nxt[t] = TM_FIRED_REPORT;
        TM_FIRED_REPORT: if (discard_vec[t]) state_nxt[t] = TM_FIRED_DONE;
        default: ;
      endcase
      if (write_done && (write_idx_r == T_W'(t))) begin
        poison_nxt[t] = 1'b0;
      end
      if ((state_nxt[t] == TM_FIRED_DONE) && !poison_nxt[t]) begin
        state_nxt[t] = TM_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < T; t++) begin
        state_r[t] <= TM_FREE;
      end
      poison_r <= '0;
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        state_r[t] <= state_nxt[t];
      end
      poison_r <= poison_nxt;
    end
  end

  // The count saturates, so a threshold raised past it still fires.
  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < T; t++) begin
      if (alloc_vec[t]) begin
        entry_r[t] <= i_send_entry;
        gidx_r[t]  <= i_send_gidx;
        lined_r[t] <= i_send_lined;
        line_r[t]  <= i_send_line;
      end
      if (started[t]) begin
        tick_r[t]  <= '0;
        count_r[t] <= '0;
      end else if (state_r[t] == TM_RUN) begin
        tick_r[t] <= tick_r[t] + 1'b1;
        if ((tick_r[t] == '1) && (count_r[t] != '1)) begin
          count_r[t] <= count_r[t] + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_valid |-> !o_send_hold);

  a_alloc_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_valid |-> id_busy_vec == '0);

  a_discard_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(discard_vec));

  a_fire_has_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire_any |-> bucket_valid_r);

  a_fire_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_any |-> (state_r[fire_idx] == TM_RUN) && expired[fire_idx]);

  a_lookup_bucket_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_bucket |-> bucket_valid_r);

  a_poison_fired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    writing_r |-> poison_r[write_idx_r] && fired[write_idx_r]);

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

  a_lb_want_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> o_lb_want);

endmodule
