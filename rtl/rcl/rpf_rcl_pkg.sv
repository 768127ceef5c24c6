// Types and constants of the recall engine
package rpf_rcl_pkg;

  // GRANULE STATES OF AN ENTRY
  typedef enum logic [2:0] {
    GR_IDLE   = 3'd0,  // nothing to do: not present, or finished
    GR_PEND   = 3'd1,  // message still to send
    GR_SLICE  = 3'd2,  // message committed, answer awaited
    GR_LATE   = 3'd3,  // message out but the granule is already finished, answer to discard
    GR_CLEAN  = 3'd4,  // clean answer, outcome to issue
    GR_DIRTY  = 3'd5,  // dirty answer in its line, outcome to issue
    GR_UPDATE = 3'd6   // outcome in the pipeline, its command awaited
  } gran_state_e;

  // LINES HELD BY THE RECALL ENGINE
  typedef enum logic [2:0] {
    LN_NONE  = 3'd0,
    LN_WAIT  = 3'd1,  // reserved for a message's data
    LN_DATA  = 3'd2,  // dirty answer written, outcome not yet applied
    LN_CLAIM = 3'd3,  // claimed
    LN_ARM   = 3'd4,  // claim chosen for the tracker, a snoop may still take it
    LN_OFFER = 3'd5,  // claim offered on the tracker channel
    LN_FREE  = 3'd6   // to return to the line buffer
  } line_state_e;

  typedef enum logic [1:0] {
    HO_IDLE  = 2'd0,
    HO_ARM   = 2'd1,
    HO_OFFER = 2'd2
  } handoff_e;

  // SLICE PROTOCOL ERROR CODES
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_UNKNOWN_ID = 16'd7;
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_BAD_STATE = 16'd8;
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_DIRTY_NO_LINE = 16'd10;

  // RECALL TIMEOUTS
  // A port holds at most this many recall messages between the issue stage's commit and the first
  // flit of their answer, fired ones included.
  localparam int unsigned RCL_TIMERS_PER_PORT = 5;
  localparam int unsigned TIMEOUT_FIELD_W = 16;

  typedef enum logic [2:0] {
    TM_FREE         = 3'd0,
    TM_QUEUED       = 3'd1,  // committed, not yet valid at the pins
    TM_RUN          = 3'd2,
    TM_FIRED_PIN    = 3'd3,  // timed out, late answer not yet at the pins
    TM_FIRED_REPORT = 3'd4,  // late answer at the pins, its report to discard
    TM_FIRED_DONE   = 3'd5   // late answer discarded, poisoned data still being written
  } timer_state_e;

endpackage
