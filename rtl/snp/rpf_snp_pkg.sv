// Types and constants of the snoop engine
package rpf_snp_pkg;

  // TRACKER STATES
  typedef enum logic [3:0] {
    SNP_FREE    = 4'd0,
    SNP_QUEUED  = 4'd1,  // lookup waiting for its directory slice
    SNP_LOOKUP  = 4'd2,  // lookup in the pipeline
    SNP_RETRY   = 4'd3,  // a recall holds the granule, lookup again later
    SNP_LINE    = 4'd4,  // forward waiting for a snoop line
    SNP_SEND    = 4'd5,  // message waiting for the snoop channel
    SNP_SLICE   = 4'd6,  // message at the slice
    SNP_OUTCOME = 4'd7,  // outcome waiting for its directory slice
    SNP_UPDATE  = 4'd8,  // outcome in the pipeline
    SNP_DRAIN   = 4'd9   // answer or line return still to go
  } snp_state_e;

  // TIMING
  localparam int unsigned RETRY_DELAY = 16;  // cycles between lookups of a snoop held by a recall
  localparam int unsigned RETRY_W = 5;
  localparam int unsigned TICK_W = 4;  // timeouts count ticks of 16 cycles
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned OWED_W = 3;

  // SLICE PROTOCOL ERROR CODES
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_UNKNOWN_ID = 16'd7;
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_BAD_STATE = 16'd8;
  localparam logic [rpf_core_pkg::ERR_SYNDROME_W-1:0] PROTO_DIRTY_NO_LINE = 16'd10;

endpackage
