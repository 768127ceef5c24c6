// Widths, encodings, channel flits and hash functions seen at the ports of the probe filter
package rpf_pkg;

  // SIZES
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned NUM_DIR_SLICES = 4;
  localparam int unsigned DSLICE_W = 2;

  localparam int unsigned ADDR_W = 48;
  localparam int unsigned GRANULE_OFFSET = 6;
  localparam int unsigned LINE_OFFSET = 7;
  localparam int unsigned REGION_OFFSET = 11;
  localparam int unsigned GRANULE_W = ADDR_W - GRANULE_OFFSET;  // 42
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET;  // 41
  localparam int unsigned REGION_W = ADDR_W - REGION_OFFSET;  // 37
  localparam int unsigned GIDX_W = REGION_OFFSET - GRANULE_OFFSET;  // 5
  localparam int unsigned GRANULES_PER_REGION = 1 << GIDX_W;  // 32

  localparam int unsigned NUM_SETS = 128;
  localparam int unsigned SET_W = 7;
  localparam int unsigned NUM_WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned TAG_W = REGION_W - SET_W;  // 30

  localparam int unsigned DATA_W = 256;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / WORD_W;  // 4
  localparam int unsigned BEATS_PER_GRANULE = 2;

  localparam int unsigned SLICE_TXN_W = 8;
  localparam int unsigned FAB_TXN_W = 8;
  localparam int unsigned SNP_MSG_ID_W = 10;
  localparam int unsigned STREAM_W = 4;
  localparam int unsigned NUM_STREAMS = 16;
  localparam int unsigned PCRD_TYPE_W = 2;
  localparam int unsigned OPERAND_W = 64;

  localparam int unsigned NUM_TRACKERS = 64;
  localparam int unsigned TRK_ID_W = 6;
  localparam int unsigned NUM_WB_RESERVED = 4;
  localparam int unsigned NUM_SNP_TRACKERS = 32;
  localparam int unsigned SNP_ID_W = 5;
  localparam int unsigned NUM_RECALL = 16;
  localparam int unsigned RCL_ID_W = 4;
  localparam int unsigned NUM_LINES = 96;
  localparam int unsigned LINE_ID_W = 7;

  // LINK CREDITS
  localparam int unsigned TX_CREDIT_MAX = 15;
  localparam int unsigned TX_CREDIT_W = 4;
  localparam int unsigned RXSNP_CREDITS = 8;
  localparam int unsigned RXRSP_CREDITS = 16;
  localparam int unsigned RXDAT_CREDITS = 16;

  // ADDRESS TYPES
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [REGION_W-1:0] region_t;
  typedef logic [GIDX_W-1:0] gidx_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SLICE_W-1:0] slice_id_t;
  typedef logic [DSLICE_W-1:0] dslice_id_t;
  typedef logic [DATA_W-1:0] beat_data_t;
  typedef logic [WORDS_PER_BEAT-1:0] beat_poison_t;

  // GRANULE STATE
  // Encoding 2'b11 is never written. A decoded 2'b11 is treated as unique.
  typedef enum logic [1:0] {
    GS_I = 2'b00,
    GS_S = 2'b01,
    GS_U = 2'b10
  } gstate_e;

  // ADDRESS FIELDS
  // Each helper below reads only part of its argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic granule_t granule_of(addr_t addr);
    return addr[ADDR_W-1:GRANULE_OFFSET];
  endfunction

  function automatic region_t region_of_granule(granule_t granule);
    return granule[GRANULE_W-1:GIDX_W];
  endfunction

  function automatic gidx_t gidx_of_granule(granule_t granule);
    return granule[GIDX_W-1:0];
  endfunction

  function automatic set_t set_of_region(region_t region);
    return region[SET_W-1:0];
  endfunction

  function automatic tag_t tag_of_region(region_t region);
    return region[REGION_W-1:SET_W];
  endfunction

  function automatic granule_t granule_join(region_t region, gidx_t gidx);
    return {region, gidx};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // HASHES
  // Directory slice: XOR fold of the region address in 2-bit groups. Any
  // four consecutive aligned regions land on four different slices.
  function automatic dslice_id_t dslice_of_region(region_t region);
    dslice_id_t folded;
    folded = '0;
    for (int unsigned bit_idx = 0; bit_idx < REGION_W; bit_idx++) begin
      folded[bit_idx%DSLICE_W] ^= region[bit_idx];
    end
    return folded;
  endfunction

  function automatic dslice_id_t dslice_of_granule(granule_t granule);
    return dslice_of_region(region_of_granule(granule));
  endfunction

  // L2 slice: XOR fold of the 128-byte line address in 3-bit groups. This
  // must match the GPU's own slice selection.
  function automatic slice_id_t l2_slice_of_line(line_addr_t line);
    slice_id_t folded;
    folded = '0;
    for (int unsigned bit_idx = 0; bit_idx < LINE_ADDR_W; bit_idx++) begin
      folded[bit_idx%SLICE_W] ^= line[bit_idx];
    end
    return folded;
  endfunction

  // The two granules of a line share its slice.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slice_id_t l2_slice_of_granule(granule_t granule);
    return l2_slice_of_line(granule[GRANULE_W-1:1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ATOMICS AND FENCES
  typedef enum logic [3:0] {
    AOP_ADD  = 4'd0,
    AOP_SMIN = 4'd1,
    AOP_SMAX = 4'd2,
    AOP_UMIN = 4'd3,
    AOP_UMAX = 4'd4,
    AOP_AND  = 4'd5,
    AOP_OR   = 4'd6,
    AOP_XOR  = 4'd7,
    AOP_SWAP = 4'd8,
    AOP_CAS  = 4'd9,
    AOP_FADD = 4'd10,
    AOP_FMIN = 4'd11,
    AOP_FMAX = 4'd12
  } atomic_op_e;

  typedef enum logic {
    ASIZE_32 = 1'b0,
    ASIZE_64 = 1'b1
  } atomic_size_e;

  typedef enum logic {
    FENCE_ACQUIRE = 1'b0,
    FENCE_RELEASE = 1'b1
  } fence_kind_e;

  typedef enum logic {
    SCOPE_DEVICE = 1'b0,
    SCOPE_SYSTEM = 1'b1
  } fence_scope_e;

  // SLICE REQUEST CHANNEL (slice to agent)
  typedef enum logic [2:0] {
    SREQ_READ_SHARED = 3'd0,
    SREQ_READ_UNIQUE = 3'd1,
    SREQ_CLEAN_UNIQUE = 3'd2,
    SREQ_WRITEBACK = 3'd3,
    SREQ_EVICT = 3'd4,
    SREQ_ATOMIC = 3'd5,
    SREQ_FENCE = 3'd6
  } sreq_op_e;

  // A writeback is two flits, beat 0 then beat 1, with the same header. An
  // atomic carries its operand in data[63:0] and the compare value in
  // data[127:64].
  typedef struct packed {
    sreq_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    addr_t addr;
    atomic_op_e aop;
    atomic_size_e asize;
    logic [STREAM_W-1:0] stream;
    fence_kind_e fence_kind;
    fence_scope_e fence_scope;
    logic beat;
    beat_poison_t poison;
    beat_data_t data;
  } sreq_t;

  // SLICE RESPONSE CHANNEL (agent to slice)
  typedef enum logic [2:0] {
    SRSP_DATA = 3'd0,  // grant with data, two beats
    SRSP_COMP = 3'd1,  // upgrade granted without data, or Evict done
    SRSP_WB_COMP = 3'd2,
    SRSP_ATOMIC = 3'd3,  // one beat, old value in data[63:0]
    SRSP_FENCE = 3'd4,
    SRSP_ERROR = 3'd5  // protocol error, no state changed
  } srsp_op_e;

  typedef struct packed {
    srsp_op_e op;
    logic [SLICE_TXN_W-1:0] txn;
    gstate_e state;
    logic beat;
    logic last;
    beat_poison_t poison;
    beat_data_t data;
  } srsp_t;

  // SLICE SNOOP CHANNEL (agent to slice)
  typedef enum logic [1:0] {
    SSNP_SHARED = 2'd0,
    SSNP_UNIQUE = 2'd1,
    SSNP_CLEAN_INVALID = 2'd2,
    SSNP_RECALL = 2'd3
  } ssnp_op_e;

  typedef struct packed {
    ssnp_op_e op;
    logic [SNP_MSG_ID_W-1:0] id;
    granule_t granule;
  } ssnp_t;

  // SLICE SNOOP RESPONSE CHANNEL (slice to agent)
  // Without dirty data the answer is one flit. With dirty data it is two,
  // beat 0 then beat 1, with the same header.
  typedef struct packed {
    logic [SNP_MSG_ID_W-1:0] id;
    gstate_e state;  // what the slice keeps, I or S
    logic dirty;
    logic beat;
    beat_poison_t poison;
    beat_data_t data;
  } ssnp_rsp_t;

  // FABRIC TXREQ (agent to home)
  typedef enum logic [2:0] {
    FREQ_READ_SHARED = 3'd0,
    FREQ_READ_UNIQUE = 3'd1,
    FREQ_CLEAN_UNIQUE = 3'd2,
    FREQ_WRITEBACK = 3'd3,
    FREQ_EVICT = 3'd4,
    FREQ_ATOMIC = 3'd5
  } freq_op_e;

  // Credit types used by RetryAck and PCrdGrant.
  typedef enum logic [PCRD_TYPE_W-1:0] {
    PCRD_READ = 2'd0,
    PCRD_WRITE = 2'd1,
    PCRD_ATOMIC = 2'd2
  } pcrd_type_e;

  function automatic pcrd_type_e pcrd_type_of(freq_op_e op);
    case (op)
      FREQ_WRITEBACK, FREQ_EVICT: return PCRD_WRITE;
      FREQ_ATOMIC: return PCRD_ATOMIC;
      default: return PCRD_READ;
    endcase
  endfunction

  typedef struct packed {
    freq_op_e op;
    logic [FAB_TXN_W-1:0] txn;
    addr_t addr;
    logic allow_retry;
    atomic_op_e aop;
    atomic_size_e asize;
    logic [OPERAND_W-1:0] operand;
    logic [OPERAND_W-1:0] compare;
    logic parity;  // even parity over every other field
  } freq_t;

  // FABRIC TXRSP (agent to home)
  typedef enum logic {
    FTXRSP_SNP_RESP = 1'b0,
    FTXRSP_COMP_ACK = 1'b1
  } ftxrsp_op_e;

  typedef struct packed {
    ftxrsp_op_e op;
    logic [FAB_TXN_W-1:0] txn;
    gstate_e state;  // SnpResp: what the agent keeps
    logic parity;
  } ftxrsp_t;

  // FABRIC DATA, TXDAT and RXDAT
  typedef enum logic [1:0] {
    FDAT_SNP_RESP_DATA = 2'd0,  // TXDAT
    FDAT_WRITE_DATA = 2'd1,  // TXDAT
    FDAT_COMP_DATA = 2'd2  // RXDAT
  } fdat_op_e;

  typedef struct packed {
    fdat_op_e op;
    logic [FAB_TXN_W-1:0] txn;
    logic [FAB_TXN_W-1:0] dbid;  // CompData: the home's id for CompAck
    gstate_e state;  // CompData: granted; SnpRespData: what the agent keeps
    logic data_valid;  // 0: write data marked invalid
    logic beat;
    logic hdr_parity;  // even parity over op to poison
    beat_poison_t poison;
    beat_data_t data;
    logic [WORDS_PER_BEAT-1:0] data_parity;  // even parity per 64-bit word
  } fdat_t;

  // FABRIC RXSNP (home to agent)
  typedef enum logic [1:0] {
    FSNP_SHARED = 2'd0,
    FSNP_UNIQUE = 2'd1,
    FSNP_CLEAN_INVALID = 2'd2
  } fsnp_op_e;

  typedef struct packed {
    fsnp_op_e op;
    logic [FAB_TXN_W-1:0] txn;
    granule_t granule;
    logic parity;
  } fsnp_t;

  // FABRIC RXRSP (home to agent)
  typedef enum logic [2:0] {
    FRXRSP_COMP = 3'd0,
    FRXRSP_COMP_FAILED = 3'd1,  // CleanUnique lost its shared copy
    FRXRSP_DBID_RESP = 3'd2,
    FRXRSP_RETRY_ACK = 3'd3,
    FRXRSP_PCRD_GRANT = 3'd4
  } frxrsp_op_e;

  typedef struct packed {
    frxrsp_op_e op;
    logic [FAB_TXN_W-1:0] txn;
    logic [FAB_TXN_W-1:0] dbid;
    pcrd_type_e pcrd_type;
    logic [OPERAND_W-1:0] result;  // Comp of a far atomic: the old value
    logic result_poison;
    logic parity;
  } frxrsp_t;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // PARITY HELPERS
  // Each helper leaves out the parity field itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic parity_freq(freq_t flit);
    return ^(flit[$bits(freq_t)-1:1]);
  endfunction

  function automatic logic parity_ftxrsp(ftxrsp_t flit);
    return ^(flit[$bits(ftxrsp_t)-1:1]);
  endfunction

  function automatic logic parity_fsnp(fsnp_t flit);
    return ^(flit[$bits(fsnp_t)-1:1]);
  endfunction

  function automatic logic parity_frxrsp(frxrsp_t flit);
    return ^(flit[$bits(frxrsp_t)-1:1]);
  endfunction

  function automatic logic parity_fdat_hdr(fdat_t flit);
    return ^{flit.op, flit.txn, flit.dbid, flit.state, flit.data_valid, flit.beat, flit.poison};
  endfunction

  function automatic logic [WORDS_PER_BEAT-1:0] parity_fdat_words(beat_data_t data);
    logic [WORDS_PER_BEAT-1:0] word_parity;
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      word_parity[word] = ^data[word*WORD_W+:WORD_W];
    end
    return word_parity;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
