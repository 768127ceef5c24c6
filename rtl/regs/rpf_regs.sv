// APB4 register file with error capture, counters and injection
module rpf_regs
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_regs_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // APB4 completer
    input  logic                                i_psel,
    input  logic                                i_penable,
    input  logic                                i_pwrite,
    input  logic       [        APB_ADDR_W-1:0] i_paddr,
    input  logic       [        APB_DATA_W-1:0] i_pwdata,
    input  logic       [      APB_DATA_W/8-1:0] i_pstrb,
    // Every access type is served alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [                   2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                o_pready,
    output logic       [        APB_DATA_W-1:0] o_prdata,
    output logic                                o_pslverr,
    output logic                                o_irq,
    // block state
    input  logic                                i_init_done,
    output cfg_t                                o_cfg,
    output logic       [  SCRUB_INTERVAL_W-1:0] o_scrub_interval,
    output inj_t                                o_inj,
    input  logic                                i_inj_done,
    input  logic                                i_ue_busy,
    input  logic                                i_ue_done,
    // error events and counter pulses
    input  err_event_t [   NUM_ERR_SOURCES-1:0] i_err,
    input  err_ext_t   [    NUM_DIR_SLICES-1:0] i_err_ext,
    input  logic       [    NUM_DIR_SLICES-1:0] i_evt_dir_ce,
    input  logic       [    NUM_DIR_SLICES-1:0] i_evt_dir_ue,
    input  logic                                i_evt_parity,
    input  logic       [NUM_POISON_SOURCES-1:0] i_evt_poison,
    input  logic                                i_evt_dir_answered,
    input  logic                                i_evt_forwarded,
    input  logic                                i_evt_recall,
    input  logic                                i_evt_read,
    input  logic                                i_evt_writeback,
    input  logic                                i_evt_atomic_near,
    input  logic                                i_evt_atomic_far
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned STEP_W = 4;  // four slices in one cycle, each with a fatal tag too
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // APB TIMING
  // A transfer completes in its first access cycle once initialisation is
  // done. Read data and the decode are registered from the cycle before.
  logic                  access;
  logic                  write_cycle;
  logic [APB_DATA_W-1:0] byte_mask;
  logic [   NUM_IRQ-1:0] write_ones;  // written 1 bits on enabled lanes
  logic [APB_DATA_W-1:0] read_value;
  logic                  mapped;
  logic [APB_DATA_W-1:0] rdata_r;
  logic                  mapped_r;

  assign access = i_psel && i_penable;
  assign o_pready = access && i_init_done;
  assign o_prdata = o_pready ? rdata_r : '0;
  assign o_pslverr = o_pready && !mapped_r;
  assign write_cycle = o_pready && i_pwrite && mapped;

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_lane
    assign byte_mask[lane*8+:8] = {8{i_pstrb[lane]}};
  end

  assign write_ones = i_pwdata[NUM_IRQ-1:0] & byte_mask[NUM_IRQ-1:0];

  // Merge the write data into a register value on the enabled lanes.
  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value,
                                                  logic [APB_DATA_W-1:0] new_value,
                                                  logic [APB_DATA_W-1:0] lanes);
    return (old_value & ~lanes) | (new_value & lanes);
  endfunction

  // DECODE
  logic sel_config;
  logic sel_scrub;
  logic sel_trk_timeout;
  logic sel_snp_timeout;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_err_info;
  logic sel_inj_ctrl;
  logic sel_inj_mask0;
  logic sel_inj_mask1;
  logic sel_inj_mask2;
  logic sel_cnt_ctrl;

  assign sel_config = write_cycle && i_paddr == REG_CONFIG;
  assign sel_scrub = write_cycle && i_paddr == REG_SCRUB_INTERVAL;
  assign sel_trk_timeout = write_cycle && i_paddr == REG_TRK_TIMEOUT;
  assign sel_snp_timeout = write_cycle && i_paddr == REG_SNP_TIMEOUT;
  assign sel_irq_status = write_cycle && i_paddr == REG_IRQ_STATUS;
  assign sel_irq_enable = write_cycle && i_paddr == REG_IRQ_ENABLE;
  assign sel_err_info = write_cycle && i_paddr == REG_ERR_INFO;
  assign sel_inj_ctrl = write_cycle && i_paddr == REG_INJ_CTRL;
  assign sel_inj_mask0 = write_cycle && i_paddr == REG_INJ_MASK0;
  assign sel_inj_mask1 = write_cycle && i_paddr == REG_INJ_MASK1;
  assign sel_inj_mask2 = write_cycle && i_paddr == REG_INJ_MASK2;

  // The counter clear decodes the address of the setup phase, which APB holds into the access
  // phase. The clear selects every counter bit, and the late address would not reach them in time.
  logic cnt_ctrl_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ctrl_addr_r <= 1'b0;
    end else if (i_psel) begin
      cnt_ctrl_addr_r <= i_paddr == REG_CNT_CTRL;
    end
  end

  assign sel_cnt_ctrl = o_pready && i_pwrite && cnt_ctrl_addr_r;

  // CONFIGURATION
  logic [APB_DATA_W-1:0] config_r;
  logic [APB_DATA_W-1:0] scrub_r;
  logic [APB_DATA_W-1:0] trk_timeout_r;
  logic [APB_DATA_W-1:0] snp_timeout_r;

  localparam logic [APB_DATA_W-1:0] CONFIG_BITS = 32'h0000_FF03;
  localparam logic [APB_DATA_W-1:0] SCRUB_BITS = 32'h00FF_FFFF;
  localparam logic [APB_DATA_W-1:0] TIMEOUT_BITS = 32'h0000_FFFF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r      <= {16'd0, STARVE_LIMIT_RESET, 8'd0};
      scrub_r       <= {8'd0, SCRUB_INTERVAL_RESET};
      trk_timeout_r <= {16'd0, TIMEOUT_RESET};
      snp_timeout_r <= {16'd0, TIMEOUT_RESET};
    end else begin
      if (sel_config) begin
        config_r <= merge(config_r, i_pwdata, byte_mask) & CONFIG_BITS;
      end
      if (sel_scrub) begin
        scrub_r <= merge(scrub_r, i_pwdata, byte_mask) & SCRUB_BITS;
      end
      if (sel_trk_timeout) begin
        trk_timeout_r <= merge(trk_timeout_r, i_pwdata, byte_mask) & TIMEOUT_BITS;
      end
      if (sel_snp_timeout) begin
        snp_timeout_r <= merge(snp_timeout_r, i_pwdata, byte_mask) & TIMEOUT_BITS;
      end
    end
  end

  // The interval field of the configuration is 16 bits wide, so a larger
  // register value is passed on as the widest interval.
  assign o_cfg.evict_to_home = config_r[0];
  assign o_cfg.scrub_enable = config_r[1];
  assign o_cfg.scrub_interval = |scrub_r[23:16] ? 16'hFFFF : scrub_r[15:0];
  assign o_cfg.trk_timeout = trk_timeout_r[15:0];
  assign o_cfg.snp_timeout = snp_timeout_r[15:0];
  assign o_cfg.starve_limit = config_r[15:8];
  assign o_scrub_interval = scrub_r[SCRUB_INTERVAL_W-1:0];

  // ERROR EVENTS
  logic     [NUM_ERR_SOURCES-1:0] err_valid;
  err_key_t [NUM_ERR_SOURCES-1:0] err_key;
  logic     [        NUM_IRQ-1:0] irq_events;
  logic                           fatal_event;
  logic                           tag_fatal_event;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_UE_DONE] = i_init_done && i_ue_done;
    fatal_event = 1'b0;
    tag_fatal_event = 1'b0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      err_valid[source] = i_init_done && i_err[source].valid &&
          type_code(i_err[source].err, i_err[source].unit) != 4'd0;
      err_key[source].type_code = type_code(i_err[source].err, i_err[source].unit);
      err_key[source].unit = i_err[source].unit;
      case (source)
        ERR_SRC_FABRIC, ERR_SRC_SNOOP, ERR_SRC_RECALL, ERR_SRC_FABRIC_PAIR:
        err_key[source].instance_id = '0;
        // The crossbar names its slice port in the way field, and so does the tracker for the
        // second-request check that it makes for the crossbar.
        ERR_SRC_XBAR: err_key[source].instance_id = i_err[source].way;
        ERR_SRC_TRACKER: begin
          err_key[source].instance_id = (i_err[source].unit == UNIT_XBAR) ? i_err[source].way : '0;
        end
        default: err_key[source].instance_id = 3'(source - ERR_SRC_DIR);
      endcase
      if (err_valid[source]) begin
        irq_events |= irq_bits(i_err[source].err);
        fatal_event |= i_err[source].err inside {ERR_HDR_PARITY, ERR_DIR_FATAL};
        tag_fatal_event |= i_err[source].err == ERR_DIR_FATAL;
      end
    end
  end

  // STATUS
  logic fatal_r;
  logic quarantine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r      <= 1'b0;
      quarantine_r <= 1'b0;
    end else begin
      fatal_r      <= fatal_r || fatal_event;
      quarantine_r <= quarantine_r || tag_fatal_event;
    end
  end

  // INTERRUPTS
  logic [NUM_IRQ-1:0] irq_raw_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_enable_nxt;

  assign irq_enable_nxt = (irq_enable_r & ~byte_mask[NUM_IRQ-1:0]) |
      (i_pwdata[NUM_IRQ-1:0] & byte_mask[NUM_IRQ-1:0]);
  logic [NUM_IRQ-1:0] irq_status;
  logic               irq_r;

  assign irq_status = irq_raw_r & irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r    <= '0;
      irq_enable_r <= IRQ_ENABLE_RESET;
      irq_r        <= 1'b0;
    end else begin
      // An event in the cycle of the clear wins.
      irq_raw_r <= (irq_raw_r & ~(sel_irq_status ? write_ones : '0)) | irq_events;
      if (sel_irq_enable) begin
        irq_enable_r <= irq_enable_nxt | NUM_IRQ'(1 << IRQ_FATAL);
      end
      irq_r <= |irq_status;
    end
  end

  assign o_irq = irq_r;

  // FIRST-ERROR CAPTURE
  // The events are registered first, and the pick runs on the registers in the next cycle. Each
  // source wins against every other at once, which keeps the pick to one compare and an AND.
  logic         [NUM_ERR_SOURCES-1:0] event_valid_r;
  err_key_t     [NUM_ERR_SOURCES-1:0] event_key_r;
  err_capture_t [NUM_ERR_SOURCES-1:0] event_record_r;
  err_capture_t [NUM_ERR_SOURCES-1:0] event_record;

  always_comb begin
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      event_record[source].overflow = 1'b0;
      event_record[source].type_code = err_key[source].type_code;
      event_record[source].unit = err_key[source].unit;
      event_record[source].instance_id = err_key[source].instance_id;
      event_record[source].addr = i_err[source].addr;
      event_record[source].syndrome = i_err[source].syndrome;
      event_record[source].set = '0;
      event_record[source].way = '0;
      event_record[source].codeword = '0;
      if (source_is_dir(source)) begin
        event_record[source].syndrome[15:8] =
            i_err_ext[DSLICE_W'(source - ERR_SRC_DIR)].syndrome_hi;
        event_record[source].set = i_err[source].set;
        event_record[source].way = i_err[source].way;
        event_record[source].codeword = i_err_ext[DSLICE_W'(source - ERR_SRC_DIR)].codeword;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= '0;
    end else begin
      event_valid_r <= err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_key_r <= err_key;
    event_record_r <= event_record;
  end

  logic         [NUM_ERR_SOURCES-1:0] first_onehot;
  logic                               any_event;
  err_capture_t                       first_capture;

  always_comb begin
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      first_onehot[source] = event_valid_r[source];
      for (int unsigned other = 0; other < NUM_ERR_SOURCES; other++) begin
        if (other < source && event_valid_r[other]
            && event_key_r[other] <= event_key_r[source]) begin
          first_onehot[source] = 1'b0;
        end
        if (other > source && event_valid_r[other]
            && event_key_r[other] < event_key_r[source]) begin
          first_onehot[source] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    first_capture = '0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      first_capture |= first_onehot[source] ? event_record_r[source] : '0;
    end
  end

  assign any_event = event_valid_r != '0;

  logic         capture_valid_r;
  err_capture_t capture_r;
  logic         capture_clear;

  assign capture_clear = sel_err_info && write_ones[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
      capture_r       <= '0;
    end else if (any_event && (!capture_valid_r || capture_clear)) begin
      capture_valid_r <= 1'b1;
      capture_r       <= first_capture;
    end else if (capture_clear) begin
      capture_valid_r <= 1'b0;
      capture_r       <= '0;
    end else if (any_event) begin
      capture_r.overflow <= 1'b1;
    end
  end

  // COUNTERS
  // Each error counter adds every event of its cycle, so slices that report together are all
  // counted. The error records stand in for the sources that have no pulse of their own.
  logic [ NUM_ERR_COUNTERS-1:0][ STEP_W-1:0] err_step;
  logic [NUM_PERF_COUNTERS-1:0]              perf_pulse;
  logic [ NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] err_count_r;
  logic [NUM_PERF_COUNTERS-1:0][COUNT_W-1:0] perf_count_r;
  logic                                      clear_err_counts;
  logic                                      clear_perf_counts;

  function automatic logic [STEP_W-1:0] ones(logic [NUM_ERR_SOURCES-1:0] bits);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int unsigned bit_index = 0; bit_index < NUM_ERR_SOURCES; bit_index++) begin
      total += STEP_W'(bits[bit_index]);
    end
    return total;
  endfunction

  logic [NUM_ERR_SOURCES-1:0] is_fatal_tag;
  logic [NUM_ERR_SOURCES-1:0] is_timeout;
  logic [NUM_ERR_SOURCES-1:0] is_protocol;

  always_comb begin
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      is_fatal_tag[source] = err_valid[source] && i_err[source].err == ERR_DIR_FATAL;
      is_timeout[source] = err_valid[source]
          && i_err[source].err inside {ERR_TRK_TIMEOUT, ERR_SNP_TIMEOUT};
      is_protocol[source] = err_valid[source]
          && i_err[source].err inside {ERR_PROTOCOL, ERR_UNKNOWN_ID};
    end
  end

  assign err_step[CNT_DIR_CE] = ones(NUM_ERR_SOURCES'(i_evt_dir_ce));
  assign err_step[CNT_DIR_UE] = ones(NUM_ERR_SOURCES'(i_evt_dir_ue)) + ones(is_fatal_tag);
  assign err_step[CNT_PARITY] = STEP_W'(i_evt_parity);
  assign err_step[CNT_POISON] = ones(NUM_ERR_SOURCES'(i_evt_poison));
  assign err_step[CNT_TIMEOUT] = ones(is_timeout);
  assign err_step[CNT_PROTOCOL] = ones(is_protocol);

  assign perf_pulse[PERF_SNP_DIR] = i_evt_dir_answered;
  assign perf_pulse[PERF_SNP_FWD] = i_evt_forwarded;
  assign perf_pulse[PERF_RECALL] = i_evt_recall;
  assign perf_pulse[PERF_READ] = i_evt_read;
  assign perf_pulse[PERF_WRITEBACK] = i_evt_writeback;
  assign perf_pulse[PERF_ATOMIC_NEAR] = i_evt_atomic_near;
  assign perf_pulse[PERF_ATOMIC_FAR] = i_evt_atomic_far;

  assign clear_err_counts = sel_cnt_ctrl && write_ones[0];
  assign clear_perf_counts = sel_cnt_ctrl && write_ones[1];

  // The steps are registered before the add, which keeps the event inputs off the carry chain.
  // A clear drops the registered step with the count, and the events of its own cycle with them.
  logic [NUM_ERR_COUNTERS-1:0][STEP_W-1:0] err_step_r;
  logic [NUM_ERR_COUNTERS-1:0][ COUNT_W:0] err_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_err_counts) begin
      err_step_r <= '0;
    end else begin
      err_step_r <= i_init_done ? err_step : '0;
    end
  end

  for (genvar counter = 0; counter < NUM_ERR_COUNTERS; counter++) begin : g_err_sum
    assign err_sum[counter] = {1'b0, err_count_r[counter]} + (COUNT_W + 1)'(err_step_r[counter]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_err_counts) begin
      err_count_r <= '0;
    end else begin
      for (int unsigned counter = 0; counter < NUM_ERR_COUNTERS; counter++) begin
        err_count_r[counter] <= err_sum[counter][COUNT_W] ? COUNT_MAX
                                                          : err_sum[counter][COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_perf_counts) begin
      perf_count_r <= '0;
    end else begin
      for (int unsigned counter = 0; counter < NUM_PERF_COUNTERS; counter++) begin
        if (perf_pulse[counter] && i_init_done && perf_count_r[counter] != COUNT_MAX) begin
          perf_count_r[counter] <= perf_count_r[counter] + 1'b1;
        end
      end
    end
  end

  // INJECTION
  // ARM holds until the RAS unit reports the corrupting write.
  logic        inj_arm_r;
  logic        inj_start;
  logic [31:0] inj_ctrl_r;
  logic [31:0] inj_mask0_r;
  logic [31:0] inj_mask1_r;
  logic [ 7:0] inj_mask2_r;
  logic [31:0] inj_ctrl_nxt;
  // Only the low byte of INJ_MASK2 is a register.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] inj_mask2_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        inj_pulse_r;

  localparam logic [31:0] INJ_CTRL_BITS = 32'h0037_7F30;

  assign inj_ctrl_nxt = merge(inj_ctrl_r, i_pwdata, byte_mask) & INJ_CTRL_BITS;
  assign inj_mask2_nxt = merge({24'd0, inj_mask2_r}, i_pwdata, byte_mask);
  assign inj_start = !inj_arm_r && sel_inj_ctrl && write_ones[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_arm_r   <= 1'b0;
      inj_pulse_r <= 1'b0;
      inj_ctrl_r  <= '0;
      inj_mask0_r <= '0;
      inj_mask1_r <= '0;
      inj_mask2_r <= '0;
    end else begin
      inj_pulse_r <= inj_start;
      if (inj_arm_r) begin
        if (i_inj_done) begin
          inj_arm_r <= 1'b0;
        end
      end else begin
        inj_arm_r <= inj_start;
        if (sel_inj_ctrl) begin
          inj_ctrl_r <= inj_ctrl_nxt;
        end
        if (sel_inj_mask0) begin
          inj_mask0_r <= merge(inj_mask0_r, i_pwdata, byte_mask);
        end
        if (sel_inj_mask1) begin
          inj_mask1_r <= merge(inj_mask1_r, i_pwdata, byte_mask);
        end
        if (sel_inj_mask2) begin
          inj_mask2_r <= inj_mask2_nxt[7:0];
        end
      end
    end
  end

  assign o_inj.valid = inj_pulse_r;
  assign o_inj.dslice = inj_ctrl_r[5:4];
  assign o_inj.set = inj_ctrl_r[14:8];
  assign o_inj.way = inj_ctrl_r[18:16];
  // CODEWORD 1, 2 and 3 are already the masks of tag copy 0, copy 1 and both.
  assign o_inj.tag_copies = inj_ctrl_r[21:20];
  assign o_inj.mask = {inj_mask2_r, inj_mask1_r, inj_mask0_r};

  // READ DATA
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (i_paddr)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_HWCFG: read_value = HWCFG_VALUE;
      // Initialisation is done whenever a read can complete.
      REG_STATUS: read_value = {28'd0, quarantine_r, i_ue_busy, fatal_r, 1'b1};
      REG_CONFIG: read_value = config_r;
      REG_SCRUB_INTERVAL: read_value = scrub_r;
      REG_TRK_TIMEOUT: read_value = trk_timeout_r;
      REG_SNP_TIMEOUT: read_value = snp_timeout_r;
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable_r);
      REG_IRQ_RAW: read_value = 32'(irq_raw_r);
      REG_ERR_INFO: begin
        read_value[0] = capture_valid_r;
        read_value[1] = capture_r.overflow;
        read_value[7:4] = capture_r.type_code;
        read_value[11:8] = capture_r.unit;
        read_value[14:12] = capture_r.instance_id;
        read_value[22:16] = capture_r.set;
        read_value[26:24] = capture_r.way;
        read_value[29:28] = capture_r.codeword;
      end
      REG_ERR_ADDR_LO: read_value = capture_r.addr[31:0];
      REG_ERR_ADDR_HI: read_value = 32'(capture_r.addr[ADDR_W-1:32]);
      REG_ERR_SYNDROME: read_value = 32'(capture_r.syndrome);
      REG_CNT_BASE + 12'h00: read_value = err_count_r[CNT_DIR_CE];
      REG_CNT_BASE + 12'h04: read_value = err_count_r[CNT_DIR_UE];
      REG_CNT_BASE + 12'h08: read_value = err_count_r[CNT_PARITY];
      REG_CNT_BASE + 12'h0C: read_value = err_count_r[CNT_POISON];
      REG_CNT_BASE + 12'h10: read_value = err_count_r[CNT_TIMEOUT];
      REG_CNT_BASE + 12'h14: read_value = err_count_r[CNT_PROTOCOL];
      REG_PERF_BASE + 12'h00: read_value = perf_count_r[PERF_SNP_DIR];
      REG_PERF_BASE + 12'h04: read_value = perf_count_r[PERF_SNP_FWD];
      REG_PERF_BASE + 12'h08: read_value = perf_count_r[PERF_RECALL];
      REG_PERF_BASE + 12'h0C: read_value = perf_count_r[PERF_READ];
      REG_PERF_BASE + 12'h10: read_value = perf_count_r[PERF_WRITEBACK];
      REG_PERF_BASE + 12'h14: read_value = perf_count_r[PERF_ATOMIC_NEAR];
      REG_PERF_BASE + 12'h18: read_value = perf_count_r[PERF_ATOMIC_FAR];
      REG_INJ_CTRL: read_value = inj_ctrl_r | 32'(inj_arm_r);
      REG_INJ_MASK0: read_value = inj_mask0_r;
      REG_INJ_MASK1: read_value = inj_mask1_r;
      REG_INJ_MASK2: read_value = 32'(inj_mask2_r);
      REG_CNT_CTRL: read_value = '0;
      default: mapped = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r  <= '0;
      mapped_r <= 1'b0;
    end else if (i_psel) begin
      rdata_r  <= read_value;
      mapped_r <= mapped;
    end
  end

  // ASSERTIONS
  apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  apb_held_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_pready |=> access && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  cnt_ctrl_decode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> cnt_ctrl_addr_r == (i_paddr == REG_CNT_CTRL));

  ready_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access);

  inj_pulse_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj.valid |=> !o_inj.valid);

  inj_done_while_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inj_done |-> inj_arm_r);

  capture_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      first_onehot
  ) && (any_event == (first_onehot != '0)));

  capture_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    any_event && (!capture_valid_r || capture_clear) |=> capture_valid_r && !capture_r.overflow);

  overflow_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_valid_r && capture_r.overflow && !capture_clear |=> capture_r.overflow);

  for (genvar counter = 0; counter < NUM_ERR_COUNTERS; counter++) begin : g_count_checks
    counter_never_wraps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_count_r[counter] == COUNT_MAX && !clear_err_counts |=> err_count_r[counter] == COUNT_MAX);
  end

  fatal_enable_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_enable_r[IRQ_FATAL]);

endmodule
