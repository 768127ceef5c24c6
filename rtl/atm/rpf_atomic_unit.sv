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
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1);

  // LINE AND SLOT REGISTERS
  line_state_e state_r[L];
  line_state_e state_nxt[L];
  granule_t granule_r[L];
  logic [L-1:0] for_snoop_r;  // giving up to a snoop, else written back
  logic [L-1:0] for_snoop_nxt;
  logic [L-1:0] ack_owed_r;
  logic [L-1:0] ack_owed_nxt;
  logic [1:0] beats_in_r[L];
  logic [1:0] beats_in_nxt[L];
  logic [1:0] tapped_r[L];
  logic [1:0] tapped_nxt[L];
  line_id_t fill_line_r[L];
  line_id_t data_line_r[L];
  line_id_t data_line_nxt[L];
  qcount_t count_r[L];
  atm_slot_t head_r[L];
  atm_slot_t tail_r[L];
  logic [WORDS-1:0] poison_r[L];
  logic [WORDS-1:0] poison_nxt[L];

  logic [S-1:0] slot_busy_r;
  atm_op_t slot_op_r[S];
  atm_slot_t slot_next_r[S];

  logic [L-1:0] flush_r;  // acquisition timed out, queue answered poisoned
  logic [L-1:0] flush_nxt;
  qcount_t flush_left_r[L];  // atomics queued at the timeout, still to answer
  qcount_t flush_left_nxt[L];
  logic [L-1:0] line_free;
  logic [L-1:0] line_held;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      line_free[line] = (state_r[line] == LS_FREE);
      line_held[line] = (state_r[line] == LS_HELD);
    end
  end

  // ADMISSION REGISTER
  // The atomic is registered before its line search, so ready counts the one in the register.
  logic                       adm_r_valid;
  // The line field of the admission register is filled in from the line search.
  /* verilator lint_off UNUSEDSIGNAL */
  atm_op_t                    adm_r;
  /* verilator lint_on UNUSEDSIGNAL */
  granule_t                   adm_r_granule;
  logic     [$clog2(L+1)-1:0] free_lines;
  logic     [$clog2(S+1)-1:0] free_slots;
  logic                       adm_fire;

  assign free_lines = $countones(line_free);
  assign free_slots = $countones(~slot_busy_r);
  logic active_r;

  // No atomic is taken in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_adm_ready = active_r && (free_lines > $bits(
      free_lines
  )'(adm_r_valid)) && (free_slots > $bits(
      free_slots
  )'(adm_r_valid));
  assign adm_fire = i_adm_valid && o_adm_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_r_valid <= 1'b0;
    end else begin
      adm_r_valid <= adm_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_fire) begin
      adm_r.port <= i_adm.port;
      adm_r.txn <= i_adm.txn;
      adm_r.line <= '0;
      adm_r.beat <= i_adm.addr[5];
      adm_r.word <= i_adm.addr[4:3];
      adm_r.high <= i_adm.addr[2];
      adm_r.aop <= i_adm.aop;
      adm_r.asize <= i_adm.asize;
      adm_r.operand <= i_adm.operand;
      adm_r.compare <= i_adm.compare;
      adm_r.operand_poison <= i_adm.operand_poison;
      adm_r.compare_poison <= i_adm.compare_poison;
      adm_r.stamp <= i_adm.stamp;
      adm_r_granule <= granule_of(i_adm.addr);
    end
  end

  // LINE SEARCH
  logic      [L-1:0] adm_hit_vec;
  atm_line_t         adm_hit_line;
  logic              adm_hit;
  atm_line_t         adm_new_line;
  logic              adm_new_valid;
  atm_line_t         adm_line;
  atm_slot_t         adm_slot;
  logic              adm_slot_valid;
  logic              enq;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      adm_hit_vec[line] = !line_free[line] && (granule_r[line] == adm_r_granule);
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_hit (
      .i_vec  (adm_hit_vec),
      .o_idx  (adm_hit_line),
      .o_valid(adm_hit)
  );

  rpf_pick_first #(
      .N(L)
  ) u_pick_free_line (
      .i_vec  (line_free),
      .o_idx  (adm_new_line),
      .o_valid(adm_new_valid)
  );

  rpf_pick_first #(
      .N(S)
  ) u_pick_slot (
      .i_vec  (~slot_busy_r),
      .o_idx  (adm_slot),
      .o_valid(adm_slot_valid)
  );

  assign enq = adm_r_valid;
  assign adm_line = adm_hit ? adm_hit_line : adm_new_line;

  // ISSUE
  // One atomic a cycle leaves the head of a held line. Issue stops while the fill buffer backs up,
  // because results own the RAM write port, and while the copy engine reads the RAM.
  logic      [           L-1:0] issue_req;
  atm_line_t                    issue_line;
  logic                         issue_any;
  logic                         issue;
  logic                         issue_flush;
  atm_slot_t                    issue_slot;
  atm_op_t                      issue_op;
  // The one-hot grant is not needed, the index is.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [           L-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ RSP_COUNT_W-1:0] rsp_count;
  logic      [FILL_COUNT_W-1:0] fill_count;
  logic                         copy_reading;
  logic                         s1_valid;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      issue_req[line] = (count_r[line] != '0)
          && ((state_r[line] == LS_HELD)
              || ((state_r[line] == LS_ACQ) && flush_r[line] && (flush_left_r[line] != '0)));
    end
  end

  logic issue_allowed;

  assign issue_allowed = ((rsp_count + RSP_COUNT_W'(s1_valid)) < RSP_COUNT_W'(RSP_DEPTH))
      && (fill_count == '0) && !copy_reading;

  rpf_rr_arb #(
      .N(L)
  ) u_issue_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (issue_req),
      .i_advance    (issue),
      .o_grant      (issue_grant),
      .o_grant_idx  (issue_line),
      .o_grant_valid(issue_any)
  );

  assign issue = issue_any && issue_allowed;
  assign issue_slot = head_r[issue_line];
  assign issue_op = slot_op_r[issue_slot];
  assign issue_flush = flush_r[issue_line];

  // PIPELINE REGISTERS
  // S1 has the RAM word and runs the ALU, S2 writes the new word, S3 remembers the row written
  // last, which a RAM read in the same cycle did not see.
  atm_op_t                    s1_op;
  logic                       s1_flush;
  logic                       s1_fwd2;
  logic                       s1_fwd3;
  logic                       s2_valid;
  atm_line_t                  s2_line;
  logic                       s2_beat;
  logic      [WORD_SEL_W-1:0] s2_word_sel;
  logic      [ OPERAND_W-1:0] s2_word;
  logic      [ OPERAND_W-1:0] s3_word;

  typedef logic [ROW_W+WORD_SEL_W-1:0] word_key_t;

  word_key_t issue_key;
  word_key_t s1_key;
  word_key_t s2_key;

  assign issue_key = {issue_op.line, issue_op.beat, issue_op.word};
  assign s1_key = {s1_op.line, s1_op.beat, s1_op.word};
  assign s2_key = {s2_line, s2_beat, s2_word_sel};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid && !s1_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_op <= issue_op;
      s1_flush <= issue_flush;
      s1_fwd2 <= s1_valid && !s1_flush && (s1_key == issue_key);
      s1_fwd3 <= s2_valid && (s2_key == issue_key);
    end
    s2_line <= s1_op.line;
    s2_beat <= s1_op.beat;
    s2_word_sel <= s1_op.word;
    s3_word <= s2_word;
  end

  // RAM
  logic       ram_we;
  row_t       ram_waddr;
  beat_data_t ram_wdata;
  beat_data_t ram_wmask;
  logic       ram_re;
  row_t       ram_raddr;
  beat_data_t ram_rdata;
  logic       fill_valid;
  logic       fill_pop;
  atm_line_t  fill_pop_line;
  logic       fill_pop_beat;
  beat_data_t fill_pop_data;
  row_t       copy_row;

  assign fill_pop = fill_valid && !s2_valid;

  always_comb begin
    ram_we = s2_valid || fill_pop;
    ram_waddr = row_of(fill_pop_line, fill_pop_beat);
    ram_wdata = fill_pop_data;
    ram_wmask = '1;
    if (s2_valid) begin
      ram_waddr = row_of(s2_line, s2_beat);
      ram_wdata = {WORDS_PER_BEAT{s2_word}};
      ram_wmask = '0;
      ram_wmask[s2_word_sel*WORD_W+:WORD_W] = '1;
    end
    ram_re = issue || copy_reading;
    ram_raddr = copy_reading ? copy_row : row_of(issue_op.line, issue_op.beat);
  end

  rpf_ram_1r1w #(
      .DEPTH(2 * L),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ALU
  logic [    OPERAND_W-1:0] s1_word;
  logic [    OPERAND_W-1:0] s1_old;
  logic [    OPERAND_W-1:0] s1_new;
  logic                     s1_word_poison;
  logic                     s1_new_poison;
  logic [$clog2(WORDS)-1:0] s1_word_index;

  assign s1_word = s1_fwd2 ? s2_word : s1_fwd3 ? s3_word : ram_rdata[s1_op.word*WORD_W+:WORD_W];
  assign s1_word_index = {s1_op.beat, s1_op.word};
  assign s1_word_poison = poison_r[s1_op.line][s1_word_index];
  assign s1_new_poison = s1_word_poison || s1_op.operand_poison
      || ((s1_op.aop == AOP_CAS) && s1_op.compare_poison);

  rpf_atm_alu u_alu (
      .i_word   (s1_word),
      .i_high   (s1_op.high),
      .i_aop    (s1_op.aop),
      .i_asize  (s1_op.asize),
      .i_operand(s1_op.operand),
      .i_compare(s1_op.compare),
      .o_old    (s1_old),
      .o_word   (s1_new)
  );

  always_ff @(posedge i_clk) begin
    s2_word <= s1_new;
  end

  // RESULTS
  srsp_short_t rsp_push;
  logic        rsp_push_ready;
  logic        executed;

  assign executed = s1_valid && !s1_flush;

  always_comb begin
    rsp_push.port = s1_op.port;
    rsp_push.op = SRSP_ATOMIC;
    rsp_push.txn = s1_op.txn;
    rsp_push.data = s1_flush ? '0 : s1_old;
    rsp_push.poison = s1_flush || s1_word_poison;
  end

  rpf_fifo #(
      .WIDTH($bits(srsp_short_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(s1_valid),
      .o_push_ready(rsp_push_ready),
      .i_push_data (rsp_push),
      .o_pop_valid (o_rsp_valid),
      .i_pop_ready (i_rsp_ready),
      .o_pop_data  (o_rsp),
      .o_count     (rsp_count)
  );

  // CompAck of an acquisition follows the first atomic executed on its line. A line given up
  // before any atomic ran reports at its copy instead, so its acquisition still ends, and its
  // writeback goes behind that acquisition in the granule's chain.
  logic      exec_now;
  logic      exec_copy;
  logic      copy_start;
  atm_line_t copy_pick;

  assign exec_now  = executed && ack_owed_r[s1_op.line];
  assign exec_copy = copy_start && ack_owed_r[copy_pick];

  logic      exec_valid_r;
  atm_line_t exec_line_r;
  logic      evt_near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
      evt_near_r   <= 1'b0;
    end else begin
      exec_valid_r <= exec_now || exec_copy;
      evt_near_r   <= executed;
    end
  end

  always_ff @(posedge i_clk) begin
    exec_line_r <= exec_now ? s1_op.line : copy_pick;
  end

  // An atomic counts as performed for fences when it executes, or when a timeout answers it.
  logic         perf_valid_r;
  fence_stamp_t perf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_valid_r <= 1'b0;
    end else begin
      perf_valid_r <= s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    perf_r <= s1_op.stamp;
  end

  assign o_fence_perf_valid = perf_valid_r;
  assign o_fence_perf = perf_r;
  assign o_exec_valid = exec_valid_r;
  assign o_exec_line = exec_line_r;
  assign o_evt_near = evt_near_r;

  // FILL CAPTURE
  // Beats are matched by their line-buffer line, which maps back to the acquiring line.
  logic      [NUM_LINES-1:0] map_valid_r;
  atm_line_t                 map_line_r      [NUM_LINES];
  logic                      tap;
  atm_line_t                 tap_line;
  logic                      fill_push_ready;
  logic                      acq_fire;

  assign tap = i_fill_valid && map_valid_r[i_fill.line];
  assign tap_line = map_line_r[i_fill.line];

  rpf_fifo #(
      .WIDTH(ATM_LINE_W + 1 + DATA_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tap),
      .o_push_ready(fill_push_ready),
      .i_push_data ({tap_line, i_fill.beat, i_fill.data}),
      .o_pop_valid (fill_valid),
      .i_pop_ready (fill_pop),
      .o_pop_data  ({fill_pop_line, fill_pop_beat, fill_pop_data}),
      .o_count     (fill_count)
  );

  // ACQUISITIONS
  logic              acq_valid_r;
  atm_line_t         acq_line_r;
  logic      [L-1:0] acq_wait;
  atm_line_t         acq_pick;
  logic              acq_pick_valid;
  logic              acq_load;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      acq_wait[line] = (state_r[line] == LS_ACQ_WAIT);
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_acq (
      .i_vec  (acq_wait),
      .o_idx  (acq_pick),
      .o_valid(acq_pick_valid)
  );

  assign acq_fire = acq_valid_r && i_acq_ready;
  assign acq_load = acq_pick_valid && (!acq_valid_r || acq_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r <= 1'b0;
    end else if (acq_load) begin
      acq_valid_r <= 1'b1;
    end else if (acq_fire) begin
      acq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acq_load) begin
      acq_line_r <= acq_pick;
    end
  end

  // An atomic admitted last cycle may miss, and its acquisition must join the granule's chain
  // ahead of any slice request admitted after it, so the tracker takes no slice request meanwhile.
  assign o_acq_pending = adm_r_valid || acq_pick_valid || acq_valid_r;
  assign o_acq_valid = acq_valid_r;
  assign o_acq.line = acq_line_r;
  assign o_acq.granule = granule_r[acq_line_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= '0;
    end else begin
      if (tap && (tapped_r[tap_line] != 2'b00)) begin
        map_valid_r[i_fill.line] <= 1'b0;
      end
      if (i_tmo_valid && (state_r[i_tmo_line] == LS_ACQ)) begin
        map_valid_r[fill_line_r[i_tmo_line]] <= 1'b0;
      end
      if (acq_fire) begin
        map_valid_r[i_acq_fill_line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acq_fire) begin
      map_line_r[i_acq_fill_line] <= acq_line_r;
      fill_line_r[acq_line_r] <= i_acq_fill_line;
    end
  end

  // LOOKUP PORTS
  always_comb begin
    for (int unsigned slice = 0; slice < D; slice++) begin
      o_cam[slice] = '0;
      for (int unsigned line = 0; line < L; line++) begin
        if ((granule_r[line] == i_cam_granule[slice]) && (state_r[line] inside {LS_HELD, LS_DRAIN,
            LS_COPY, LS_SURRENDER, LS_WRITEBACK})) begin
          o_cam[slice].held = 1'b1;
          o_cam[slice].surrendered = (state_r[line] == LS_SURRENDER);
          o_cam[slice].data_line = data_line_r[line];
        end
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
  // With no free line left, a held line with nothing queued is written back.
  logic      [L-1:0] idle_held;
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

  rpf_pick_first #(
      .N(L)
  ) u_pick_evict (
      .i_vec  (idle_held),
      .o_idx  (evict_line),
      .o_valid(evict_valid)
  );

  assign evict = (free_lines < $bits(free_lines)'(2)) && !leaving_any && evict_valid;

  // COPY ENGINE
  // A line given up is read beat by beat and written into a line-buffer line of its class.
  typedef enum logic [2:0] {
    CP_IDLE = 3'd0,
    CP_ALLOC = 3'd1,
    CP_READ = 3'd2,
    CP_CAPTURE = 3'd3,
    CP_WRITE = 3'd4
  } copy_state_e;

  copy_state_e         copy_state_r;
  atm_line_t           copy_line_r;
  logic                copy_beat_r;
  line_id_t            copy_lb_line_r;
  beat_data_t          copy_data_r;
  logic        [L-1:0] copy_ready;

  logic                copy_pick_valid;

  logic                copy_alloc;
  logic                copy_done;
  logic                copy_snoop;

  // A line drains once no atomic of it is left in S1 or S2, so the read sees every write.
  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      copy_ready[line] = (state_r[line] == LS_DRAIN)
          && !(s1_valid && (s1_op.line == atm_line_t'(line)))
          && !(s2_valid && (s2_line == atm_line_t'(line)))
          && !(issue && (issue_line == atm_line_t'(line)));
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_copy (
      .i_vec  (copy_ready),
      .o_idx  (copy_pick),
      .o_valid(copy_pick_valid)
  );

  assign copy_start = (copy_state_r == CP_IDLE) && copy_pick_valid && !exec_now;
  assign copy_snoop = for_snoop_r[copy_line_r];
  assign o_lb_snp_alloc = (copy_state_r == CP_ALLOC) && copy_snoop && i_lb_snp_ready;
  assign o_lb_wb_alloc = (copy_state_r == CP_ALLOC) && !copy_snoop && i_lb_wb_ready;
  assign copy_alloc = o_lb_snp_alloc || o_lb_wb_alloc;
  assign copy_reading = (copy_state_r == CP_READ);
  assign copy_row = row_of(copy_line_r, copy_beat_r);
  assign o_lb_wr_valid = (copy_state_r == CP_WRITE);
  assign o_lb_wr.line = copy_lb_line_r;
  assign o_lb_wr.beat = copy_beat_r;
  assign o_lb_wr.data = copy_data_r;
  assign o_lb_wr.poison = copy_beat_r ? poison_r[copy_line_r][2*WORDS_PER_BEAT-1:WORDS_PER_BEAT]
                                      : poison_r[copy_line_r][WORDS_PER_BEAT-1:0];
  assign copy_done = o_lb_wr_valid && i_lb_wr_ready && copy_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_state_r <= CP_IDLE;
    end else begin
      unique case (copy_state_r)
        CP_IDLE: begin
          if (copy_start) begin
            copy_state_r <= CP_ALLOC;
          end
        end
        CP_ALLOC: begin
          if (copy_alloc) begin
            copy_state_r <= CP_READ;
          end
        end
        CP_READ: copy_state_r <= CP_CAPTURE;
        CP_CAPTURE: copy_state_r <= CP_WRITE;
        CP_WRITE: begin
          if (o_lb_wr_valid && i_lb_wr_ready) begin
            copy_state_r <= copy_beat_r ? CP_IDLE : CP_READ;
          end
        end
        default: copy_state_r <= CP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_start) begin
      copy_line_r <= copy_pick;
      copy_beat_r <= 1'b0;
    end
    if (copy_alloc) begin
      copy_lb_line_r <= o_lb_snp_alloc ? i_lb_snp_line : i_lb_wb_line;
    end
    if (copy_state_r == CP_CAPTURE) begin
      copy_data_r <= ram_rdata;
    end
    if (o_lb_wr_valid && i_lb_wr_ready) begin
      copy_beat_r <= 1'b1;
    end
  end

  // CLAIMED WRITEBACKS
  logic      [L-1:0] wb_wait;
  atm_line_t         wb_line;
  logic              wb_any;
  logic              wb_fire;

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      wb_wait[line] = (state_r[line] == LS_WRITEBACK);
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_wb (
      .i_vec  (wb_wait),
      .o_idx  (wb_line),
      .o_valid(wb_any)
  );

  assign o_wb_valid = wb_any;
  assign o_wb.granule = granule_r[wb_line];
  assign o_wb.line = data_line_r[wb_line];
  assign wb_fire = o_wb_valid && i_wb_ready;

  // QUEUES
  // A line's queue is a list of slots from head to tail. An atomic joins at the tail in the
  // cycle after its admission, and the head leaves at issue.
  qcount_t           count_nxt     [L];
  atm_slot_t         head_nxt      [L];
  atm_slot_t         tail_nxt      [L];
  logic      [S-1:0] slot_busy_nxt;

  always_comb begin
    slot_busy_nxt = slot_busy_r;
    for (int unsigned line = 0; line < L; line++) begin
      count_nxt[line] = count_r[line];
      head_nxt[line]  = head_r[line];
      tail_nxt[line]  = tail_r[line];
    end

    if (issue) begin
      count_nxt[issue_line] = count_r[issue_line] - 1'b1;
      head_nxt[issue_line] = slot_next_r[issue_slot];
      slot_busy_nxt[issue_slot] = 1'b0;
    end

    if (enq) begin
      slot_busy_nxt[adm_slot] = 1'b1;
      count_nxt[adm_line] = count_nxt[adm_line] + 1'b1;
      tail_nxt[adm_line] = adm_slot;
      if (count_nxt[adm_line] == QCOUNT_W'(1)) begin
        head_nxt[adm_line] = adm_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      for (int unsigned line = 0; line < L; line++) begin
        count_r[line] <= '0;
      end
    end else begin
      slot_busy_r <= slot_busy_nxt;
      for (int unsigned line = 0; line < L; line++) begin
        count_r[line] <= count_nxt[line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned line = 0; line < L; line++) begin
      head_r[line] <= head_nxt[line];
      tail_r[line] <= tail_nxt[line];
    end
    if (enq) begin
      slot_op_r[adm_slot] <= '{
          port: adm_r.port,
          txn: adm_r.txn,
          line: adm_line,
          beat: adm_r.beat,
          word: adm_r.word,
          high: adm_r.high,
          aop: adm_r.aop,
          asize: adm_r.asize,
          operand: adm_r.operand,
          compare: adm_r.compare,
          operand_poison: adm_r.operand_poison,
          compare_poison: adm_r.compare_poison,
          stamp: adm_r.stamp
      };
      if (count_r[adm_line] != '0) begin
        slot_next_r[tail_r[adm_line]] <= adm_slot;
      end
    end
  end

  // LINE STATES
  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      state_nxt[line] = state_r[line];
      for_snoop_nxt[line] = for_snoop_r[line];
      ack_owed_nxt[line] = ack_owed_r[line];
      beats_in_nxt[line] = beats_in_r[line];
      tapped_nxt[line] = tapped_r[line];
      data_line_nxt[line] = data_line_r[line];
      poison_nxt[line] = poison_r[line];
      flush_nxt[line] = flush_r[line];
      flush_left_nxt[line] = flush_left_r[line];

      unique case (state_r[line])
        LS_FREE: begin
          if (enq && !adm_hit && (adm_new_line == atm_line_t'(line))) begin
            state_nxt[line] = LS_ACQ_WAIT;
          end
        end
        LS_ACQ_WAIT: begin
          if (acq_load && (acq_pick == atm_line_t'(line))) begin
            state_nxt[line] = LS_ACQ;
            beats_in_nxt[line] = '0;
            tapped_nxt[line] = '0;
            flush_nxt[line] = 1'b0;
          end
        end
        // Atomics admitted after a timeout were not answered by it, so they acquire again.
        LS_ACQ: begin
          if (!flush_r[line] && (beats_in_r[line] == 2'b11)) begin
            state_nxt[line] = LS_HELD;
            ack_owed_nxt[line] = 1'b1;
          end
          if (flush_r[line] && (flush_left_nxt[line] == '0)) begin
            state_nxt[line] = (count_nxt[line] != '0) ? LS_ACQ_WAIT : LS_FREE;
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
            data_line_nxt[line] = o_lb_snp_alloc ? i_lb_snp_line : i_lb_wb_line;
          end
          if (copy_done && (copy_line_r == atm_line_t'(line))) begin
            state_nxt[line] = for_snoop_r[line] ? LS_SURRENDER : LS_WRITEBACK;
          end
        end
        LS_SURRENDER: begin
          if (cmd_taken[line]) begin
            state_nxt[line] = (count_r[line] != '0) || enq_here(atm_line_t'(line)) ? LS_ACQ_WAIT :
                LS_FREE;
          end
        end
        LS_WRITEBACK: begin
          if (wb_fire && (wb_line == atm_line_t'(line))) begin
            state_nxt[line] = (count_r[line] != '0) || enq_here(atm_line_t'(line)) ? LS_ACQ_WAIT :
                LS_FREE;
          end
        end
        default: begin
        end
      endcase

      // fill beats
      if (tap && (tap_line == atm_line_t'(line))) begin
        tapped_nxt[line][i_fill.beat] = 1'b1;
        if (i_fill.beat) begin
          poison_nxt[line][2*WORDS_PER_BEAT-1:WORDS_PER_BEAT] = i_fill.poison;
        end else begin
          poison_nxt[line][WORDS_PER_BEAT-1:0] = i_fill.poison;
        end
      end
      if (fill_pop && !s2_valid && (fill_pop_line == atm_line_t'(line))) begin
        beats_in_nxt[line][fill_pop_beat] = 1'b1;
      end

      // timeouts
      if (i_tmo_valid && (i_tmo_line == atm_line_t'(line)) && (state_r[line] == LS_ACQ)) begin
        flush_nxt[line] = 1'b1;
        flush_left_nxt[line] = count_nxt[line];
        beats_in_nxt[line] = '0;
      end
      if (issue && issue_flush && (issue_line == atm_line_t'(line))) begin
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

  function automatic logic enq_here(atm_line_t line);
    return enq && adm_hit && (adm_hit_line == line);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned line = 0; line < L; line++) begin
        state_r[line] <= LS_FREE;
      end
      for_snoop_r <= '0;
      ack_owed_r <= '0;
      flush_r <= '0;
    end else begin
      for (int unsigned line = 0; line < L; line++) begin
        state_r[line] <= state_nxt[line];
        for_snoop_r[line] <= for_snoop_nxt[line];
        ack_owed_r[line] <= ack_owed_nxt[line];
        flush_r[line] <= flush_nxt[line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned line = 0; line < L; line++) begin
      beats_in_r[line] <= beats_in_nxt[line];
      flush_left_r[line] <= flush_left_nxt[line];
      tapped_r[line] <= tapped_nxt[line];
      data_line_r[line] <= data_line_nxt[line];
      poison_r[line] <= poison_nxt[line];
    end
    if (enq && !adm_hit) begin
      granule_r[adm_new_line] <= adm_r_granule;
    end
  end

  // ASSERTIONS
  a_adm_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq |-> adm_slot_valid && (adm_hit || adm_new_valid));

  a_one_line_per_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(adm_hit_vec));

  a_adm_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid |-> i_adm.op == SREQ_ATOMIC);

  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid |-> rsp_push_ready);

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap |-> fill_push_ready);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap |-> state_r[tap_line] == LS_ACQ);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));

  a_acq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_valid && !i_acq_ready |=> o_acq_valid && $stable(
      o_acq
  ));

  a_lb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (state_r[issue_line] == LS_HELD) || flush_r[issue_line]);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(slot_busy_r) == sum_counts());

  function automatic int unsigned sum_counts();
    int unsigned total = 0;
    for (int unsigned line = 0; line < L; line++) begin
      total += 32'(count_r[line]);
    end
    return total;
  endfunction

  a_free_line_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq && !adm_hit |-> count_r[adm_new_line] == '0);

  // COVER POINTS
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

endmodule
