// Admission register, line tags and per-line queues of the atomic unit
module rpf_atm_queue
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_atm_pkg::*;
#(
    parameter int unsigned L = NUM_ATM_LINES,
    parameter int unsigned S = NUM_ATM_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input  logic                    i_adm_valid,
    output logic                    o_adm_ready,
    // Fence fields of the admission are not used by the unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rpf_xbar_pkg::xbar_adm_t i_adm,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_adm_pending,

    // LINES
    input  logic      [L-1:0] i_line_free,
    output logic              o_lines_low,  // fewer than two free lines
    output logic              o_enq,
    output logic              o_enq_new,  // the atomic allocates a free line
    output atm_line_t         o_enq_line,
    output logic      [L-1:0] o_enq_hit,  // the held line the atomic joins, if any
    output atm_line_t         o_new_line,  // the free line a missing atomic takes
    output granule_t          o_granule  [L],
    output qcount_t           o_count    [L],

    // ISSUE
    input  logic                 i_issue,
    input  atm_line_t            i_issue_line,
    output atm_ctl_t             o_issue_ctl,
    output logic                 o_issue_next_same,  // the issued slot's successor is on its word
    output logic [OPERAND_W-1:0] o_issue_result,
    output logic                 o_issue_result_poison,
    output logic [OPERAND_W-1:0] o_s1_operand,  // the issued slot, a cycle after issue
    output logic [OPERAND_W-1:0] o_s1_compare,

    // FAR ATOMICS
    input  atm_line_t     i_pick_line,
    output logic          o_pick_poisoned,
    input  atm_line_t     i_lookup_line,  // line of the far flit in the TXREQ register
    output atm_far_t      o_lookup,
    input  logic          i_comp_valid,
    input  atm_far_comp_t i_comp,
    input  logic          i_tmo_valid,
    input  atm_line_t     i_tmo_line,
    input  logic          i_skip_valid
);

  // ADMISSION REGISTER
  // The atomic is registered before its line search, so ready counts the one in the register.
  logic                       adm_r_valid;
  // The line field of the admission register is filled in from the line search.
  /* verilator lint_off UNUSEDSIGNAL */
  atm_op_t                    adm_r;
  /* verilator lint_on UNUSEDSIGNAL */
  granule_t                   adm_r_granule;
  logic                       adm_fire;
  logic                       active_r;

  // No atomic is taken in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // ROOM
  // Ready needs one free line and slot, or two while an atomic waits in the register. The
  // crossbar's admission choice follows this ready, so lines and slots are counted in groups
  // without a population count.
  logic [S-1:0] slot_busy_r;
  logic [S-1:0] free_slots;
  logic         lines_one;
  logic         lines_two;
  logic         slots_one;
  logic         slots_two;

  assign free_slots = ~slot_busy_r;
  assign lines_one = |i_line_free;
  assign lines_two = two_or_more(i_line_free);
  assign slots_one = |free_slots;
  assign slots_two = two_or_more(NUM_ATM_LINES'(free_slots));

  assign o_lines_low = !lines_two;
  assign o_adm_ready = active_r && (adm_r_valid ? (lines_two && slots_two)
                                                : (lines_one && slots_one));
  assign adm_fire = i_adm_valid && o_adm_ready;
  assign o_adm_pending = adm_r_valid;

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
  granule_t          granule_r     [L];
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
      adm_hit_vec[line] = !i_line_free[line] && (granule_r[line] == adm_r_granule);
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
      .i_vec  (i_line_free),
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

  always_ff @(posedge i_clk) begin
    if (enq && !adm_hit) begin
      granule_r[adm_new_line] <= adm_r_granule;
    end
  end

  assign o_enq = enq;
  assign o_enq_new = enq && !adm_hit;
  assign o_enq_line = adm_line;
  assign o_new_line = adm_new_line;
  assign o_enq_hit = enq ? adm_hit_vec : '0;
  assign o_granule = granule_r;

  // QUEUES
  // A line's queue is a list of slots from head to tail. An atomic joins at the tail in the
  // cycle after its admission, and the head leaves at issue.
  qcount_t           count_r       [L];
  atm_slot_t         head_r        [L];
  atm_slot_t         tail_r        [L];
  atm_ctl_t          slot_ctl_r    [S];
  atm_slot_t         slot_next_r   [S];
  qcount_t           count_nxt     [L];
  atm_slot_t         head_nxt      [L];
  atm_slot_t         tail_nxt      [L];
  logic      [S-1:0] slot_busy_nxt;
  atm_slot_t         issue_slot;

  assign issue_slot = head_r[i_issue_line];
  assign o_issue_ctl = slot_ctl_r[issue_slot];

  // The issue choice arrives late, so each line decides from its own count whether the atomic
  // that joins it becomes the head.
  logic      [L-1:0] issued;
  logic      [L-1:0] joins;
  atm_slot_t         issue_successor;

  assign issue_successor = slot_next_r[issue_slot];

  always_comb begin
    slot_busy_nxt = slot_busy_r;
    if (i_issue) begin
      slot_busy_nxt[issue_slot] = 1'b0;
    end
    if (enq) begin
      slot_busy_nxt[adm_slot] = 1'b1;
    end

    for (int unsigned line = 0; line < L; line++) begin
      issued[line] = i_issue && (i_issue_line == atm_line_t'(line));
      joins[line] = enq && (adm_hit ? adm_hit_vec[line] : (adm_new_line == atm_line_t'(line)));
      count_nxt[line] = count_r[line] - qcount_t'(issued[line]) + qcount_t'(joins[line]);
      head_nxt[line] = head_r[line];
      tail_nxt[line] = tail_r[line];
      if (issued[line]) begin
        head_nxt[line] = issue_successor;
      end
      if (joins[line]) begin
        tail_nxt[line] = adm_slot;
        if (issued[line] ? (count_r[line] == QCOUNT_W'(1)) : (count_r[line] == '0)) begin
          head_nxt[line] = adm_slot;
        end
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

  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned line = 0; line < L; line++) begin
      head_r[line] <= head_nxt[line];
      tail_r[line] <= tail_nxt[line];
    end
    if (enq) begin
      slot_ctl_r[adm_slot] <= '{
          port: adm_r.port,
          txn: adm_r.txn,
          line: adm_line,
          beat: adm_r.beat,
          word: adm_r.word,
          high: adm_r.high,
          aop: adm_r.aop,
          asize: adm_r.asize,
          operand_poison: adm_r.operand_poison,
          compare_poison: adm_r.compare_poison,
          stamp: adm_r.stamp
      };
      if (count_r[adm_line] != '0) begin
        slot_next_r[tail_r[adm_line]] <= adm_slot;
      end
    end
  end

  // SAME-WORD SUCCESSORS
  // A slot records whether the atomic queued behind it works on the same 64-bit word, so the
  // pipeline learns at issue whether the next head must wait behind a float add. An atomic that
  // joins behind a single queued atomic issued in the same cycle is compared with it directly.
  typedef logic [WORD_SEL_W:0] word_pos_t;  // beat and word

  word_pos_t         tail_pos_r    [L];
  logic      [S-1:0] next_same_r;
  word_pos_t         adm_pos;
  logic      [L-1:0] tail_same;
  logic      [L-1:0] joins_as_next;
  logic              adm_same;

  assign adm_pos = {adm_r.beat, adm_r.word};

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      tail_same[line] = (tail_pos_r[line] == adm_pos);
      joins_as_next[line] = joins[line] && (count_r[line] == QCOUNT_W'(1));
    end
  end

  assign adm_same = |(adm_hit_vec & tail_same);

  always_ff @(posedge i_clk) begin
    for (int unsigned line = 0; line < L; line++) begin
      if (joins[line]) begin
        tail_pos_r[line] <= adm_pos;
      end
    end
    if (enq) begin
      next_same_r[adm_slot] <= 1'b0;
      if (count_r[adm_line] != '0) begin
        next_same_r[tail_r[adm_line]] <= adm_same;
      end
    end
  end

  assign o_issue_next_same = next_same_r[issue_slot] || (joins_as_next[i_issue_line] && adm_same);

  // OPERAND RAMS
  // Operand and compare value are written once, at the enqueue, and read at issue and by the far
  // lookup. Each reader has its own copy, so neither waits for the other.
  typedef logic [2*OPERAND_W-1:0] operands_t;

  operands_t adm_operands;
  operands_t issue_operands;
  operands_t far_operands;
  atm_slot_t lookup_slot;

  assign adm_operands = {adm_r.compare, adm_r.operand};
  assign lookup_slot  = head_r[i_lookup_line];

  rpf_ram_1r1w #(
      .DEPTH(S),
      .WIDTH(2 * OPERAND_W)
  ) u_issue_ram (
      .i_clk  (i_clk),
      .i_we   (enq),
      .i_waddr(adm_slot),
      .i_wdata(adm_operands),
      .i_wmask('1),
      .i_re   (i_issue),
      .i_raddr(issue_slot),
      .o_rdata(issue_operands)
  );

  rpf_ram_1r1w #(
      .DEPTH(S),
      .WIDTH(2 * OPERAND_W)
  ) u_far_ram (
      .i_clk  (i_clk),
      .i_we   (enq),
      .i_waddr(adm_slot),
      .i_wdata(adm_operands),
      .i_wmask('1),
      .i_re   (1'b1),
      .i_raddr(lookup_slot),
      .o_rdata(far_operands)
  );

  assign o_s1_operand = issue_operands[OPERAND_W-1:0];
  assign o_s1_compare = issue_operands[2*OPERAND_W-1:OPERAND_W];

  // FAR RESULTS
  // The home's old value, or zero with poison for a timed-out or skipped head, waits here until
  // the head passes through S1.
  logic [OPERAND_W-1:0] result_r       [S];
  logic [        S-1:0] result_poison_r;

  always_ff @(posedge i_clk) begin
    if (i_comp_valid) begin
      result_r[head_r[i_comp.line]] <= i_comp.result;
      result_poison_r[head_r[i_comp.line]] <= i_comp.poison;
    end
    if (i_tmo_valid) begin
      result_r[head_r[i_tmo_line]] <= '0;
      result_poison_r[head_r[i_tmo_line]] <= 1'b1;
    end
    if (i_skip_valid) begin
      result_r[head_r[i_pick_line]] <= '0;
      result_poison_r[head_r[i_pick_line]] <= 1'b1;
    end
  end

  assign o_issue_result = result_r[issue_slot];
  assign o_issue_result_poison = result_poison_r[issue_slot];

  // FAR FIELDS
  atm_slot_t pick_head;

  assign pick_head = head_r[i_pick_line];
  assign o_pick_poisoned = slot_ctl_r[pick_head].operand_poison
      || slot_ctl_r[pick_head].compare_poison;

  // The lookup is registered, so its fields follow the line by a cycle. The head of a far line
  // stays in its slot until its result is returned, so every send of the flit reads the same fields.
  atm_line_t lookup_line_r;
  granule_t  lookup_granule_r;
  // The port, txn, poison and stamp of the head stay in the unit.
  /* verilator lint_off UNUSEDSIGNAL */
  atm_ctl_t  lookup_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    lookup_line_r <= i_lookup_line;
    lookup_granule_r <= granule_r[i_lookup_line];
    lookup_ctl_r <= slot_ctl_r[lookup_slot];
  end

  always_comb begin
    logic [OPERAND_W-1:0] mask;
    mask = (lookup_ctl_r.asize == ASIZE_64) ? '1 : OPERAND_W'({32{1'b1}});
    o_lookup.line = lookup_line_r;
    o_lookup.addr = {
      lookup_granule_r, lookup_ctl_r.beat, lookup_ctl_r.word, lookup_ctl_r.high, 2'b00
    };
    o_lookup.aop = lookup_ctl_r.aop;
    o_lookup.asize = lookup_ctl_r.asize;
    o_lookup.operand = far_operands[OPERAND_W-1:0] & mask;
    o_lookup.compare = '0;
    if (lookup_ctl_r.aop == AOP_CAS) begin
      o_lookup.compare = far_operands[2*OPERAND_W-1:OPERAND_W] & mask;
    end
  end

  // ASSERTIONS
  a_adm_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq |-> adm_slot_valid && (adm_hit || adm_new_valid));

  a_one_line_per_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(adm_hit_vec));

  a_two_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lines_two == ($countones(i_line_free) >= 2) && slots_two == ($countones(free_slots) >= 2));

  a_adm_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid |-> i_adm.op == SREQ_ATOMIC);

  a_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (count_r[i_issue_line] != '0) && slot_busy_r[issue_slot]);

  a_free_line_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq && !adm_hit |-> count_r[adm_new_line] == '0);

  a_far_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_comp_valid && i_tmo_valid && (i_comp.line == i_tmo_line))
    && !(i_skip_valid && i_comp_valid && (i_comp.line == i_pick_line))
    && !(i_skip_valid && i_tmo_valid && (i_tmo_line == i_pick_line)));

  a_next_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue && (count_r[i_issue_line] > QCOUNT_W'(1)) |-> next_same_r[issue_slot] == (
      {slot_ctl_r[issue_successor].beat, slot_ctl_r[issue_successor].word}
      == {o_issue_ctl.beat, o_issue_ctl.word}));

  a_next_same_joiner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue && (count_r[i_issue_line] == QCOUNT_W'(1)) && joins[i_issue_line]
    |-> o_issue_next_same == (adm_pos == {o_issue_ctl.beat, o_issue_ctl.word}));

`ifndef SYNTHESIS
  int unsigned queued_total;

  always_comb begin
    queued_total = 0;
    for (int unsigned line = 0; line < L; line++) begin
      queued_total += 32'(count_r[line]);
    end
  end

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(slot_busy_r) == queued_total);
`endif

endmodule
