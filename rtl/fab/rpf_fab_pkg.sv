// Types and queue sizes local to the fabric port
package rpf_fab_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // QUEUE DEPTHS
  localparam int unsigned TXRSP_QUEUE_DEPTH = 4;  // forwarded snoop responses and CompAcks
  localparam int unsigned TXDAT_QUEUE_DEPTH = 4;  // granule transfers
  localparam int unsigned RETRY_DEPTH = NUM_TRACKERS;
  localparam int unsigned NUM_PCRD_TYPES = 3;

  // COUNTER WIDTHS
  localparam int unsigned RXSNP_COUNT_W = $clog2(RXSNP_CREDITS + 1);
  localparam int unsigned RXRSP_COUNT_W = $clog2(RXRSP_CREDITS + 1);
  localparam int unsigned RXDAT_COUNT_W = $clog2(RXDAT_CREDITS + 1);
  localparam int unsigned BANK_COUNT_W = TRK_ID_W + 1;

  // Order tags wrap, so they must count past every write transfer and
  // forwarded response that can be in flight at once.
  localparam int unsigned ORDER_W = 4;
  typedef logic [ORDER_W-1:0] order_t;

  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  // Waiting time of a TXRSP flit, as wide as the starvation limit in cfg_t
  typedef logic [7:0] starve_t;

  // ERROR SOURCES
  localparam int unsigned ESRC_SNP_HDR = 0;
  localparam int unsigned ESRC_RSP_HDR = 1;
  localparam int unsigned ESRC_DAT_HDR = 2;
  localparam int unsigned ESRC_DAT_WORD = 3;
  localparam int unsigned ESRC_RSP_ID = 4;
  localparam int unsigned ESRC_DAT_ID = 5;
  localparam int unsigned ESRC_DAT_POISON = 6;
  localparam int unsigned NUM_ERR_SOURCES = 7;
  localparam logic [1:0] POISON_FROM_RXDAT = 2'd0;  // poison syndrome source

  // RX BUFFER ENTRIES
  typedef struct packed {
    frxrsp_op_e op;
    fab_txn_t txn;
    fab_txn_t dbid;
    pcrd_type_e pcrd_type;
    logic [OPERAND_W-1:0] result;
    logic result_poison;
  } rxrsp_entry_t;

  typedef struct packed {
    fab_txn_t txn;
    fab_txn_t dbid;
    gstate_e state;
    logic beat;
    beat_poison_t poison;  // home poison and words with bad parity
    beat_poison_t parity_bad;
  } rxdat_hdr_t;

  typedef struct packed {
    rxdat_hdr_t hdr;
    beat_data_t data;
  } rxdat_entry_t;

  // TX QUEUE ENTRIES
  typedef struct packed {
    logic is_ack;
    fab_txn_t txn;
    gstate_e state;
    trk_id_t entry;  // CompAck: the tracker entry it releases
    order_t order;  // write transfers accepted before this response
  } txrsp_entry_t;

  typedef struct packed {
    logic is_write;
    fab_txn_t txn;  // write data: the DBID
    gstate_e state;
    line_id_t line;
    logic read_line;
    logic data_valid;
    logic poison_all;
    logic free_line;
    order_t order;  // forwarded responses accepted before this transfer
  } txdat_entry_t;

  typedef struct packed {
    logic is_write;
    fab_txn_t txn;
    gstate_e state;
    line_id_t line;
    logic read_line;
    logic data_valid;
    logic poison_all;
    logic free_line;
    logic beat;
  } txdat_beat_t;

  // A TXRSP flit with even parity
  function automatic ftxrsp_t make_txrsp(ftxrsp_op_e op, fab_txn_t txn, gstate_e state);
    ftxrsp_t flit;
    flit.op = op;
    flit.txn = txn;
    flit.state = state;
    flit.parity = 1'b0;
    flit.parity = parity_ftxrsp(flit);
    return flit;
  endfunction

  // An error record raised by the fabric port
  function automatic err_event_t fab_error(err_type_e err, addr_t addr, logic [7:0] syndrome);
    err_event_t record;
    record = '0;
    record.valid = 1'b1;
    record.err = err;
    record.unit = UNIT_FABRIC;
    record.addr = addr;
    record.syndrome = ERR_SYNDROME_W'(syndrome);
    return record;
  endfunction

  // Fabric transaction id of a tracker entry, and back
  function automatic fab_txn_t txn_of_entry(trk_id_t entry);
    return fab_txn_t'(entry);
  endfunction

  function automatic logic txn_is_entry(fab_txn_t txn);
    return txn < fab_txn_t'(NUM_TRACKERS);
  endfunction

  // The upper bits are checked by txn_is_entry where the id comes from the home.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_id_t entry_of_txn(fab_txn_t txn);
    return txn[TRK_ID_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
