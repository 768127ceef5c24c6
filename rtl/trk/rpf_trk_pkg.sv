// Entry state and channel views of the request tracker
package rpf_trk_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // SIZES
  localparam int unsigned NUM_READ_MAX = NUM_TRACKERS - NUM_WB_RESERVED;  // 60
  localparam int unsigned COUNT_W = TRK_ID_W + 1;
  localparam int unsigned TICK_W = 4;  // 16-cycle tick for re-checks, also the timeout unit
  localparam int unsigned TIMER_W = 16;  // width of the timeout threshold, in ticks
  localparam int unsigned NUM_RSP_SLOTS = 32;  // responses handed to the crossbar, not accepted
  localparam int unsigned RSP_SLOT_W = 5;

  typedef logic [COUNT_W-1:0] trk_count_t;
  typedef logic [TIMER_W+TICK_W-1:0] trk_wait_t;
  typedef logic [RSP_SLOT_W-1:0] rsp_slot_t;

  // ENTRY KINDS
  typedef enum logic [2:0] {
    KIND_READ_SHARED  = 3'd0,
    KIND_READ_UNIQUE  = 3'd1,
    KIND_CLEAN_UNIQUE = 3'd2,
    KIND_WRITEBACK    = 3'd3,
    KIND_EVICT        = 3'd4,
    KIND_CLAIMED_WB   = 3'd5,
    KIND_ATOMIC_ACQ   = 3'd6,  // atomic unit line: ReadUnique, fill to the unit
    KIND_ATOMIC_FAR   = 3'd7   // far atomic of an atomic unit line, result to the unit
  } trk_kind_e;

  // PHASES
  typedef enum logic [4:0] {
    PH_CHAIN    = 5'd0,   // behind its predecessor, or at the head with a check to issue
    PH_HOLD     = 5'd1,   // check answered wait, checks again on the next tick
    PH_CHECK    = 5'd2,   // check issued
    PH_SEND     = 5'd3,   // request wanted on TXREQ
    PH_TXQ      = 5'd4,   // request in the TXREQ register
    PH_HOME     = 5'd5,   // request accepted, first response awaited
    PH_RETRY    = 5'd6,   // held under Retry
    PH_WDATA    = 5'd7,   // write data wanted
    PH_WDATA_Q  = 5'd8,   // write data in its register
    PH_WCOMP    = 5'd9,   // write data sent, Comp awaited
    PH_UPDATE   = 5'd10,  // completion update wanted
    PH_UPDATING = 5'd11,  // completion update issued
    PH_RESPOND  = 5'd12,  // read or upgrade waits for the slice to accept its response
    PH_ACK      = 5'd13,  // CompAck wanted
    PH_ACK_Q    = 5'd14,  // CompAck in its register
    PH_ACK_OUT  = 5'd15,  // CompAck queued in the fabric port, not yet on the pins
    PH_DONE     = 5'd16   // nothing left at the home
  } trk_phase_e;

  // Slice response, run beside the phase because a timeout answers early
  typedef enum logic [2:0] {
    RSP_NONE   = 3'd0,
    RSP_WANT   = 3'd1,
    RSP_QUEUED = 3'd2,
    RSP_OUT    = 3'd3,
    RSP_DONE   = 3'd4
  } trk_rsp_state_e;

  // ENTRY REGISTERS
  typedef struct packed {
    logic busy;
    trk_kind_e kind;
    slice_id_t port;
    logic [SLICE_TXN_W-1:0] txn;
    granule_t granule;
    dslice_id_t dslice;
    line_id_t line;
    logic has_prev;
    trk_id_t prev;
    logic is_tail;
    trk_phase_e phase;
    trk_rsp_state_e rsp;
    logic lost;  // upgrade lost its shared copy
    logic as_ru;  // upgrade went as ReadUnique
    logic sent;  // a TXREQ flit has left
    logic wb_taken;  // a snoop took the write data and its line
    logic wb_keep_line;  // the snoop sent its own copy, so the line is still ours
    logic timed_out;
    logic giveback;  // Evict or WriteBackFull after a late fill
    logic gb_evict;
    logic reissue;  // next flit spends a credit grant
    logic comp_in;  // Comp came before the write data left
    logic bumped;  // a claimed writeback went ahead during the check
    logic line_free;  // line to return on the tracker's own free port
    logic err_pend;  // timeout to report
    gstate_e granted;
    fab_txn_t dbid;
    trk_wait_t waited;  // cycles spent waiting on the home
    logic beat_in;  // first CompData beat in the line, timer stopped
    logic proto_err;  // second request for the granule from its slice, answered SRSP_ERROR
  } trk_entry_t;

  typedef struct packed {
    trk_kind_e kind;
    slice_id_t port;
    logic [SLICE_TXN_W-1:0] txn;
    granule_t granule;
    dslice_id_t dslice;
    line_id_t line;
    logic has_prev;
    trk_id_t prev;
    logic is_tail;
    logic check_issued;  // check taken straight into its output register
    logic proto_err;
  } trk_alloc_t;

  // CompAck toward the fabric port, which names the entry again when the flit leaves
  typedef struct packed {
    fab_txn_t dbid;
    trk_id_t  entry;
  } trk_ack_t;

  // Issue requests, one bit per output channel
  typedef struct packed {
    logic check;
    logic update;
    logic tx;
    logic rsp;
    logic ack;
    logic wdata;
    logic line_free;
    logic err;
  } trk_want_t;

  // Values derived from the entry registers
  typedef struct packed {
    freq_op_e tx_op;
    dir_req_e dir_req;
    srsp_op_e rsp_op;
    gstate_e rsp_state;
    logic rsp_has_data;
    logic rsp_poison_all;
    logic rsp_free_line;
    logic wdata_valid;
    logic wdata_free;
    logic expect_rxdat;
    logic expect_comp;
    logic expect_comp_failed;
    logic expect_dbid;
    logic expect_retry;
    logic wb_claimed;
    logic wb_unacked;
    logic upgrade_unsent;
    logic upgrade_at_home;
    logic rsp_unaccepted;
    logic read_class;
  } trk_view_t;

  // HELPERS
  function automatic trk_kind_e kind_of_sreq(sreq_op_e op);
    case (op)
      SREQ_READ_SHARED: return KIND_READ_SHARED;
      SREQ_READ_UNIQUE: return KIND_READ_UNIQUE;
      SREQ_CLEAN_UNIQUE: return KIND_CLEAN_UNIQUE;
      SREQ_WRITEBACK: return KIND_WRITEBACK;
      SREQ_ATOMIC: return KIND_ATOMIC_ACQ;
      default: return KIND_EVICT;
    endcase
  endfunction

  function automatic logic sreq_is_read_class(sreq_op_e op);
    return (op == SREQ_READ_SHARED) || (op == SREQ_READ_UNIQUE) || (op == SREQ_CLEAN_UNIQUE)
        || (op == SREQ_ATOMIC);
  endfunction

  function automatic logic kind_is_read_class(trk_kind_e kind);
    return (kind == KIND_READ_SHARED) || (kind == KIND_READ_UNIQUE) || (kind == KIND_CLEAN_UNIQUE)
        || (kind == KIND_ATOMIC_ACQ) || (kind == KIND_ATOMIC_FAR);
  endfunction

  function automatic dir_req_e dreq_of_sreq(sreq_op_e op);
    case (op)
      SREQ_READ_SHARED: return DREQ_READ_SHARED;
      SREQ_READ_UNIQUE: return DREQ_READ_UNIQUE;
      SREQ_CLEAN_UNIQUE: return DREQ_CLEAN_UNIQUE;
      SREQ_WRITEBACK: return DREQ_WRITEBACK;
      SREQ_ATOMIC: return DREQ_ATOMIC_ACQ;
      default: return DREQ_EVICT;
    endcase
  endfunction

  function automatic logic [7:0] tag_of_entry(trk_id_t entry);
    return 8'(entry);
  endfunction

  // SLICE PROTOCOL ERRORS
  localparam int unsigned PROTO_SECOND_REQUEST = 6;

endpackage
