// Register map, error sources and event codes of the register file
package rpf_regs_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  // ERROR SOURCES
  // Index into i_err: fabric port, slice crossbar, tracker, snoop engine,
  // recall engine, directory slices 0 to 3, then the fabric port's poison
  // record that goes with a data parity error of the same beat.
  localparam int unsigned ERR_SRC_FABRIC = 0;
  localparam int unsigned ERR_SRC_XBAR = 1;
  localparam int unsigned ERR_SRC_TRACKER = 2;
  localparam int unsigned ERR_SRC_SNOOP = 3;
  localparam int unsigned ERR_SRC_RECALL = 4;
  localparam int unsigned ERR_SRC_DIR = 5;
  localparam int unsigned ERR_SRC_FABRIC_PAIR = ERR_SRC_DIR + NUM_DIR_SLICES;
  localparam int unsigned NUM_ERR_SOURCES = ERR_SRC_FABRIC_PAIR + 1;  // 10

  function automatic logic source_is_dir(int unsigned source);
    return (source >= ERR_SRC_DIR) && (source < ERR_SRC_DIR + NUM_DIR_SLICES);
  endfunction

  // IDENTIFICATION
  localparam logic [31:0] ID_VALUE = 32'h0052_5046;  // "RPF"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic HWCFG_FP_ATOMICS = 1'b1;
  localparam logic [31:0] HWCFG_VALUE = {
    HWCFG_FP_ATOMICS,
    7'(NUM_RECALL),
    8'(NUM_SNP_TRACKERS),
    8'(NUM_TRACKERS),
    4'(NUM_DIR_SLICES),
    4'(NUM_SLICES)
  };

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_HWCFG = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_CONFIG = 12'h020;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h024;
  localparam logic [11:0] REG_TRK_TIMEOUT = 12'h028;
  localparam logic [11:0] REG_SNP_TIMEOUT = 12'h02C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_IRQ_RAW = 12'h048;
  localparam logic [11:0] REG_ERR_INFO = 12'h050;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] REG_ERR_SYNDROME = 12'h05C;
  localparam logic [11:0] REG_CNT_BASE = 12'h080;  // six error counters
  localparam logic [11:0] REG_PERF_BASE = 12'h0A0;  // seven performance counters
  localparam logic [11:0] REG_INJ_CTRL = 12'h0C0;
  localparam logic [11:0] REG_INJ_MASK0 = 12'h0C4;
  localparam logic [11:0] REG_INJ_MASK1 = 12'h0C8;
  localparam logic [11:0] REG_INJ_MASK2 = 12'h0CC;
  localparam logic [11:0] REG_CNT_CTRL = 12'h0FC;

  // RESET VALUES
  localparam logic [7:0] STARVE_LIMIT_RESET = 8'd16;
  localparam logic [23:0] SCRUB_INTERVAL_RESET = 24'd1024;
  localparam logic [15:0] TIMEOUT_RESET = 16'd256;
  localparam logic [9:0] IRQ_ENABLE_RESET = 10'h3DA;

  // COUNTERS
  // Error counters in register order, then performance counters.
  localparam int unsigned NUM_ERR_COUNTERS = 6;
  localparam int unsigned NUM_POISON_SOURCES = 2;  // fabric port, slice crossbar
  localparam int unsigned NUM_PERF_COUNTERS = 7;
  localparam int unsigned CNT_DIR_CE = 0;
  localparam int unsigned CNT_DIR_UE = 1;
  localparam int unsigned CNT_PARITY = 2;
  localparam int unsigned CNT_POISON = 3;
  localparam int unsigned CNT_TIMEOUT = 4;
  localparam int unsigned CNT_PROTOCOL = 5;
  localparam int unsigned PERF_SNP_DIR = 0;
  localparam int unsigned PERF_SNP_FWD = 1;
  localparam int unsigned PERF_RECALL = 2;
  localparam int unsigned PERF_READ = 3;
  localparam int unsigned PERF_WRITEBACK = 4;
  localparam int unsigned PERF_ATOMIC_NEAR = 5;
  localparam int unsigned PERF_ATOMIC_FAR = 6;

  // INTERRUPT BITS
  localparam int unsigned NUM_IRQ = 10;
  localparam int unsigned IRQ_DIR_CE = 0;
  localparam int unsigned IRQ_DIR_UE = 1;
  localparam int unsigned IRQ_UE_DONE = 2;
  localparam int unsigned IRQ_FATAL = 3;
  localparam int unsigned IRQ_DATA_PAR = 4;
  localparam int unsigned IRQ_POISON = 5;
  localparam int unsigned IRQ_TRK_TMO = 6;
  localparam int unsigned IRQ_SNP_TMO = 7;
  localparam int unsigned IRQ_PROTOCOL = 8;
  localparam int unsigned IRQ_UNEXP = 9;

  // ERROR TYPE CODES
  // Codes of the error table. They order the first-error capture.
  localparam logic [3:0] TYPE_HDR_PARITY = 4'd1;
  localparam logic [3:0] TYPE_TAG_FATAL = 4'd2;
  localparam logic [3:0] TYPE_DIR_UE = 4'd3;
  localparam logic [3:0] TYPE_TRK_TIMEOUT = 4'd4;
  localparam logic [3:0] TYPE_SNP_TIMEOUT = 4'd5;
  localparam logic [3:0] TYPE_RCL_TIMEOUT = 4'd6;
  localparam logic [3:0] TYPE_UNEXPECTED = 4'd7;
  localparam logic [3:0] TYPE_PROTOCOL = 4'd8;
  localparam logic [3:0] TYPE_DATA_PARITY = 4'd9;
  localparam logic [3:0] TYPE_POISON = 4'd10;
  localparam logic [3:0] TYPE_DIR_CE = 4'd11;

  function automatic logic [3:0] type_code(err_type_e err, err_unit_e unit);
    case (err)
      ERR_HDR_PARITY: return TYPE_HDR_PARITY;
      ERR_DIR_FATAL: return TYPE_TAG_FATAL;
      ERR_DIR_UE: return TYPE_DIR_UE;
      ERR_TRK_TIMEOUT: return TYPE_TRK_TIMEOUT;
      ERR_SNP_TIMEOUT: return unit == UNIT_RECALL ? TYPE_RCL_TIMEOUT : TYPE_SNP_TIMEOUT;
      ERR_UNKNOWN_ID: return TYPE_UNEXPECTED;
      ERR_PROTOCOL: return TYPE_PROTOCOL;
      ERR_DATA_PARITY: return TYPE_DATA_PARITY;
      ERR_POISON: return TYPE_POISON;
      ERR_DIR_CE: return TYPE_DIR_CE;
      default: return 4'd0;
    endcase
  endfunction

  function automatic logic [NUM_IRQ-1:0] irq_bits(err_type_e err);
    logic [NUM_IRQ-1:0] bits;
    bits = '0;
    case (err)
      ERR_DIR_CE: bits[IRQ_DIR_CE] = 1'b1;
      ERR_DIR_UE: bits[IRQ_DIR_UE] = 1'b1;
      ERR_HDR_PARITY, ERR_DIR_FATAL: bits[IRQ_FATAL] = 1'b1;
      ERR_DATA_PARITY: bits[IRQ_DATA_PAR] = 1'b1;
      ERR_POISON: bits[IRQ_POISON] = 1'b1;
      ERR_TRK_TIMEOUT: bits[IRQ_TRK_TMO] = 1'b1;
      ERR_SNP_TIMEOUT: bits[IRQ_SNP_TMO] = 1'b1;
      ERR_PROTOCOL: bits[IRQ_PROTOCOL] = 1'b1;
      ERR_UNKNOWN_ID: bits[IRQ_UNEXP] = 1'b1;
      default: bits = '0;
    endcase
    return bits;
  endfunction

  // FIRST-ERROR CAPTURE
  typedef struct packed {
    logic [3:0] type_code;
    err_unit_e  unit;
    logic [2:0] instance_id;
  } err_key_t;

  typedef struct packed {
    logic        overflow;
    logic [3:0]  type_code;
    err_unit_e   unit;
    logic [2:0]  instance_id;
    set_t        set;
    way_t        way;
    logic [1:0]  codeword;
    addr_t       addr;
    logic [15:0] syndrome;
  } err_capture_t;

endpackage
