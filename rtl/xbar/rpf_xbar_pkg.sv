// Types and queue sizes local to the slice crossbar
package rpf_xbar_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // QUEUE DEPTHS
  localparam int unsigned PIN_DEPTH = 2;  // request and snoop-response pin buffers
  localparam int unsigned REQ_QUEUE_DEPTH = 4;
  localparam int unsigned RSP_QUEUE_DEPTH = 4;
  localparam int unsigned SHORT_QUEUE_DEPTH = 2;  // one-flit responses
  localparam int unsigned OUT_DEPTH = 3;  // response beats at the pins
  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned SNP_QUEUE_DEPTH = 4;
  localparam int unsigned RCL_QUEUE_DEPTH = 4;

  // A message goes to a slice only with an answer slot reserved, so the
  // answer buffer of two flits a slot never fills.
  localparam int unsigned ANSWER_SLOTS = 4;
  localparam int unsigned ANSWER_DEPTH = 2 * ANSWER_SLOTS;

  // SLICE PROTOCOL ERROR CODES
  localparam logic [3:0] PCODE_WRONG_PORT = 4'd1;
  localparam logic [3:0] PCODE_RESERVED = 4'd2;
  localparam logic [3:0] PCODE_MISALIGNED = 4'd3;
  localparam logic [3:0] PCODE_WB_BEATS = 4'd4;
  localparam logic [3:0] PCODE_FIFTH_ATOMIC = 4'd5;
  localparam logic [3:0] PCODE_UNKNOWN_ID = 4'd7;
  localparam logic [3:0] PCODE_ANSWER_STATE = 4'd8;
  localparam logic [3:0] PCODE_ANSWER_BEATS = 4'd9;

  // POISON SOURCES
  localparam logic [1:0] POISON_FROM_REQUEST = 2'd2;
  localparam logic [1:0] POISON_FROM_ANSWER = 2'd3;

  // ADMISSION
  typedef enum logic [1:0] {
    DEST_READ = 2'd0,  // tracker, read class
    DEST_WB = 2'd1,  // tracker, writeback class
    DEST_ATOMIC = 2'd2,
    DEST_FENCE = 2'd3
  } adm_dest_e;

  // ATOMICS OUTSTANDING PER PORT
  localparam int unsigned ATOMIC_LIMIT = 4;
  localparam int unsigned ATOMIC_COUNT_W = 3;

  // Atomic and fence admission
  typedef struct packed {
    slice_id_t port;
    sreq_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    addr_t addr;
    atomic_op_e aop;
    atomic_size_e asize;
    logic [STREAM_W-1:0] stream;
    fence_kind_e fence_kind;
    fence_scope_e fence_scope;
    logic [OPERAND_W-1:0] operand;
    logic [OPERAND_W-1:0] compare;
    logic operand_poison;
    logic compare_poison;
    fence_stamp_t stamp;  // writes and releases
  } xbar_adm_t;

  typedef struct packed {
    adm_dest_e dest;
    xbar_adm_t req;
    line_id_t  wb_line;
    rsp_seq_t  rsp_seen;
  } req_entry_t;

  // RESPONSE BEATS
  typedef struct packed {
    trk_rsp_t rsp;
    granule_t granule;
  } rsp_entry_t;

  typedef struct packed {
    srsp_t rsp;
    logic tracked;  // last beat of a tracker response, reported done
    trk_id_t entry;
    logic ordered;  // waits for a message to its granule, and such a message waits for it
    granule_t granule;
  } out_beat_t;

  // OPCODE CLASSES
  function automatic logic op_is_coherent(sreq_op_e op);
    case (op)
      SREQ_READ_SHARED, SREQ_READ_UNIQUE, SREQ_CLEAN_UNIQUE, SREQ_WRITEBACK, SREQ_EVICT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic op_is_known(sreq_op_e op);
    return op <= SREQ_FENCE;
  endfunction

  // Codes above the last floating-point operation are reserved.
  function automatic logic aop_is_known(atomic_op_e aop);
    return aop <= AOP_FMAX;
  endfunction

  function automatic logic atomic_misaligned(atomic_size_e asize, logic [2:0] addr_low);
    return asize == ASIZE_64 ? addr_low != 3'b000 : addr_low[1:0] != 2'b00;
  endfunction

  // Protocol and poison events carry the slice port in the way field.
  function automatic err_event_t port_event(err_type_e err, slice_id_t port, granule_t granule,
                                            logic [7:0] syndrome);
    err_event_t event_out;
    event_out.valid = 1'b1;
    event_out.err = err;
    event_out.unit = UNIT_XBAR;
    event_out.addr = {granule, {GRANULE_OFFSET{1'b0}}};
    event_out.syndrome = ERR_SYNDROME_W'(syndrome);
    event_out.set = '0;
    event_out.way = port;
    return event_out;
  endfunction

  function automatic adm_dest_e dest_of(sreq_op_e op);
    case (op)
      SREQ_WRITEBACK, SREQ_EVICT: return DEST_WB;
      SREQ_ATOMIC: return DEST_ATOMIC;
      SREQ_FENCE: return DEST_FENCE;
      default: return DEST_READ;
    endcase
  endfunction

endpackage
