// Line states and queued operations of the atomic unit
package rpf_atm_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned WORD_SEL_W = 2;  // word within a beat
  localparam int unsigned ROW_W = ATM_LINE_W + 1;  // RAM row: line and beat
  localparam int unsigned QCOUNT_W = ATM_SLOT_W + 1;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned FILL_DEPTH = 6;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [QCOUNT_W-1:0] qcount_t;

  typedef enum logic [3:0] {
    LS_FREE = 4'd0,
    LS_ACQ_WAIT = 4'd1,  // acquisition to send
    LS_ACQ = 4'd2,  // acquisition sent, fill awaited
    LS_HELD = 4'd3,
    LS_DRAIN = 4'd4,  // giving up, atomics still in the pipeline
    LS_COPY = 4'd5,  // beats going into a line-buffer line
    LS_SURRENDER = 4'd6,  // data in the line buffer, waiting for the snoop to take it
    LS_WRITEBACK = 4'd7,  // claimed writeback offered to the tracker
    LS_FAR_WAIT = 4'd8,  // far mode, queue head to send
    LS_FAR = 4'd9,  // far mode, queue head at the home
    LS_FAR_DONE = 4'd10,  // far mode, queue head answered, its result in its slot
    LS_FAR_NEXT = 4'd11  // far mode, answered head issued, next head or free line to decide
  } line_state_e;

  typedef struct packed {
    slice_id_t port;
    logic [SLICE_TXN_W-1:0] txn;
    atm_line_t line;
    logic beat;
    logic [WORD_SEL_W-1:0] word;
    logic high;  // 32-bit atomic on the upper half of its word
    atomic_op_e aop;
    atomic_size_e asize;
    logic [OPERAND_W-1:0] operand;
    logic [OPERAND_W-1:0] compare;
    logic operand_poison;
    logic compare_poison;
    fence_stamp_t stamp;
  } atm_op_t;

  // Slot fields kept in flops. The operand and compare value of a slot sit in the operand RAMs.
  typedef struct packed {
    slice_id_t port;
    logic [SLICE_TXN_W-1:0] txn;
    atm_line_t line;
    logic beat;
    logic [WORD_SEL_W-1:0] word;
    logic high;
    atomic_op_e aop;
    atomic_size_e asize;
    logic operand_poison;
    logic compare_poison;
    fence_stamp_t stamp;
  } atm_ctl_t;

  localparam int unsigned RANK_W = ATM_LINE_W;

  typedef logic [RANK_W-1:0] rank_t;

  localparam int unsigned LINE_GROUPS = (NUM_ATM_LINES + 7) / 8;

  // Two or more bits set in a vector of lines or slots, counted in groups of eight, so there is no
  // population count and no carry across the vector.
  function automatic logic two_or_more(logic [NUM_ATM_LINES-1:0] vec);
    logic [LINE_GROUPS*8-1:0] padded;
    logic [  LINE_GROUPS-1:0] group_one;
    logic [              7:0] part;
    logic                     two;
    padded = (LINE_GROUPS * 8)'(vec);
    two = 1'b0;
    for (int unsigned group = 0; group < LINE_GROUPS; group++) begin
      part = padded[group*8+:8];
      group_one[group] = |part;
      two |= |(part & (part - 8'd1));
    end
    return two || (|(group_one & (group_one - 1'b1)));
  endfunction

  function automatic row_t row_of(atm_line_t line, logic beat);
    return {line, beat};
  endfunction

endpackage
