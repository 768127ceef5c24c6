// Issue, execution pipeline, line RAM and copy engine of the atomic unit
module rpf_atm_pipe
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_atm_pkg::*;
#(
    parameter int unsigned L = NUM_ATM_LINES,
    localparam int unsigned WORDS = BEATS_PER_GRANULE * WORDS_PER_BEAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE
    input  logic      [L-1:0] i_issue_req,
    output logic              o_issue,
    output atm_line_t         o_issue_line,
    input  atm_ctl_t          i_issue_ctl,
    input  logic              i_issue_next_same,  // the next atomic of the line is on this word
    input  logic [OPERAND_W-1:0] i_issue_result,
    input  logic              i_issue_result_poison,
    input  logic              i_issue_flush,
    input  logic              i_issue_far,
    input  logic [OPERAND_W-1:0] i_s1_operand,
    input  logic [OPERAND_W-1:0] i_s1_compare,

    // EXECUTION
    input  logic      [WORDS-1:0] i_poison      [L],
    output atm_op_t               o_s1_op,
    output logic                  o_executed,
    output logic [$clog2(WORDS)-1:0] o_executed_word,
    output logic                  o_executed_poison,

    // RESULTS
    output logic        o_rsp_valid,
    input  logic        i_rsp_ready,
    output srsp_short_t o_rsp,

    // FILLS
    input  logic       i_fill_valid,
    output logic       o_fill_ready,
    input  atm_line_t  i_fill_line,
    input  logic       i_fill_beat,
    input  beat_data_t i_fill_data,
    output logic       o_fill_written,
    output atm_line_t  o_fill_written_line,
    output logic       o_fill_written_beat,

    // COPY ENGINE
    input  logic      [L-1:0] i_draining,
    input  logic      [L-1:0] i_for_snoop,
    input  logic              i_copy_hold,
    output logic              o_copy_start,
    output atm_line_t         o_copy_pick,
    output logic              o_copy_alloc,
    output line_id_t          o_copy_alloc_line,
    output logic              o_copy_done,
    output atm_line_t         o_copy_line,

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

    // FENCES AND EVENTS
    output logic         o_fence_perf_valid,
    output fence_stamp_t o_fence_perf,
    output logic         o_evt_near
);

  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1);

  // ISSUE
  // One atomic a cycle leaves the head of a line. Issue stops while the fill buffer holds a beat,
  // because the fill must find the write port free once the pipeline has drained, and while the
  // copy engine reads the RAM.
  atm_line_t                    issue_line;
  logic                         issue_any;
  logic                         issue;
  // The one-hot grant is not needed, the index is.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [           L-1:0] issue_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [           L-1:0] issue_open;
  logic      [ RSP_COUNT_W-1:0] rsp_count;
  logic      [FILL_COUNT_W-1:0] fill_count;
  logic                         copy_reading;
  logic                         s1_valid;
  logic                         s2_valid;
  logic                         issue_allowed;
  logic                         hold;

  assign issue_allowed = ((rsp_count + RSP_COUNT_W'(s1_valid) + RSP_COUNT_W'(s2_valid))
      < RSP_COUNT_W'(RSP_DEPTH)) && (fill_count == '0) && !copy_reading;

  rpf_rr_arb #(
      .N(L)
  ) u_issue_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (issue_open),
      .i_advance    (issue),
      .o_grant      (issue_grant),
      .o_grant_idx  (issue_line),
      .o_grant_valid(issue_any)
  );

  assign issue = issue_any && issue_allowed;
  assign o_issue = issue;
  assign o_issue_line = issue_line;

  // PIPELINE REGISTERS
  // S1 has the RAM word and runs the ALU, S2 forms the new word, S3 writes it, and S4 remembers
  // the word written last, which a RAM read in the same cycle did not see.
  atm_ctl_t                   s1_ctl;
  atm_op_t                    s1_op;
  logic      [ OPERAND_W-1:0] s1_result;
  logic                       s1_result_poison;
  logic                       s1_flush;
  logic                       s1_far;  // far result from the slot, nothing to write
  logic                       s1_write;
  logic                       s1_fwd2;
  logic                       s1_fwd3;
  logic                       s1_fwd;  // from S2, S3 or the last write
  logic                       s2_write;
  atm_line_t                  s2_line;
  logic                       s2_beat;
  logic      [WORD_SEL_W-1:0] s2_word_sel;
  logic      [ OPERAND_W-1:0] s2_word;
  logic      [ OPERAND_W-1:0] s2_new;
  srsp_short_t                s2_rsp;
  fence_stamp_t               s2_stamp;
  logic                       s3_write;
  atm_line_t                  s3_line;
  logic                       s3_beat;
  logic      [WORD_SEL_W-1:0] s3_word_sel;
  logic      [ OPERAND_W-1:0] s3_word;
  logic      [ OPERAND_W-1:0] s4_word;

  typedef logic [ROW_W+WORD_SEL_W-1:0] word_key_t;

  word_key_t issue_key;
  word_key_t s1_key;
  word_key_t s2_key;
  word_key_t s3_key;

  // The slot's line is the issuing line, which is known earlier.
  assign issue_key = {issue_line, i_issue_ctl.beat, i_issue_ctl.word};
  assign s1_key = {s1_op.line, s1_op.beat, s1_op.word};
  assign s2_key = {s2_line, s2_beat, s2_word_sel};
  assign s3_key = {s3_line, s3_beat, s3_word_sel};
  assign s1_write = s1_valid && !s1_flush && !s1_far;

  // forwarding sources of the issuing atomic
  logic fwd2_nxt;
  logic fwd3_nxt;
  logic fwd4_nxt;

  assign fwd2_nxt = s1_write && (s1_key == issue_key);
  assign fwd3_nxt = s2_write && (s2_key == issue_key);
  assign fwd4_nxt = s3_write && (s3_key == issue_key);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s2_write <= 1'b0;
      s3_write <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s2_write <= s1_write;
      s3_write <= s2_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_ctl <= i_issue_ctl;
      s1_result <= i_issue_result;
      s1_result_poison <= i_issue_result_poison;
      s1_flush <= i_issue_flush;
      s1_far <= i_issue_far;
      s1_fwd2 <= fwd2_nxt;
      s1_fwd3 <= fwd3_nxt;
      s1_fwd <= fwd2_nxt || fwd3_nxt || fwd4_nxt;
    end
    s2_line <= s1_op.line;
    s2_beat <= s1_op.beat;
    s2_word_sel <= s1_op.word;
    s3_line <= s2_line;
    s3_beat <= s2_beat;
    s3_word_sel <= s2_word_sel;
    s3_word <= s2_new;
    s4_word <= s3_word;
  end

  // The operand and compare value come from the queue's RAM, read at issue.
  always_comb begin
    s1_op = '{
        port: s1_ctl.port,
        txn: s1_ctl.txn,
        line: s1_ctl.line,
        beat: s1_ctl.beat,
        word: s1_ctl.word,
        high: s1_ctl.high,
        aop: s1_ctl.aop,
        asize: s1_ctl.asize,
        operand: i_s1_operand,
        compare: i_s1_compare,
        operand_poison: s1_ctl.operand_poison,
        compare_poison: s1_ctl.compare_poison,
        stamp: s1_ctl.stamp
    };
  end

  // WORD HAZARD
  // A float add has its sum only at the end of S2, too late to forward into S1, so the atomic
  // behind it on the same 64-bit word waits a cycle. Its line is masked from the issue choice for
  // that cycle, and other lines take the slot.
  logic hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= issue && (i_issue_ctl.aop == AOP_FADD) && i_issue_next_same;
    end
  end

  assign hold = hold_r && s1_write;
  assign issue_open = i_issue_req & ~(hold ? (L'(1) << s1_op.line) : '0);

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

  assign fill_pop = fill_valid && !s3_write;

  always_comb begin
    ram_we = s3_write || fill_pop;
    ram_waddr = row_of(fill_pop_line, fill_pop_beat);
    ram_wdata = fill_pop_data;
    ram_wmask = '1;
    if (s3_write) begin
      ram_waddr = row_of(s3_line, s3_beat);
      ram_wdata = {WORDS_PER_BEAT{s3_word}};
      ram_wmask = '0;
      ram_wmask[s3_word_sel*WORD_W+:WORD_W] = '1;
    end
    ram_re = issue || copy_reading;
    ram_raddr = copy_reading ? copy_row : row_of(issue_line, i_issue_ctl.beat);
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
  // The youngest writer of the word wins: S2, then S3, then the write of the cycle before.
  logic [    OPERAND_W-1:0] s1_word;
  logic [    OPERAND_W-1:0] s1_old;
  logic [    OPERAND_W-1:0] s1_new;
  logic                     s1_word_poison;
  logic [$clog2(WORDS)-1:0] s1_word_index;

  // The forwarded word is chosen among registers first, so the RAM data passes one multiplexer.
  logic [OPERAND_W-1:0] s1_forward;

  assign s1_forward = s1_fwd2 ? s2_word : s1_fwd3 ? s3_word : s4_word;
  assign s1_word = s1_fwd ? s1_forward : ram_rdata[s1_op.word*WORD_W+:WORD_W];

  assign s1_word_index = {s1_op.beat, s1_op.word};
  assign s1_word_poison = i_poison[s1_op.line][s1_word_index];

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

  // FLOAT ADD
  // The adder's first stage runs in S1 beside the ALU. A float add keeps the old word in S2, and
  // its sum goes into the whole word or into the half the address names.
  localparam int unsigned HALF_W = OPERAND_W / 2;

  logic                 s1_fadd;
  logic                 s2_fadd;
  logic [OPERAND_W-1:0] s2_sum;
  logic                 s2_low_sum;  // low half from the sum
  logic                 s2_high_sum;  // high half from the binary64 sum
  logic                 s2_high_low;  // high half from the binary32 sum

  assign s1_fadd = s1_write && (s1_op.aop == AOP_FADD);

  rpf_atm_fpadd u_fpadd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (s1_fadd),
      .i_double(s1_op.asize == ASIZE_64),
      .i_a     (s1_old),
      .i_b     (s1_op.operand),
      .o_valid (s2_fadd),
      .o_sum   (s2_sum)
  );

  always_ff @(posedge i_clk) begin
    s2_word <= s1_fadd ? s1_word : s1_new;
    s2_low_sum <= s1_fadd && !((s1_op.asize == ASIZE_32) && s1_op.high);
    s2_high_sum <= s1_fadd && (s1_op.asize == ASIZE_64);
    s2_high_low <= s1_fadd && (s1_op.asize == ASIZE_32) && s1_op.high;
  end

  // NEW WORD
  // The sum ends late in S2, so the merge selects come from registers and the sum passes one
  // multiplexer level.
  always_comb begin
    s2_new[HALF_W-1:0] = s2_low_sum ? s2_sum[HALF_W-1:0] : s2_word[HALF_W-1:0];
    s2_new[OPERAND_W-1:HALF_W] = s2_high_sum ? s2_sum[OPERAND_W-1:HALF_W]
        : s2_high_low ? s2_sum[HALF_W-1:0] : s2_word[OPERAND_W-1:HALF_W];
  end

  assign o_s1_op = s1_op;
  assign o_executed = s1_write;
  assign o_executed_word = s1_word_index;
  assign o_executed_poison = s1_word_poison || s1_op.operand_poison
      || ((s1_op.aop == AOP_CAS) && s1_op.compare_poison);

  // RESULTS
  // A result leaves in the cycle its atomic writes, so it never overtakes the write it reports.
  srsp_short_t rsp_push;
  logic        rsp_push_ready;

  always_comb begin
    rsp_push.port = s1_op.port;
    rsp_push.op = SRSP_ATOMIC;
    rsp_push.txn = s1_op.txn;
    rsp_push.data = s1_flush ? '0 : s1_far ? s1_result : s1_old;
    rsp_push.poison = s1_flush || (s1_far ? s1_result_poison : s1_word_poison);
  end

  always_ff @(posedge i_clk) begin
    s2_rsp <= rsp_push;
    s2_stamp <= s1_op.stamp;
  end

  rpf_fifo #(
      .WIDTH($bits(srsp_short_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(s2_valid),
      .o_push_ready(rsp_push_ready),
      .i_push_data (s2_rsp),
      .o_pop_valid (o_rsp_valid),
      .i_pop_ready (i_rsp_ready),
      .o_pop_data  (o_rsp),
      .o_count     (rsp_count)
  );

  // An atomic counts as performed for fences in the cycle of its write, and when its far result
  // or a timeout answers it, at the same stage.
  logic         perf_valid_r;
  fence_stamp_t perf_r;
  logic         evt_near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_valid_r <= 1'b0;
      evt_near_r   <= 1'b0;
    end else begin
      perf_valid_r <= s2_valid;
      evt_near_r   <= s2_write;
    end
  end

  always_ff @(posedge i_clk) begin
    perf_r <= s2_stamp;
  end

  assign o_fence_perf_valid = perf_valid_r;
  assign o_fence_perf = perf_r;
  assign o_evt_near = evt_near_r;

  // FILL BUFFER
  rpf_fifo #(
      .WIDTH(ATM_LINE_W + 1 + DATA_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_fill_valid),
      .o_push_ready(o_fill_ready),
      .i_push_data ({i_fill_line, i_fill_beat, i_fill_data}),
      .o_pop_valid (fill_valid),
      .i_pop_ready (fill_pop),
      .o_pop_data  ({fill_pop_line, fill_pop_beat, fill_pop_data}),
      .o_count     (fill_count)
  );

  assign o_fill_written = fill_pop;
  assign o_fill_written_line = fill_pop_line;
  assign o_fill_written_beat = fill_pop_beat;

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
  atm_line_t           copy_pick;
  logic                copy_pick_valid;
  logic                copy_start;
  logic                copy_alloc;
  logic                copy_snoop;

  // A line drains once no atomic of it is left in S1 to S3, so the read sees every write. A
  // draining line never issues, so the issue choice is left out of this pick.
  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      copy_ready[line] = i_draining[line]
          && !(s1_valid && (s1_op.line == atm_line_t'(line)))
          && !(s2_write && (s2_line == atm_line_t'(line)))
          && !(s3_write && (s3_line == atm_line_t'(line)));
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_copy (
      .i_vec  (copy_ready),
      .o_idx  (copy_pick),
      .o_valid(copy_pick_valid)
  );

  assign copy_start = (copy_state_r == CP_IDLE) && copy_pick_valid && !i_copy_hold;
  assign copy_snoop = i_for_snoop[copy_line_r];
  assign o_lb_snp_alloc = (copy_state_r == CP_ALLOC) && copy_snoop && i_lb_snp_ready;
  assign o_lb_wb_alloc = (copy_state_r == CP_ALLOC) && !copy_snoop && i_lb_wb_ready;
  assign copy_alloc = o_lb_snp_alloc || o_lb_wb_alloc;
  assign copy_reading = (copy_state_r == CP_READ);
  assign copy_row = row_of(copy_line_r, copy_beat_r);
  assign o_lb_wr_valid = (copy_state_r == CP_WRITE);
  assign o_lb_wr.line = copy_lb_line_r;
  assign o_lb_wr.beat = copy_beat_r;
  assign o_lb_wr.data = copy_data_r;
  assign o_lb_wr.poison = copy_beat_r ? i_poison[copy_line_r][2*WORDS_PER_BEAT-1:WORDS_PER_BEAT]
                                      : i_poison[copy_line_r][WORDS_PER_BEAT-1:0];

  assign o_copy_start = copy_start;
  assign o_copy_pick = copy_pick;
  assign o_copy_alloc = copy_alloc;
  assign o_copy_alloc_line = o_lb_snp_alloc ? i_lb_snp_line : i_lb_wb_line;
  assign o_copy_done = o_lb_wr_valid && i_lb_wr_ready && copy_beat_r;
  assign o_copy_line = copy_line_r;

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
      copy_lb_line_r <= o_copy_alloc_line;
    end
    if (copy_state_r == CP_CAPTURE) begin
      copy_data_r <= ram_rdata;
    end
    if (o_lb_wr_valid && i_lb_wr_ready) begin
      copy_beat_r <= 1'b1;
    end
  end

  // ASSERTIONS
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid |-> rsp_push_ready);

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> o_fill_ready);

  a_issue_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> i_issue_ctl.line == issue_line);

  a_drain_no_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !i_draining[issue_line]);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));

  a_lb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

  a_copy_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lb_snp_alloc && o_lb_wb_alloc));

  a_fill_stops_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid |-> !issue);

  a_fill_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid |-> fill_pop != s3_write);

  a_fill_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid |-> ##[0:3] fill_pop);

  logic copy_line_writing;

  assign copy_line_writing = (s1_write && (s1_op.line == copy_line_r))
      || (s2_write && (s2_line == copy_line_r)) || (s3_write && (s3_line == copy_line_r));

  a_copy_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (copy_state_r != CP_IDLE) |-> !copy_line_writing);

  a_word_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !(s1_write && (s1_op.aop == AOP_FADD) && (s1_key == issue_key)));

  a_forward_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid && s1_fwd2 |-> !s2_fadd);

  a_fadd_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_fadd |-> s2_write && (s2_low_sum || s2_high_low));

  a_fadd_merge_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !s2_fadd |-> !s2_low_sum && !s2_high_sum && !s2_high_low);

  a_hold_masks_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold |=> !s1_valid || (s1_op.line != $past(s1_op.line)));

  // COVER POINTS
  c_hold_other_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold && issue);

endmodule
