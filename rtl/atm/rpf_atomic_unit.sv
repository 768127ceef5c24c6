// System atomic unit: a store of unique lines with per-line queues and a forwarding ALU
module rpf_atomic_unit
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_atm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input  logic                    i_adm_valid,
    output logic                    o_adm_ready,
    // Fence fields of the admission are not used by the unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rpf_xbar_pkg::xbar_adm_t i_adm,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESULTS
    output logic        o_rsp_valid,
    input  logic        i_rsp_ready,
    output srsp_short_t o_rsp,

    // TRACKER
    output logic      o_acq_valid,
    input  logic      i_acq_ready,
    output atm_acq_t  o_acq,
    output logic      o_acq_pending,
    input  line_id_t  i_acq_fill_line,
    input  logic      i_fill_valid,
    input  lb_wr_t    i_fill,
    output logic      o_exec_valid,
    output atm_line_t o_exec_line,
    input  logic      i_tmo_valid,
    input  atm_line_t i_tmo_line,
    output logic      o_wb_valid,
    input  logic      i_wb_ready,
    output rcl_wb_t   o_wb,
    output logic          o_far_valid,
    input  logic          i_far_ready,
    output atm_far_t      o_far,
    input  logic          i_far_comp_valid,
    input  atm_far_comp_t i_far_comp,
    input  atm_line_t     i_far_lookup_line,
    output atm_far_t      o_far_lookup,

    // DIRECTORY SLICES
    input  granule_t [NUM_DIR_SLICES-1:0] i_cam_granule,
    output atm_cam_t [NUM_DIR_SLICES-1:0] o_cam,
    input  logic     [NUM_DIR_SLICES-1:0] i_cmd_valid,
    input  atm_cmd_t [NUM_DIR_SLICES-1:0] i_cmd,

    // LINE BUFFER
    input  logic     i_lb_snp_ready,
    input  line_id_t i_lb_snp_line,
    output logic     o_lb_snp_alloc,
    input  logic     i_lb_wb_ready,
    input  line_id_t i_lb_wb_line,
    output logic     o_lb_wb_alloc,
    output logic     o_lb_wr_valid,
    input  logic     i_lb_wr_ready,
    output lb_wr_t   o_lb_wr,

    // FENCES
    output logic         o_fence_perf_valid,
    output fence_stamp_t o_fence_perf,

    // EVENTS
    output logic o_evt_near
);

  localparam int unsigned L = NUM_ATM_LINES;
  localparam int unsigned S = NUM_ATM_SLOTS;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned WORDS = BEATS_PER_GRANULE * WORDS_PER_BEAT;

  // LINE REGISTERS
  line_state_e state_r[L];
  line_state_e state_nxt[L];
  logic [L-1:0] for_snoop_r;  // giving up to a snoop, else written back
  logic [L-1:0] for_snoop_nxt;
  logic [L-1:0] ack_owed_r;
  logic [L-1:0] ack_owed_nxt;
  logic [1:0] beats_in_r[L];
  logic [1:0] beats_in_nxt[L];
  line_id_t data_line_r[L];
  line_id_t data_line_nxt[L];
  logic [WORDS-1:0] poison_r[L];
  logic [WORDS-1:0] poison_nxt[L];
  logic [L-1:0] flush_r;  // acquisition timed out, queue answered poisoned
  logic [L-1:0] flush_nxt;
  qcount_t flush_left_r[L];  // atomics queued at the timeout, still to answer
  qcount_t flush_left_nxt[L];
  logic [L-1:0] lost_once_r;  // taken by a snoop with atomics queued, queue not drained since
  logic [L-1:0] lost_once_nxt;
  logic [L-1:0] to_free;  // line freed at the end of this cycle
  logic [L-1:0] line_free;
  logic [L-1:0] line_held;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      line_free[line] = (state_r[line] == LS_FREE);
      line_held[line] = (state_r[line] == LS_HELD);
    end
  end

  // QUEUES
  logic                 adm_pending;
  logic                 lines_low;
  logic                 enq;
  logic                 enq_new;
  atm_line_t            enq_line;
  logic      [L-1:0]    enq_hit;
  atm_line_t            new_line;
  granule_t             granule_r       [L];
  qcount_t              count_r         [L];
  logic                 issue;
  atm_line_t            issue_line;
  atm_ctl_t             issue_ctl;
  logic                 issue_next_same;
  logic [OPERAND_W-1:0] issue_result;
  logic                 issue_result_poison;
  logic [OPERAND_W-1:0] s1_operand;
  logic [OPERAND_W-1:0] s1_compare;
  atm_line_t            acq_pick;
  logic                 acq_pick_valid;
  logic                 pick_poisoned;
  logic                 acq_load;
  logic                 far_skip;
  atm_line_t            far_line;
  logic                 far_comp_here;
  logic                 far_tmo_here;

  rpf_atm_queue #(
      .L(L),
      .S(S)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_adm_valid    (i_adm_valid),
      .o_adm_ready    (o_adm_ready),
      .i_adm          (i_adm),
      .o_adm_pending  (adm_pending),
      .i_line_free    (line_free),
      .o_lines_low    (lines_low),
      .o_enq          (enq),
      .o_enq_new      (enq_new),
      .o_enq_line     (enq_line),
      .o_enq_hit      (enq_hit),
      .o_new_line     (new_line),
      .o_granule      (granule_r),
      .o_count        (count_r),
      .i_issue        (issue),
      .i_issue_line   (issue_line),
      .o_issue_ctl    (issue_ctl),
      .o_issue_next_same(issue_next_same),
      .o_issue_result (issue_result),
      .o_issue_result_poison(issue_result_poison),
      .o_s1_operand   (s1_operand),
      .o_s1_compare   (s1_compare),
      .i_pick_line    (acq_pick),
      .o_pick_poisoned(pick_poisoned),
      .i_lookup_line  (i_far_lookup_line),
      .o_lookup       (o_far_lookup),
      .i_comp_valid   (far_comp_here),
      .i_comp         (i_far_comp),
      .i_tmo_valid    (far_tmo_here),
      .i_tmo_line     (i_tmo_line),
      .i_skip_valid   (far_skip)
  );

  // ISSUE AND EXECUTION
  // A held line issues its queue, a far line the head whose result came back, and a line whose
  // acquisition timed out the atomics it had then, answered poisoned.
  logic      [L-1:0]           issue_req;
  logic      [L-1:0]           draining;
  // Only the line of the atomic in S1 is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  atm_op_t                     s1_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        executed;
  logic [$clog2(WORDS)-1:0]    s1_word_index;
  logic                        s1_new_poison;
  logic                        tap;
  atm_line_t                   tap_line;
  logic                        fill_ready;
  logic                        fill_pop;
  atm_line_t                   fill_pop_line;
  logic                        fill_pop_beat;
  logic                        exec_now;
  logic                        copy_start;
  atm_line_t                   copy_pick;
  logic                        copy_alloc;
  line_id_t                    copy_alloc_line;
  logic                        copy_done;
  atm_line_t                   copy_line;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      issue_req[line] = (count_r[line] != '0)
          && ((state_r[line] == LS_HELD) || (state_r[line] == LS_FAR_DONE)
              || ((state_r[line] == LS_ACQ) && flush_r[line] && (flush_left_r[line] != '0)));
      draining[line] = (state_r[line] == LS_DRAIN);
    end
  end

  rpf_atm_pipe #(
      .L(L)
  ) u_pipe (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_issue_req        (issue_req),
      .o_issue            (issue),
      .o_issue_line       (issue_line),
      .i_issue_ctl        (issue_ctl),
      .i_issue_next_same  (issue_next_same),
      .i_issue_result     (issue_result),
      .i_issue_result_poison(issue_result_poison),
      .i_issue_flush      (flush_r[issue_line]),
      .i_issue_far        (state_r[issue_line] == LS_FAR_DONE),
      .i_s1_operand       (s1_operand),
      .i_s1_compare       (s1_compare),
      .i_poison           (poison_r),
      .o_s1_op            (s1_op),
      .o_executed         (executed),
      .o_executed_word    (s1_word_index),
      .o_executed_poison  (s1_new_poison),
      .o_rsp_valid        (o_rsp_valid),
      .i_rsp_ready        (i_rsp_ready),
      .o_rsp              (o_rsp),
      .i_fill_valid       (tap),
      .o_fill_ready       (fill_ready),
      .i_fill_line        (tap_line),
      .i_fill_beat        (i_fill.beat),
      .i_fill_data        (i_fill.data),
      .o_fill_written     (fill_pop),
      .o_fill_written_line(fill_pop_line),
      .o_fill_written_beat(fill_pop_beat),
      .i_draining         (draining),
      .i_for_snoop        (for_snoop_r),
      .i_copy_hold        (exec_now),
      .o_copy_start       (copy_start),
      .o_copy_pick        (copy_pick),
      .o_copy_alloc       (copy_alloc),
      .o_copy_alloc_line  (copy_alloc_line),
      .o_copy_done        (copy_done),
      .o_copy_line        (copy_line),
      .i_lb_snp_ready     (i_lb_snp_ready),
      .i_lb_snp_line      (i_lb_snp_line),
      .o_lb_snp_alloc     (o_lb_snp_alloc),
      .i_lb_wb_ready      (i_lb_wb_ready),
      .i_lb_wb_line       (i_lb_wb_line),
      .o_lb_wb_alloc      (o_lb_wb_alloc),
      .o_lb_wr_valid      (o_lb_wr_valid),
      .i_lb_wr_ready      (i_lb_wr_ready),
      .o_lb_wr            (o_lb_wr),
      .o_fence_perf_valid (o_fence_perf_valid),
      .o_fence_perf       (o_fence_perf),
      .o_evt_near         (o_evt_near)
  );

  // CompAck of an acquisition follows the first atomic executed on its line. A line given up
  // before any atomic ran reports at its copy instead, so its acquisition still ends, and its
  // writeback goes behind that acquisition in the granule's chain.
  logic      exec_copy;
  logic      exec_valid_r;
  atm_line_t exec_line_r;

  assign exec_now  = executed && ack_owed_r[s1_op.line];
  assign exec_copy = copy_start && ack_owed_r[copy_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
    end else begin
      exec_valid_r <= exec_now || exec_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    exec_line_r <= exec_now ? s1_op.line : copy_pick;
  end

  assign o_exec_valid = exec_valid_r;
  assign o_exec_line = exec_line_r;

  // ACQUISITIONS, FAR ATOMICS AND WRITEBACKS
  logic [L-1:0] acq_wait;
  logic [L-1:0] far_wait;
  logic [L-1:0] wb_wait;
  logic [L-1:0] acq_wait_nxt;
  logic         pending_next;
  logic         wb_fire;
  atm_line_t    wb_line;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      far_wait[line] = (state_r[line] == LS_FAR_WAIT);
      acq_wait[line] = (state_r[line] == LS_ACQ_WAIT) || far_wait[line];
      wb_wait[line]  = (state_r[line] == LS_WRITEBACK);
    end
  end

  rpf_atm_acq #(
      .L(L)
  ) u_acq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_acq_wait     (acq_wait),
      .i_far_wait     (far_wait),
      .i_granule      (granule_r),
      .i_data_line    (data_line_r),
      .i_wb_wait      (wb_wait),
      .o_pick_line    (acq_pick),
      .o_pick_valid   (acq_pick_valid),
      .i_pick_poisoned(pick_poisoned),
      .o_load         (acq_load),
      .o_far_skip     (far_skip),
      .o_acq_valid    (o_acq_valid),
      .i_acq_ready    (i_acq_ready),
      .o_acq          (o_acq),
      .i_acq_fill_line(i_acq_fill_line),
      .o_far_valid    (o_far_valid),
      .i_far_ready    (i_far_ready),
      .o_far          (o_far),
      .o_far_line     (far_line),
      .i_pending_next (pending_next),
      .o_pending      (o_acq_pending),
      .o_wb_valid     (o_wb_valid),
      .i_wb_ready     (i_wb_ready),
      .o_wb           (o_wb),
      .o_wb_fire      (wb_fire),
      .o_wb_line      (wb_line),
      .i_fill_valid   (i_fill_valid),
      .i_fill_line    (i_fill.line),
      .i_fill_beat    (i_fill.beat),
      .i_tmo_acq      (i_tmo_valid && (state_r[i_tmo_line] == LS_ACQ)),
      .i_tmo_line     (i_tmo_line),
      .o_tap          (tap),
      .o_tap_line     (tap_line)
  );

  // LOOKUP PORTS
  // At most one line holds a granule, so the fields are merged by OR rather than by priority.
  logic [L-1:0] cam_visible;
  logic [L-1:0] cam_surrendered;
  logic [L-1:0] cam_match       [D];

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      cam_visible[line] = state_r[line] inside {LS_HELD, LS_DRAIN, LS_COPY, LS_SURRENDER,
          LS_WRITEBACK};
      cam_surrendered[line] = (state_r[line] == LS_SURRENDER);
    end
    for (int unsigned slice = 0; slice < D; slice++) begin
      o_cam[slice] = '0;
      for (int unsigned line = 0; line < L; line++) begin
        cam_match[slice][line] = cam_visible[line] && (granule_r[line] == i_cam_granule[slice]);
        o_cam[slice].held |= cam_match[slice][line];
        o_cam[slice].surrendered |= cam_match[slice][line] && cam_surrendered[line];
        o_cam[slice].data_line |= cam_match[slice][line] ? data_line_r[line] : '0;
      end
    end
  end

  // COMMANDS FROM P3
  logic [L-1:0] cmd_snoop;
  logic [L-1:0] cmd_writeback;
  logic [L-1:0] cmd_taken;

  always_comb begin
    cmd_snoop = '0;
    cmd_writeback = '0;
    cmd_taken = '0;
    for (int unsigned slice = 0; slice < D; slice++) begin
      for (int unsigned line = 0; line < L; line++) begin
        if (i_cmd_valid[slice] && !line_free[line] && (granule_r[line] == i_cmd[slice].granule))
        begin
          cmd_snoop[line] |= (i_cmd[slice].cmd == ACMD_SNOOP);
          cmd_writeback[line] |= (i_cmd[slice].cmd == ACMD_WRITEBACK);
          cmd_taken[line] |= (i_cmd[slice].cmd == ACMD_TAKEN);
        end
      end
    end
  end

  // ROOM
  // With no free line left, the least recently used held line with nothing queued is written back.
  // The rank tree is cut by a register and its pick is registered too. The pick is checked again
  // when it is used, so a line is evicted up to two cycles later than it could be, and the tree
  // stays off the line states.
  logic      [L-1:0] idle_held;
  atm_line_t         evict_pick;
  logic              evict_pick_valid;
  atm_line_t         evict_line;
  logic              evict_valid;
  logic              leaving_any;
  logic              evict;

  always_comb begin
    leaving_any = 1'b0;
    for (int unsigned line = 0; line < L; line++) begin
      idle_held[line] = line_held[line] && (count_r[line] == '0) && !ack_owed_r[line];
      leaving_any |= (state_r[line] inside {LS_DRAIN, LS_COPY, LS_WRITEBACK}) && !for_snoop_r[line];
    end
  end

  rpf_atm_lru u_lru (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_use_valid (executed),
      .i_use_line  (s1_op.line),
      .i_candidates(idle_held),
      .o_pick      (evict_pick),
      .o_pick_valid(evict_pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_valid <= 1'b0;
    end else begin
      evict_valid <= evict_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    evict_line <= evict_pick;
  end

  assign evict = lines_low && !leaving_any && evict_valid && idle_held[evict_line];

  // PENDING OFFERS
  // An atomic admitted last cycle may miss, and its acquisition must join the granule's chain
  // ahead of any slice request admitted after it, so the tracker takes no slice request meanwhile.
  // The lines that wait next cycle are found from the moves into a wait, none of which follows
  // the issue choice. An assertion holds the result equal to the next line states.
  logic [L-1:0] queued_next;  // atomics left on the line after this cycle's admission
  logic [L-1:0] flush_to_wait;
  logic [L-1:0] taken_to_wait;
  logic [L-1:0] far_to_wait;
  logic         waits_two;  // a line other than the pick keeps waiting
  logic         wb_to_wait;
  logic         wait_next;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      queued_next[line] = (count_r[line] != '0) || enq_hit[line];
      flush_to_wait[line] = (state_r[line] == LS_ACQ) && flush_r[line]
          && (flush_left_r[line] == '0) && queued_next[line];
      taken_to_wait[line] = (state_r[line] == LS_SURRENDER) && cmd_taken[line] && queued_next[line];
      far_to_wait[line] = (state_r[line] == LS_FAR_NEXT) && queued_next[line];
      acq_wait_nxt[line] = (state_nxt[line] == LS_ACQ_WAIT) || (state_nxt[line] == LS_FAR_WAIT);
    end
  end

  assign waits_two = two_or_more(acq_wait);
  assign wb_to_wait = wb_fire && queued_next[wb_line];
  assign wait_next = enq_new || waits_two || (acq_pick_valid && !acq_load && !far_skip)
      || (flush_to_wait != '0) || (taken_to_wait != '0) || (far_to_wait != '0) || wb_to_wait;
  assign pending_next = (i_adm_valid && o_adm_ready) || wait_next;

  // LINE STATES
  assign far_comp_here = i_far_comp_valid && (state_r[i_far_comp.line] == LS_FAR);
  assign far_tmo_here = i_tmo_valid && (state_r[i_tmo_line] == LS_FAR);

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      state_nxt[line] = state_r[line];
      for_snoop_nxt[line] = for_snoop_r[line];
      ack_owed_nxt[line] = ack_owed_r[line];
      beats_in_nxt[line] = beats_in_r[line];
      data_line_nxt[line] = data_line_r[line];
      poison_nxt[line] = poison_r[line];
      flush_nxt[line] = flush_r[line];
      flush_left_nxt[line] = flush_left_r[line];
      lost_once_nxt[line] = lost_once_r[line];
      to_free[line] = 1'b0;

      unique case (state_r[line])
        LS_FREE: begin
          if (enq_new && (new_line == atm_line_t'(line))) begin
            state_nxt[line] = LS_ACQ_WAIT;
          end
        end
        LS_ACQ_WAIT: begin
          if (acq_load && (acq_pick == atm_line_t'(line))) begin
            state_nxt[line] = LS_ACQ;
            beats_in_nxt[line] = '0;
            flush_nxt[line] = 1'b0;
          end
        end
        // Atomics admitted after a timeout were not answered by it, so they acquire again.
        LS_ACQ: begin
          if (!flush_r[line] && (beats_in_r[line] == 2'b11)
              && !(i_tmo_valid && (i_tmo_line == atm_line_t'(line)))) begin
            state_nxt[line] = LS_HELD;
            ack_owed_nxt[line] = 1'b1;
          end
          if (flush_r[line] && (flush_left_r[line] == '0)) begin
            state_nxt[line] = queued_next[line] ? LS_ACQ_WAIT : LS_FREE;
            to_free[line]   = !queued_next[line];
            flush_nxt[line] = 1'b0;
          end
        end
        LS_HELD: begin
          if (cmd_snoop[line] || cmd_writeback[line]) begin
            state_nxt[line] = LS_DRAIN;
            for_snoop_nxt[line] = cmd_snoop[line];
          end else if (evict && (evict_line == atm_line_t'(line))) begin
            state_nxt[line] = LS_DRAIN;
            for_snoop_nxt[line] = 1'b0;
          end
        end
        LS_DRAIN: begin
          if (copy_start && (copy_pick == atm_line_t'(line))) begin
            state_nxt[line] = LS_COPY;
          end
        end
        LS_COPY: begin
          if (copy_alloc) begin
            data_line_nxt[line] = copy_alloc_line;
          end
          if (copy_done && (copy_line == atm_line_t'(line))) begin
            state_nxt[line] = for_snoop_r[line] ? LS_SURRENDER : LS_WRITEBACK;
          end
        end
        // A second loss in a row sends the queue to the home.
        LS_SURRENDER: begin
          if (cmd_taken[line] && queued_next[line]) begin
            state_nxt[line] = lost_once_r[line] ? LS_FAR_WAIT : LS_ACQ_WAIT;
            lost_once_nxt[line] = 1'b1;
          end else if (cmd_taken[line]) begin
            state_nxt[line] = LS_FREE;
            to_free[line]   = 1'b1;
          end
        end
        LS_WRITEBACK: begin
          if (wb_fire && (wb_line == atm_line_t'(line))) begin
            state_nxt[line] = queued_next[line] ? LS_ACQ_WAIT : LS_FREE;
            to_free[line]   = !queued_next[line];
          end
        end
        LS_FAR_WAIT: begin
          if (acq_load && (acq_pick == atm_line_t'(line))) begin
            state_nxt[line] = LS_FAR;
          end else if (far_skip && (acq_pick == atm_line_t'(line))) begin
            state_nxt[line] = LS_FAR_DONE;
          end
        end
        LS_FAR: begin
          if ((far_comp_here && (i_far_comp.line == atm_line_t'(line)))
              || (far_tmo_here && (i_tmo_line == atm_line_t'(line)))) begin
            state_nxt[line] = LS_FAR_DONE;
          end
        end
        // The next head is picked a cycle after the issue, from the registered count, to keep
        // the issue choice off the pending flag. The granule leaves far mode once its queue is
        // empty.
        LS_FAR_DONE: begin
          if (issue && (issue_line == atm_line_t'(line))) begin
            state_nxt[line] = LS_FAR_NEXT;
          end
        end
        LS_FAR_NEXT: begin
          state_nxt[line] = queued_next[line] ? LS_FAR_WAIT : LS_FREE;
          to_free[line]   = !queued_next[line];
        end
        default: begin
        end
      endcase

      // losses
      // A line enters near mode with atomics queued, so an empty queue there means it drained.
      // The flag clears a cycle after the last issue and before any loss can read it.
      if (((state_r[line] == LS_HELD) || (state_r[line] == LS_DRAIN)) && (count_r[line] == '0))
      begin
        lost_once_nxt[line] = 1'b0;
      end
      if (to_free[line]) begin
        lost_once_nxt[line] = 1'b0;
      end

      // fill beats
      if (tap && (tap_line == atm_line_t'(line))) begin
        if (i_fill.beat) begin
          poison_nxt[line][2*WORDS_PER_BEAT-1:WORDS_PER_BEAT] = i_fill.poison;
        end else begin
          poison_nxt[line][WORDS_PER_BEAT-1:0] = i_fill.poison;
        end
      end
      if (fill_pop && (fill_pop_line == atm_line_t'(line))) begin
        beats_in_nxt[line][fill_pop_beat] = 1'b1;
      end

      // timeouts
      if (i_tmo_valid && (i_tmo_line == atm_line_t'(line)) && (state_r[line] == LS_ACQ)) begin
        flush_nxt[line] = 1'b1;
        flush_left_nxt[line] = count_r[line] + qcount_t'(enq_hit[line]);
        beats_in_nxt[line] = '0;
      end
      if (issue && flush_r[line] && (state_r[line] == LS_ACQ) && (issue_line == atm_line_t'(line)))
      begin
        flush_left_nxt[line] = flush_left_r[line] - 1'b1;
      end

      // executed atomics
      if (exec_copy && (copy_pick == atm_line_t'(line))) begin
        ack_owed_nxt[line] = 1'b0;
      end
      if (executed && (s1_op.line == atm_line_t'(line))) begin
        ack_owed_nxt[line] = 1'b0;
        poison_nxt[line][s1_word_index] = s1_new_poison;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned line = 0; line < L; line++) begin
        state_r[line] <= LS_FREE;
      end
      for_snoop_r <= '0;
      ack_owed_r <= '0;
      flush_r <= '0;
      lost_once_r <= '0;
    end else begin
      for (int unsigned line = 0; line < L; line++) begin
        state_r[line] <= state_nxt[line];
        for_snoop_r[line] <= for_snoop_nxt[line];
        ack_owed_r[line] <= ack_owed_nxt[line];
        flush_r[line] <= flush_nxt[line];
        lost_once_r[line] <= lost_once_nxt[line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned line = 0; line < L; line++) begin
      beats_in_r[line] <= beats_in_nxt[line];
      flush_left_r[line] <= flush_left_nxt[line];
      data_line_r[line] <= data_line_nxt[line];
      poison_r[line] <= poison_nxt[line];
    end
  end

  // ASSERTIONS
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap |-> fill_ready);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap |-> state_r[tap_line] == LS_ACQ);

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (state_r[issue_line] inside {LS_HELD, LS_FAR_DONE}) || flush_r[issue_line]);

  a_far_comp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_far_comp_valid |-> far_comp_here);

  a_far_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(far_comp_here && far_tmo_here && (i_far_comp.line == i_tmo_line)));

  logic [L-1:0] far_empty;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      far_empty[line] = (state_r[line] inside {LS_FAR_WAIT, LS_FAR, LS_FAR_DONE})
          && (count_r[line] == '0);
    end
  end

  a_far_queue_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) far_empty == '0);

  a_pending_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_pending == (adm_pending || acq_pick_valid || o_acq_valid || o_far_valid));

  a_wait_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_next == (acq_wait_nxt != '0));

  logic [L-1:0] freed;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      freed[line] = (state_nxt[line] == LS_FREE) && (state_r[line] != LS_FREE);
    end
  end

  a_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_free == freed);

  a_enq_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_hit == ((enq && !enq_new) ? (L'(1) << enq_line) : '0));

  for (genvar slice = 0; slice < D; slice++) begin : g_cam_check
    a_cam_one_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_match[slice]));
  end

  a_far_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_far_valid |-> !line_held[far_line]);

  a_executed_not_leaving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    executed |-> state_r[s1_op.line] inside {LS_HELD, LS_DRAIN});

  a_loss_flag_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (line_free & lost_once_r) == '0);

  // COVER POINTS
  logic [L-1:0] far_next_empty;
  logic [L-1:0] loss_clear_draining;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      far_next_empty[line] = (state_r[line] == LS_FAR_NEXT) && !queued_next[line];
      loss_clear_draining[line] = (state_r[line] == LS_DRAIN) && (count_r[line] == '0)
          && lost_once_r[line];
    end
  end

  c_far_next_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) far_to_wait != '0);

  c_far_next_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) far_next_empty != '0);

  c_loss_clear_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) loss_clear_draining != '0);

  c_add_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_ADD) && (s1_op.asize == ASIZE_32));

  c_add_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_ADD) && (s1_op.asize == ASIZE_64));

  c_smin_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SMIN) && (s1_op.asize == ASIZE_32));

  c_smin_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SMIN) && (s1_op.asize == ASIZE_64));

  c_smax_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SMAX) && (s1_op.asize == ASIZE_32));

  c_smax_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SMAX) && (s1_op.asize == ASIZE_64));

  c_umin_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_UMIN) && (s1_op.asize == ASIZE_32));

  c_umin_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_UMIN) && (s1_op.asize == ASIZE_64));

  c_umax_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_UMAX) && (s1_op.asize == ASIZE_32));

  c_umax_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_UMAX) && (s1_op.asize == ASIZE_64));

  c_and_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_AND) && (s1_op.asize == ASIZE_32));

  c_and_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_AND) && (s1_op.asize == ASIZE_64));

  c_or_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_OR) && (s1_op.asize == ASIZE_32));

  c_or_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_OR) && (s1_op.asize == ASIZE_64));

  c_xor_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_XOR) && (s1_op.asize == ASIZE_32));

  c_xor_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_XOR) && (s1_op.asize == ASIZE_64));

  c_swap_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SWAP) && (s1_op.asize == ASIZE_32));

  c_swap_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_SWAP) && (s1_op.asize == ASIZE_64));

  c_cas_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_CAS) && (s1_op.asize == ASIZE_32));

  c_cas_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_CAS) && (s1_op.asize == ASIZE_64));

  c_fadd_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FADD) && (s1_op.asize == ASIZE_32));

  c_fadd_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FADD) && (s1_op.asize == ASIZE_64));

  c_fmin_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FMIN) && (s1_op.asize == ASIZE_32));

  c_fmin_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FMIN) && (s1_op.asize == ASIZE_64));

  c_fmax_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FMAX) && (s1_op.asize == ASIZE_32));

  c_fmax_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    executed && (s1_op.aop == AOP_FMAX) && (s1_op.asize == ASIZE_64));

endmodule
