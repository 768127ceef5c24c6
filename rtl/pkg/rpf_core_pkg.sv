// Channels between the units of the probe filter
package rpf_core_pkg;

  import rpf_pkg::*;

  typedef logic [TRK_ID_W-1:0] trk_id_t;
  typedef logic [SNP_ID_W-1:0] snp_id_t;
  typedef logic [RCL_ID_W-1:0] rcl_id_t;
  typedef logic [LINE_ID_W-1:0] line_id_t;
  typedef logic [SNP_MSG_ID_W-1:0] snp_msg_id_t;
  typedef logic [FAB_TXN_W-1:0] fab_txn_t;

  // A line lookup for a message that has no line answers a line beyond the line buffer.
  localparam line_id_t NO_LINE = '1;

  // Snoop-channel message id: snoop tracker or recall granule
  localparam int unsigned MSG_PAD_W = SNP_MSG_ID_W - 1 - SNP_ID_W;

  function automatic snp_msg_id_t msg_id_of_snoop(snp_id_t snoop);
    return {1'b0, {MSG_PAD_W{1'b0}}, snoop};
  endfunction

  function automatic snp_msg_id_t msg_id_of_recall(rcl_id_t entry, gidx_t gidx);
    return {1'b1, entry, gidx};
  endfunction

  function automatic logic msg_is_recall(snp_msg_id_t id);
    return id[SNP_MSG_ID_W-1];
  endfunction

  // LINE BUFFER
  typedef enum logic [1:0] {
    LCLASS_FILL = 2'd0,
    LCLASS_WB = 2'd1,
    LCLASS_SNOOP = 2'd2,
    LCLASS_RECALL = 2'd3
  } line_class_e;
  localparam int unsigned NUM_LINE_CLASSES = 4;

  // Free ports: 0 xbar, 1 fabric port, 2 tracker, 3 snoop engine, 4 recall engine
  localparam int unsigned LB_FREE_PORTS = 5;
  localparam int unsigned LB_FREE_XBAR = 0;
  localparam int unsigned LB_FREE_FABRIC = 1;
  localparam int unsigned LB_FREE_TRACKER = 2;
  localparam int unsigned LB_FREE_SNOOP = 3;
  localparam int unsigned LB_FREE_RECALL = 4;

  // Write and read ports: 0 fabric port, 1 xbar
  localparam int unsigned LB_PORT_FABRIC = 0;
  localparam int unsigned LB_PORT_XBAR = 1;
  localparam int unsigned LB_PORTS = 2;

  // Reserves
  localparam int unsigned LB_SNOOP_RESERVE = 8;
  localparam int unsigned LB_RECALL_RESERVE = NUM_DIR_SLICES;

  typedef struct packed {
    line_id_t line;
    logic beat;
    beat_poison_t poison;
    beat_data_t data;
  } lb_wr_t;

  typedef struct packed {
    line_id_t line;
    logic beat;
  } lb_rd_t;

  typedef struct packed {
    beat_poison_t poison;
    beat_data_t   data;
  } lb_rdata_t;

  // XBAR TO TRACKER: ADMISSION
  // Tracked responses a port has accepted, counted modulo 256. Two counts of one port never
  // differ by 128 or more (64 entries and 32 response slots), so they compare by difference.
  localparam int unsigned RSP_SEQ_W = 8;

  typedef logic [RSP_SEQ_W-1:0] rsp_seq_t;

  typedef struct packed {
    slice_id_t port;
    sreq_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    granule_t granule;
    line_id_t wb_line;  // WriteBackFull: both beats already written
    rsp_seq_t rsp_seen;  // responses the port had accepted at the request's handshake
  } trk_adm_t;

  // TRACKER TO XBAR: SLICE RESPONSE
  typedef struct packed {
    slice_id_t port;
    trk_id_t entry;
    srsp_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    gstate_e state;
    logic has_data;  // two beats read from line
    logic poison_all;  // timeout: two fully poisoned beats, no line read
    logic free_line;  // xbar frees the line after reading beat 1
    line_id_t line;
  } trk_rsp_t;

  // TRACKER AND FABRIC PORT
  typedef struct packed {
    freq_op_e op;
    trk_id_t entry;
    addr_t addr;
    logic reissue;  // sent after a PCrdGrant named this entry
    atomic_op_e aop;
    atomic_size_e asize;
    logic [OPERAND_W-1:0] operand;
    logic [OPERAND_W-1:0] compare;
  } trk_txreq_t;

  typedef struct packed {
    fab_txn_t dbid;
    line_id_t line;
    logic data_valid;  // 0: beats sent marked invalid, line not read
    logic free_line;
  } fab_wdata_t;

  typedef struct packed {
    frxrsp_op_e op;  // COMP, COMP_FAILED, DBID_RESP or RETRY_ACK
    trk_id_t entry;
    fab_txn_t dbid;
    pcrd_type_e pcrd_type;
    logic [OPERAND_W-1:0] result;
    logic result_poison;
  } trk_rxrsp_t;

  typedef struct packed {
    trk_id_t entry;
    fab_txn_t dbid;
    gstate_e state;
    logic poisoned;  // any word of either beat
  } trk_rxdat_t;

  // SNOOP ENGINE AND FABRIC PORT
  typedef struct packed {
    fsnp_op_e op;
    fab_txn_t txn;
    granule_t granule;
  } snp_req_t;

  typedef struct packed {
    fab_txn_t txn;
    gstate_e state;
    logic from_dir;  // answered from the directory: top TXRSP priority
  } snp_txrsp_t;

  typedef struct packed {
    fab_txn_t txn;
    gstate_e state;
    line_id_t line;
    logic poison_all;  // timeout: poisoned beats, line not read
    logic free_line;
  } snp_txdat_t;

  // SNOOP CHANNEL TO THE SLICES
  typedef struct packed {
    slice_id_t port;
    ssnp_t msg;
  } slice_snp_t;

  typedef struct packed {
    snp_msg_id_t id;
    gstate_e state;
    logic dirty;  // data written to the message's line
    logic poisoned;
  } slice_snp_rsp_t;

  // DIRECTORY SLICE OPERATIONS
  typedef enum logic [3:0] {
    DOP_SNP_LOOKUP = 4'd0,  // snoop engine
    DOP_SNP_OUTCOME = 4'd1,  // snoop engine: slice answer applied
    DOP_CHECK = 4'd2,  // tracker: request at the head of its chain
    DOP_COMPLETE = 4'd3,  // tracker: grant applied, may allocate
    DOP_RCL_OUTCOME = 4'd4,  // recall engine: slice answer applied
    DOP_RCL_RELEASE = 4'd5,  // recall engine: region done
    DOP_SCRUB = 4'd6
  } dir_opc_e;

  typedef enum logic [2:0] {
    DSRC_SNP_LOOKUP = 3'd0,
    DSRC_SNP_UPDATE = 3'd1,
    DSRC_TRK_UPDATE = 3'd2,
    DSRC_RCL_UPDATE = 3'd3,
    DSRC_TRK_CHECK = 3'd4,
    DSRC_RCL_OP = 3'd5,
    DSRC_SCRUB = 3'd6
  } dir_src_e;

  // Request kinds seen by the directory
  typedef enum logic [2:0] {
    DREQ_READ_SHARED = 3'd0,
    DREQ_READ_UNIQUE = 3'd1,
    DREQ_CLEAN_UNIQUE = 3'd2,
    DREQ_WRITEBACK = 3'd3,
    DREQ_EVICT = 3'd4,
    DREQ_ATOMIC_ACQ = 3'd5,
    DREQ_ATOMIC_FAR = 3'd6
  } dir_req_e;

  typedef struct packed {
    dir_opc_e opc;
    granule_t granule;
    logic [7:0] tag;  // source's own id: tracker entry, snoop tracker, recall entry
    dir_req_e req;  // CHECK and COMPLETE
    fsnp_op_e snp_op;  // SNP_LOOKUP
    gstate_e state;  // COMPLETE: granted; outcomes: what the slice keeps
    logic dirty;  // RCL_OUTCOME: dirty data in line
    line_id_t line;  // RCL_OUTCOME
    logic retry;  // SNP_LOOKUP: the snoop looked up before and waited
  } dir_op_t;

  typedef enum logic [3:0] {
    DRES_DONE = 4'd0,  // update applied, or check passed
    DRES_CONVERT = 4'd1,  // CleanUnique must go as ReadUnique
    DRES_ANSWER_DIR = 4'd2,  // snoop: no slice can hold the granule
    DRES_FORWARD = 4'd3,  // snoop: send fwd_op to the owning slice
    DRES_TAKE_DATA = 4'd4,  // snoop: data in line, now owned by the snoop engine
    DRES_WAIT = 4'd5,  // retry later: recall or claim in the way
    DRES_WB_TAKEN = 4'd6,  // writeback: data already taken, complete without sending
    DRES_REPLAY = 4'd7,  // update could not apply, issue again
    DRES_EVICT_DONE = 4'd8,  // clean eviction applied
    DRES_HOLD_RSP = 4'd9  // snoop: a response for the granule not yet accepted by its slice
  } dir_res_e;

  typedef struct packed {
    dir_opc_e opc;
    logic [7:0] tag;
    dir_res_e res;
    gstate_e state;  // granule state seen before the operation
    ssnp_op_e fwd_op;
    line_id_t line;
    logic ue;  // region under uncorrectable-error recovery
  } dir_res_t;

  // TABLE LOOKUPS READ BY THE DIRECTORY SLICES AT P2
  typedef struct packed {
    logic any;  // an entry for this granule exists
    logic wb_claimed;  // WriteBackFull checked, DBIDResp not yet seen
    trk_id_t wb_entry;
    line_id_t wb_line;
    logic wb_unacked;  // claimed writeback past DBIDResp, Comp not yet seen
    logic upgrade_unsent;  // CleanUnique checked but not at the home (Retry held)
    logic upgrade_at_home;
    trk_id_t upgrade_entry;
    logic rsp_unaccepted;  // a slice response not accepted yet, or its CompAck not sent
  } trk_cam_t;

  // One recall entry that covers the granule looked up
  typedef struct packed {
    logic hit;
    rcl_id_t entry;
    gstate_e gstate;
    logic msg_sent;
    logic ue;
  } rcl_hit_t;

  // The combined fields describe the granule. They come from its granule entry when there is
  // one, else from the region entry, whose own copy of such a granule is always I and idle.
  typedef struct packed {
    logic hit;  // region under recall, or a claim on the granule
    rcl_id_t entry;
    gstate_e gstate;  // granule state held by the recall entry
    logic msg_sent;  // recall message committed, outcome not yet applied
    logic claimed;  // recall holds the granule's dirty data
    line_id_t claim_line;
    logic ue;
    logic live;  // a recall entry covers the granule, not only a claim that outlived its entry
    logic orphan;  // the granule's claim, held or leaving, outlived its recall entry
    logic leaving;  // the granule's claim is on its way to the tracker
    rcl_hit_t region;  // region entry
    rcl_hit_t single;  // granule entry
  } rcl_cam_t;

  // Combined fields of a lookup from its two hits and the claim
  function automatic rcl_cam_t rcl_cam_combine(rcl_cam_t cam);
    rcl_cam_t out;
    logic live;
    out = cam;
    live = cam.single.hit || cam.region.hit;
    out.hit = live || cam.claimed || cam.leaving;
    out.live = live;
    if (cam.single.hit) begin
      out.entry = cam.single.entry;
      out.gstate = cam.single.gstate;
      out.msg_sent = cam.single.msg_sent;
      out.ue = cam.single.ue;
    end else if (cam.region.hit) begin
      out.entry = cam.region.entry;
      out.gstate = cam.region.gstate;
      out.msg_sent = cam.region.msg_sent;
      out.ue = cam.region.ue;
    end else begin
      out.entry = '0;
      out.gstate = cam.leaving ? GS_S : GS_I;
      out.msg_sent = cam.leaving;
      out.ue = 1'b0;
    end
    return out;
  endfunction

  // DIRECTORY P3 SIDE EFFECTS
  typedef enum logic [1:0] {
    TCMD_MARK_LOST = 2'd0,  // CleanUnique lost its shared copy
    TCMD_WB_TAKEN = 2'd1,  // a snoop took the writeback's data and line
    TCMD_WB_SUPERSEDED = 2'd2,  // a snoop sent the same data from the slice, line stays
    TCMD_WB_INHERITED = 2'd3  // a recall claim holds the writeback's data and takes its stamp
  } trk_cmd_e;

  typedef struct packed {
    trk_cmd_e cmd;
    trk_id_t  entry;
  } trk_cmd_t;

  typedef struct packed {
    region_t region;
    way_t way;
    logic ue;
    logic single;  // granule entry for gidx alone
    gidx_t gidx;
    logic [2*GRANULES_PER_REGION-1:0] gstates;  // corrected, 2 bits a granule
  } rcl_alloc_t;

  typedef enum logic [2:0] {
    RCMD_GONE_CLEAN = 3'd0,  // granule no longer held, nothing to write back
    RCMD_CLAIM = 3'd1,  // recall keeps the dirty data in its line
    RCMD_CLAIM_BY_WB = 3'd2,  // the slice's own writeback claimed it
    RCMD_DISCARD = 3'd3,  // answer was late, free its line
    RCMD_SET_UNIQUE = 3'd4,  // upgrade completed into the recall entry
    RCMD_TAKEN = 3'd5,  // a snoop took the claimed data and line
    RCMD_RELEASE = 3'd6,
    RCMD_SET_SHARED = 3'd7  // a snoop left the granule S
  } rcl_cmd_e;

  typedef struct packed {
    rcl_cmd_e cmd;
    rcl_id_t  entry;
    granule_t granule;  // TAKEN may name a claim whose entry is released
  } rcl_cmd_t;

  // RECALL ENGINE TO TRACKER: CLAIMED WRITEBACK
  typedef struct packed {
    granule_t granule;
    line_id_t line;
  } rcl_wb_t;

  // CONFIGURATION AND EVENTS
  typedef struct packed {
    logic evict_to_home;
    logic scrub_enable;
    logic [15:0] scrub_interval;
    logic [15:0] trk_timeout;  // units of 16 cycles, 0 disables
    logic [15:0] snp_timeout;  // units of 16 cycles, 0 disables
    logic [7:0] starve_limit;
  } cfg_t;

  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_HDR_PARITY = 4'd1,
    ERR_DATA_PARITY = 4'd2,
    ERR_POISON = 4'd3,
    ERR_DIR_CE = 4'd4,
    ERR_DIR_UE = 4'd5,
    ERR_DIR_FATAL = 4'd6,
    ERR_TRK_TIMEOUT = 4'd7,
    ERR_SNP_TIMEOUT = 4'd8,
    ERR_PROTOCOL = 4'd9,
    ERR_UNKNOWN_ID = 4'd10
  } err_type_e;

  typedef enum logic [3:0] {
    UNIT_FABRIC = 4'd0,
    UNIT_XBAR = 4'd1,
    UNIT_DIR = 4'd2,
    UNIT_TRACKER = 4'd3,
    UNIT_SNOOP = 4'd4,
    UNIT_RECALL = 4'd5,
    UNIT_ATOMIC = 4'd6,
    UNIT_FENCE = 4'd7,
    UNIT_RAS = 4'd8
  } err_unit_e;

  localparam int unsigned ERR_SYNDROME_W = 16;

  typedef struct packed {
    logic valid;
    err_type_e err;
    err_unit_e unit;
    addr_t addr;
    logic [ERR_SYNDROME_W-1:0] syndrome;
    set_t set;
    way_t way;
  } err_event_t;

  typedef struct packed {
    logic valid;
    dslice_id_t dslice;
    set_t set;
    way_t way;
    logic [1:0] tag_copies;  // bit per tag copy, none for the state codeword
    logic [71:0] mask;
  } inj_t;

  // FENCES AND ONE-FLIT RESPONSES
  // Up to four releases of a stream are open beside its current epoch, so
  // epoch numbers modulo eight never alias.
  localparam int unsigned FENCE_EPOCH_W = 3;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [FENCE_EPOCH_W-1:0] epoch;
  } fence_stamp_t;

  typedef struct packed {
    slice_id_t port;
    srsp_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    logic [63:0] data;
    logic poison;
  } srsp_short_t;

  // ATOMIC UNIT
  localparam int unsigned NUM_ATM_LINES = 64;
  localparam int unsigned ATM_LINE_W = 6;
  localparam int unsigned ATM_SLOTS_PER_PORT = 4;
  localparam int unsigned NUM_ATM_SLOTS = NUM_SLICES * ATM_SLOTS_PER_PORT;  // 32
  localparam int unsigned ATM_SLOT_W = 5;

  typedef logic [ATM_LINE_W-1:0] atm_line_t;
  typedef logic [ATM_SLOT_W-1:0] atm_slot_t;

  // Acquisition, a ReadUnique for one line
  typedef struct packed {
    atm_line_t line;
    granule_t  granule;
  } atm_acq_t;

  // Far atomic, sent to the home as FREQ_ATOMIC
  typedef struct packed {
    atm_line_t line;
    addr_t addr;
    atomic_op_e aop;
    atomic_size_e asize;
    logic [OPERAND_W-1:0] operand;
    logic [OPERAND_W-1:0] compare;
  } atm_far_t;

  typedef struct packed {
    atm_line_t line;
    logic [OPERAND_W-1:0] result;
    logic poison;
  } atm_far_comp_t;

  // Lookup read by the directory slices at P2
  typedef struct packed {
    logic held;  // CompData in, line not yet given up
    logic surrendered;  // given up to a snoop, data waits in data_line
    line_id_t data_line;
  } atm_cam_t;

  // P3 side effects on a held line
  typedef enum logic [1:0] {
    ACMD_SNOOP = 2'd0,  // a snoop wants the line: finish, copy out, surrender
    ACMD_TAKEN = 2'd1,  // the snoop took the surrendered data and its line
    ACMD_WRITEBACK = 2'd2  // a slice request needs the granule: write the line back
  } atm_cmd_e;

  typedef struct packed {
    atm_cmd_e cmd;
    granule_t granule;
  } atm_cmd_t;
  localparam int unsigned FENCE_SLOTS = 4;  // fences outstanding per stream
  localparam int unsigned FENCE_SLOT_W = 2;

  // A fence taken at a slice port. Its stamp holds its sequence number in
  // the stream, and a system-scope release names the epoch it closes.
  typedef struct packed {
    fence_stamp_t stamp;
    logic closes;
    logic [FENCE_EPOCH_W-1:0] epoch;
  } fence_open_t;

  // RAS UNIT AND DIRECTORY SLICES
  localparam int unsigned SCRUB_INTERVAL_W = 24;

  typedef struct packed {
    logic [7:0] syndrome_hi;  // tag copy 1 of a fatal tag error
    logic [1:0] codeword;  // 0 state, 1 tag copy 0, 2 tag copy 1
  } err_ext_t;

  typedef struct packed {
    logic scrub_ready;
    logic inj_land;  // the corrupting write is made in this cycle
    set_t ue_lookup_set;
    logic ue_insert;
    region_t ue_insert_region;
    way_t ue_insert_way;
    logic ue_handoff;
    logic ue_release;
    set_t ue_release_set;
    way_t ue_release_way;
  } dir_ras_t;

  typedef struct packed {
    logic scrub_valid;
    set_t scrub_set;
    logic [NUM_WAYS-1:0] ue_known;  // ways of ue_lookup_set already queued
    logic ue_full;
    logic ue_pending;
    region_t ue_pending_region;
    way_t ue_pending_way;
  } ras_dir_t;

  // UNEXPECTED HOME RESPONSES
  typedef enum logic [1:0] {
    RX_CHAN_SNP = 2'd0,
    RX_CHAN_RSP = 2'd1,
    RX_CHAN_DAT = 2'd2
  } rx_chan_e;

  function automatic logic [ERR_SYNDROME_W-1:0] unexpected_syndrome(fab_txn_t txn, logic [2:0] op,
                                                                    rx_chan_e channel);
    return ERR_SYNDROME_W'({channel, 1'b0, op, 8'(txn)});
  endfunction

endpackage
