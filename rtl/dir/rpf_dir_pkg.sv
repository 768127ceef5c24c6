// Row layout, stage records and helpers of the directory slice
package rpf_dir_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // ROW LAYOUT
  // A way is the state codeword, then tag copy 0, then tag copy 1. Every codeword keeps its data in
  // the low bits, so the present-granule count and the valid bit can be read from raw data.
  localparam int unsigned STATE_DATA_W = 2 * GRANULES_PER_REGION;  // 64
  localparam int unsigned STATE_CODE_W = 72;
  localparam int unsigned STATE_CHECK_W = STATE_CODE_W - STATE_DATA_W;  // 8
  localparam int unsigned TAG_DATA_W = TAG_W + 1;  // tag and valid
  localparam int unsigned TAG_CODE_W = 38;
  localparam int unsigned TAG_CHECK_W = TAG_CODE_W - TAG_DATA_W;  // 7
  localparam int unsigned WAY_CODE_W = STATE_CODE_W + 2 * TAG_CODE_W;  // 148
  localparam int unsigned ROW_W = NUM_WAYS * WAY_CODE_W;  // 1184
  localparam int unsigned STATE_LSB = 0;
  localparam int unsigned TAG0_LSB = STATE_CODE_W;
  localparam int unsigned TAG1_LSB = STATE_CODE_W + TAG_CODE_W;
  localparam int unsigned VALID_BIT = TAG_W;  // inside the tag data

  // SIZES
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned KEY_W = COUNT_W + 1;
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned NUM_WAITERS = 6;  // non-snoop sources with a starvation counter
  localparam int unsigned STARVE_W = 8;
  localparam int unsigned SYNDROME_W = 16;

  typedef logic [STATE_DATA_W-1:0] gvec_t;  // 2 bits a granule
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WAY_CODE_W-1:0] way_code_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [SYNDROME_W-1:0] syndrome_t;

  // Waiter index: the three update sources, then check, recall op and scrub
  localparam int unsigned WAIT_SNP_UPDATE = 0;
  localparam int unsigned WAIT_TRK_UPDATE = 1;
  localparam int unsigned WAIT_RCL_UPDATE = 2;
  localparam int unsigned WAIT_TRK_CHECK = 3;
  localparam int unsigned WAIT_RCL_OP = 4;
  localparam int unsigned WAIT_SCRUB = 5;

  // DECODED WAY
  typedef struct packed {
    logic  valid;
    tag_t  tag;
    gvec_t gstates;
  } dir_entry_t;

  // STAGE RECORD
  typedef struct packed {
    logic     valid;
    dir_src_e src;
    dir_op_t  op;
  } stage_t;

  // A write of the directory row: ways and codewords as sent to the RAM
  typedef struct packed {
    logic      valid;
    set_t      set;
    way_mask_t ways;
    row_t      data;
  } row_write_t;

  // LOOKUP RESULT OF P2
  typedef struct packed {
    dir_entry_t [NUM_WAYS-1:0] entries;          // corrected, newer writes merged
    count_t [NUM_WAYS-1:0]     counts;           // from raw data, write of P3 substituted
    way_mask_t                 hit;
    way_mask_t                 ue;               // valid way with an uncorrectable state codeword
    way_mask_t                 ce;               // way to correct and write back
    gstate_e [NUM_WAYS-1:0]    gs;               // each way's state of the op's granule
    way_mask_t                 others;           // ways with another granule present
    way_t                      victim;
    logic                      corrected_ahead;  // P3 ahead rewrote ways of this set
    trk_cam_t                  trk;
    rcl_cam_t                  rcl;
    logic                      rcl_fresh;        // recall entry allocated by P3 ahead, id unknown
    atm_cam_t                  atm;
    logic                      snp_fwd;          // a snoop of the granule may reach the slice
  } lookup_t;

  // DECISION OF P3
  typedef enum logic [1:0] {
    WR_NONE  = 2'd0,
    WR_STATE = 2'd1,  // new granule state in the hit way
    WR_ALLOC = 2'd2,  // victim way reused for the region
    WR_CLEAR = 2'd3   // uncorrectable way rewritten invalid
  } write_kind_e;

  // The planned fields assume a free recall slot and never depend on i_rcl_slot_avail. When the
  // slot is missing, slot_wait is set and write, touch and alloc_valid fall back to none.
  typedef struct packed {
    dir_res_t    res;
    write_kind_e write;
    write_kind_e planned_write;
    way_t        target;
    dir_entry_t  target_entry;
    count_t      target_count;
    logic        touch;
    logic        planned_touch;
    logic        trk_cmd_valid;
    trk_cmd_t    trk_cmd;
    logic        alloc_valid;
    logic        planned_alloc;
    logic        slot_wait;
    rcl_alloc_t  alloc;
    logic        rcl_cmd_valid;
    rcl_cmd_t    rcl_cmd;
    logic        atm_cmd_valid;
    atm_cmd_t    atm_cmd;
  } decision_t;

  // GRANULE STATE HELPERS
  function automatic gstate_e gstate_at(gvec_t gstates, gidx_t gidx);
    logic [1:0] field;
    field = gstates[2*gidx+:2];
    // The unused encoding counts as unique.
    return (field == 2'b11) ? GS_U : gstate_e'(field);
  endfunction

  function automatic gvec_t gstate_set(gvec_t gstates, gidx_t gidx, gstate_e state);
    gvec_t result;
    result = gstates;
    result[2*gidx+:2] = state;
    return result;
  endfunction

  function automatic count_t count_present(gvec_t gstates);
    count_t count;
    count = '0;
    for (int unsigned granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      count += count_t'(|gstates[2*granule+:2]);
    end
    return count;
  endfunction

  function automatic gvec_t all_unique();
    gvec_t gstates;
    for (int unsigned granule = 0; granule < GRANULES_PER_REGION; granule++) begin
      gstates[2*granule+:2] = GS_U;
    end
    return gstates;
  endfunction

  // PSEUDO-LRU
  // Node 0 is the root, nodes 1 and 2 split ways 0-3 and 4-7, nodes 3 to 6 split the pairs. A node
  // bit of 0 points the victim walk to its lower half. A touch points every node on the path away
  // from the way.
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t result;
    result = bits;
    result[0] = ~way[2];
    result[1+way[2]] = ~way[1];
    result[3+way[2:1]] = ~way[0];
    return result;
  endfunction

  // REGIONS
  function automatic region_t region_join(tag_t tag, set_t set);
    return {tag, set};
  endfunction

  function automatic ssnp_op_e slice_snoop_of(fsnp_op_e op);
    case (op)
      FSNP_UNIQUE: return SSNP_UNIQUE;
      FSNP_CLEAN_INVALID: return SSNP_CLEAN_INVALID;
      default: return SSNP_SHARED;
    endcase
  endfunction

endpackage
