// Register file testbench driven over APB against the register map
module tb_regs;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_regs_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  // The checks read only the fields that each case defines.

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic       [               11:0] paddr;
  logic       [               31:0] pwdata;
  logic       [                3:0] pstrb;
  logic       [                2:0] pprot;
  logic                             pready;
  logic       [               31:0] prdata;
  logic                             pslverr;
  logic                             irq;
  cfg_t                             cfg;
  inj_t                             inj;
  err_event_t [NUM_ERR_SOURCES-1:0] err;
  err_ext_t   [ NUM_DIR_SLICES-1:0] err_ext;
  logic       [ NUM_DIR_SLICES-1:0] evt_dir_ce;
  logic       [ NUM_DIR_SLICES-1:0] evt_dir_ue;
  logic                             evt_parity;
  logic       [                1:0] evt_poison;
  logic       [                6:0] evt_perf;  // performance pulses in register order
  logic       [               23:0] scrub_interval;
  logic                             inj_done;
  logic                             ue_busy;
  logic                             ue_done;

  rpf_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .i_init_done       (init_done),
      .o_cfg             (cfg),
      .o_scrub_interval  (scrub_interval),
      .o_inj             (inj),
      .i_inj_done        (inj_done),
      .i_ue_busy         (ue_busy),
      .i_ue_done         (ue_done),
      .i_err             (err),
      .i_err_ext         (err_ext),
      .i_evt_dir_ce      (evt_dir_ce),
      .i_evt_dir_ue      (evt_dir_ue),
      .i_evt_parity      (evt_parity),
      .i_evt_poison      (evt_poison),
      .i_evt_dir_answered(evt_perf[0]),
      .i_evt_forwarded   (evt_perf[1]),
      .i_evt_recall      (evt_perf[2]),
      .i_evt_read        (evt_perf[3]),
      .i_evt_writeback   (evt_perf[4]),
      .i_evt_atomic_near (evt_perf[5]),
      .i_evt_atomic_far  (evt_perf[6])
  );

  // CHECKS
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // MONITORS
  // The responder stands in for the RAS unit and reports the corrupting write land_delay cycles
  // after each request, or never while land_delay is zero.
  int unsigned inj_pulses;
  inj_t        inj_seen;
  bit          in_init;
  int unsigned land_delay;
  int          land_countdown;

  initial begin
    land_countdown = -1;
    forever begin
      @(negedge clk);
      inj_done = 1'b0;
      if (land_countdown > 0) begin
        land_countdown--;
      end else if (land_countdown == 0) begin
        inj_done = 1'b1;
        land_countdown = -1;
      end
      if (inj.valid) begin
        inj_pulses++;
        inj_seen = inj;
        if (land_delay != 0) land_countdown = int'(land_delay) - 1;
      end
      if (in_init) begin
        check(!pready && !pslverr && !irq, "APB or interrupt active before initialisation");
      end
    end
  end

  // WATCHDOG
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $fatal(1, "tb_regs: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // EXPECTED MAP
  // Offsets, reset values and writable bits as the register map states them.
  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset;
    logic [31:0] writable;  // RW bits that read back what was written
  } reg_t;

  reg_t map[$];

  function automatic void add(logic [11:0] offset, logic [31:0] reset, logic [31:0] writable);
    reg_t entry;
    entry.offset = offset;
    entry.reset = reset;
    entry.writable = writable;
    map.push_back(entry);
  endfunction

  initial begin
    add(12'h000, 32'h0052_5046, '0);
    add(12'h004, 32'h0001_0001, '0);
    add(12'h008, 32'h9020_4048, '0);
    add(12'h010, 32'h0000_0001, '0);
    add(12'h020, 32'h0000_1000, 32'h0000_FF03);
    add(12'h024, 32'h0000_0400, 32'h00FF_FFFF);
    add(12'h028, 32'h0000_0100, 32'h0000_FFFF);
    add(12'h02C, 32'h0000_0100, 32'h0000_FFFF);
    add(12'h040, 32'h0000_0000, '0);
    add(12'h044, 32'h0000_03DA, 32'h0000_03F7);
    add(12'h048, 32'h0000_0000, '0);
    add(12'h050, 32'h0000_0000, '0);
    add(12'h054, 32'h0000_0000, '0);
    add(12'h058, 32'h0000_0000, '0);
    add(12'h05C, 32'h0000_0000, '0);
    for (int index = 0; index < 6; index++) begin
      add(12'h080 + 12'(4 * index), 32'h0, '0);
    end
    for (int index = 0; index < 7; index++) begin
      add(12'h0A0 + 12'(4 * index), 32'h0, '0);
    end
    add(12'h0C0, 32'h0000_0000, 32'h0037_7F30);
    add(12'h0C4, 32'h0000_0000, 32'hFFFF_FFFF);
    add(12'h0C8, 32'h0000_0000, 32'hFFFF_FFFF);
    add(12'h0CC, 32'h0000_0000, 32'h0000_00FF);
    add(12'h0FC, 32'h0000_0000, '0);
  end

  function automatic bit is_mapped(logic [11:0] offset);
    foreach (map[index]) begin
      if (map[index].offset == offset) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // APB MASTER
  int unsigned transfer_cycles;

  // Inputs change and outputs are sampled at the falling edge, half a
  // cycle away from the edge at which the register file acts.
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = 3'(address);
    transfer_cycles = 1;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      transfer_cycles++;
      #1;
      if (pready) begin
        break;
      end
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
    pwdata = 'x;
  endtask

  task automatic wr(logic [11:0] address, logic [31:0] data, logic [3:0] strb = 4'hF,
                    bit expect_err = 1'b0);
    logic [31:0] unused;
    logic        slverr;
    apb(1'b1, address, data, strb, unused, slverr);
    check(slverr == expect_err, $sformatf("write %h: PSLVERR %0d", address, slverr));
    check(transfer_cycles == 2, $sformatf("write %h took %0d cycles", address, transfer_cycles));
  endtask

  task automatic rd(logic [11:0] address, output logic [31:0] data, input bit expect_err = 1'b0);
    logic slverr;
    apb(1'b0, address, '0, '0, data, slverr);
    check(slverr == expect_err, $sformatf("read %h: PSLVERR %0d", address, slverr));
    check(transfer_cycles == 2, $sformatf("read %h took %0d cycles", address, transfer_cycles));
  endtask

  task automatic expect_read(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(address, data);
    check(data == expected, $sformatf("%s: %h reads %h, expected %h", what, address, data, expected
          ));
  endtask

  // EVENTS
  function automatic err_event_t make_event(err_type_e kind, err_unit_e unit, logic [47:0] addr,
                                            logic [7:0] syndrome, logic [6:0] set, logic [2:0] way);
    err_event_t event_out;
    event_out.valid = 1'b1;
    event_out.err = kind;
    event_out.unit = unit;
    event_out.addr = addr;
    event_out.syndrome = ERR_SYNDROME_W'(syndrome);
    event_out.set = set;
    event_out.way = way;
    return event_out;
  endfunction

  task automatic pulse_err(int unsigned source, err_event_t event_in);
    err[source] = event_in;
    @(negedge clk);
    err[source] = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset(int unsigned init_cycles);
    rst_n = 1'b0;
    init_done = 1'b0;
    in_init = 1'b1;
    idle(3);
    rst_n = 1'b1;
    idle(init_cycles);
    init_done = 1'b1;
    in_init   = 1'b0;
  endtask

  // TESTS
  task automatic test_reset_values();
    foreach (map[index]) begin
      expect_read(map[index].offset, map[index].reset, "reset value");
    end
    check(
        cfg.evict_to_home == 1'b0 && cfg.scrub_enable == 1'b0 && cfg.starve_limit == 8'd16 &&
              cfg.scrub_interval == 16'd1024 && cfg.trk_timeout == 16'd256 &&
              cfg.snp_timeout == 16'd256,
        "o_cfg after reset");
    check(!irq, "o_irq after reset");
  endtask

  task automatic test_access_types();
    // RW bits take every value on every lane, and reserved bits stay zero
    foreach (map[index]) begin
      logic [11:0] offset = map[index].offset;
      logic [31:0] pattern = 32'hA5C3_5A3C;
      logic [31:0] expected;
      if (map[index].writable == '0 || offset == 12'h0C0) begin
        continue;
      end
      for (int round = 0; round < 2; round++) begin
        logic [31:0] previous;
        rd(offset, previous);
        wr(offset, pattern, 4'b0101);
        expected = (previous & ~32'h00FF_00FF) | (pattern & 32'h00FF_00FF);
        expected = (expected & map[index].writable) | (offset == 12'h044 ? 32'h8 : 32'h0);
        expect_read(offset, expected, "byte-lane write");
        wr(offset, ~pattern);
        expected = (~pattern & map[index].writable) | (offset == 12'h044 ? 32'h8 : 32'h0);
        expect_read(offset, expected, "full write");
        pattern = ~pattern;
      end
      wr(offset, map[index].reset);
    end
    // read-only registers ignore writes without an error
    foreach (map[index]) begin
      if (map[index].writable == '0 && map[index].offset != 12'h0FC &&
          map[index].offset != 12'h040 && map[index].offset != 12'h050) begin
        wr(map[index].offset, 32'hFFFF_FFFF);
        expect_read(map[index].offset, map[index].reset, "read-only write");
      end
    end
    // configuration outputs
    wr(12'h020, 32'h0000_2A03);
    wr(12'h024, 32'h0012_3456);
    wr(12'h028, 32'h0000_0007);
    wr(12'h02C, 32'h0000_BEEF);
    idle(1);
    check(
        cfg.evict_to_home && cfg.scrub_enable && cfg.starve_limit == 8'h2A &&
              cfg.scrub_interval == 16'hFFFF && cfg.trk_timeout == 16'h0007 &&
              cfg.snp_timeout == 16'hBEEF,
        $sformatf("o_cfg after writes: %p", cfg));
    wr(12'h024, 32'h0000_0800);
    idle(1);
    check(cfg.scrub_interval == 16'h0800, "o_cfg scrub interval within 16 bits");
    wr(12'h020, 32'h0000_1000);
    wr(12'h024, 32'h0000_0400);
    wr(12'h028, 32'h0000_0100);
    wr(12'h02C, 32'h0000_0100);
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    int unsigned tried = 0;
    for (int address = 0; address < 4096; address += 1) begin
      bit aligned = address % 4 == 0;
      if (aligned && is_mapped(12'(address))) begin
        continue;
      end
      if (!aligned && address % 97 != 1) begin
        continue;
      end
      rd(12'(address), data, 1'b1);
      check(data == '0, $sformatf("unmapped read %h returned %h", address, data));
      wr(12'(address), 32'hFFFF_FFFF, 4'hF, 1'b1);
      tried++;
    end
    check(tried > 900, "unmapped sweep too short");
    // an unaligned address next to a register leaves it alone
    wr(12'h021, 32'hFFFF_FFFF, 4'hF, 1'b1);
    expect_read(12'h020, 32'h0000_1000, "unaligned write");
    foreach (map[index]) begin
      if (map[index].offset != 12'h0FC) begin
        expect_read(map[index].offset, map[index].reset, "after unmapped writes");
      end
    end
  endtask

  task automatic test_first_error();
    logic [31:0] data;
    err_event_t protocol_event;
    err_event_t dir_event;
    // one event captured with all its fields
    dir_event = make_event(ERR_DIR_UE, UNIT_DIR, 48'h1234_5678_9800, 8'h5A, 7'h33, 3'd6);
    pulse_err(ERR_SRC_DIR + 2, dir_event);
    idle(1);
    expect_read(12'h050,
                32'h0000_0001 | (32'd3 << 4) | (32'd2 << 8) | (32'd2 << 12) |
                (32'h33 << 16) | (32'd6 << 24),
                "captured directory UE");
    expect_read(12'h054, 32'h5678_9800, "captured address low");
    expect_read(12'h058, 32'h0000_1234, "captured address high");
    expect_read(12'h05C, 32'h0000_005A, "captured syndrome");

    // a later event only sets OVERFLOW
    protocol_event = make_event(ERR_PROTOCOL, UNIT_XBAR, 48'h40, 8'd1, '0, 3'd5);
    pulse_err(ERR_SRC_XBAR, protocol_event);
    idle(1);
    rd(12'h050, data);
    check(data[1:0] == 2'b11 && data[7:4] == 4'd3, "overflow after a second event");
    // clearing VALID clears everything and rearms
    wr(12'h050, 32'h1);
    expect_read(12'h050, 32'h0, "ERR_INFO after clear");
    expect_read(12'h054, 32'h0, "ERR_ADDR_LO after clear");
    expect_read(12'h05C, 32'h0, "ERR_SYNDROME after clear");
    // several sources in one cycle: lowest type, then unit and instance
    err[ERR_SRC_DIR+3] = make_event(ERR_DIR_CE, UNIT_DIR, 48'h100, 8'h01, 7'h01, 3'd1);
    err[ERR_SRC_XBAR] = make_event(ERR_PROTOCOL, UNIT_XBAR, 48'h200, 8'h04, '0, 3'd7);
    err[ERR_SRC_TRACKER] = make_event(ERR_TRK_TIMEOUT, UNIT_TRACKER, 48'h300, 8'h2C, '0, '0);
    err[ERR_SRC_DIR+1] = make_event(ERR_DIR_UE, UNIT_DIR, 48'h400, 8'h11, 7'h05, 3'd3);
    err[ERR_SRC_DIR+0] = make_event(ERR_DIR_UE, UNIT_DIR, 48'h500, 8'h22, 7'h06, 3'd4);
    @(negedge clk);
    err = '0;
    idle(1);
    expect_read(
        12'h050,
        32'h1 | (32'd3 << 4) | (32'd2 << 8) | (32'd0 << 12) | (32'h06 << 16) | (32'd4 << 24),
        "priority among simultaneous events");
    expect_read(12'h054, 32'h500, "priority address");
    wr(12'h050, 32'h1);
    // equal types from different units: the lower unit wins
    err[ERR_SRC_RECALL] = make_event(ERR_SNP_TIMEOUT, UNIT_RECALL, 48'h600, 8'h00, '0, '0);
    err[ERR_SRC_SNOOP]  = make_event(ERR_SNP_TIMEOUT, UNIT_SNOOP, 48'h700, 8'h99, '0, '0);
    @(negedge clk);
    err = '0;
    idle(1);
    expect_read(12'h050, 32'h1 | (32'd5 << 4) | (32'd4 << 8), "snoop timeout before recall");
    wr(12'h050, 32'h1);
    // a recall timeout has its own type code, and the port is the instance
    pulse_err(ERR_SRC_RECALL, make_event(ERR_SNP_TIMEOUT, UNIT_RECALL, 48'h800, 8'h3F, '0, '0));
    idle(1);
    expect_read(12'h050, 32'h1 | (32'd6 << 4) | (32'd5 << 8), "recall timeout type");
    wr(12'h050, 32'h1);
    pulse_err(ERR_SRC_XBAR, protocol_event);
    idle(1);
    expect_read(12'h050, 32'h1 | (32'd8 << 4) | (32'd1 << 8) | (32'd5 << 12),
                "protocol error instance");
    // an event in the cycle of the clear is captured as the first one
    fork
      wr(12'h050, 32'h1);
      begin
        repeat (2) @(negedge clk);
        err[ERR_SRC_FABRIC] = make_event(ERR_HDR_PARITY, UNIT_FABRIC, '0, 8'h02, '0, '0);
        @(negedge clk);
        err = '0;
      end
    join
    expect_read(12'h050, 32'h1 | (32'd1 << 4), "event in the cycle of the clear");
    wr(12'h050, 32'h1);
    expect_read(12'h050, 32'h0, "ERR_INFO cleared");
    // STATUS records the fatal error and the quarantine until reset
    expect_read(12'h010, 32'h3, "STATUS after a header parity error");
    pulse_err(ERR_SRC_DIR, make_event(ERR_DIR_FATAL, UNIT_DIR, '0, 8'h0, 7'h10, 3'd2));
    idle(1);
    expect_read(12'h010, 32'hB, "STATUS after a fatal tag error");
    wr(12'h050, 32'h1);
    // a fatal tag error keeps both syndromes and the codeword
    err_ext[1] = '{syndrome_hi: 8'h6C, codeword: 2'd1};
    pulse_err(ERR_SRC_DIR + 1, make_event(ERR_DIR_FATAL, UNIT_DIR, '0, 8'h35, 7'h12, 3'd7));
    err_ext = '0;
    idle(1);
    expect_read(12'h050,
                32'h1 | (32'd2 << 4) | (32'd2 << 8) | (32'd1 << 12) | (32'h12 << 16) |
                (32'd7 << 24) | (32'd1 << 28), "captured fatal tag error");
    expect_read(12'h05C, 32'h0000_6C35, "syndromes of both tag copies");
    wr(12'h050, 32'h1);
    // the tracker reports a second request as the crossbar's, with the port in the way field
    pulse_err(ERR_SRC_TRACKER, make_event(ERR_PROTOCOL, UNIT_XBAR, 48'h0123_4540, 8'h06, '0, 3'd5));
    idle(1);
    expect_read(12'h050, 32'h1 | (32'd8 << 4) | (32'd1 << 8) | (32'd5 << 12),
                "second request: crossbar unit and port instance");
    expect_read(12'h05C, 32'h6, "second request code");
    wr(12'h050, 32'h1);
    // parity and poison of one beat arrive together: parity is captured, both raise their bits
    wr(12'h040, 32'h3FF);
    err[ERR_SRC_FABRIC] = make_event(ERR_DATA_PARITY, UNIT_FABRIC, 48'h0901_b080, 8'h01, '0, '0);
    err[ERR_SRC_FABRIC_PAIR] = make_event(ERR_POISON, UNIT_FABRIC, 48'h0901_b080, 8'h02, '0, '0);
    @(negedge clk);
    err = '0;
    idle(1);
    expect_read(12'h050, 32'h1 | (32'd9 << 4), "data parity before poison of the same beat");
    expect_read(12'h05C, 32'h1, "syndrome of the data parity error");
    expect_read(12'h048, 32'h30, "IRQ_RAW of a beat with parity and poison");
    wr(12'h040, 32'h3FF);
    wr(12'h050, 32'h1);
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    logic [31:0] raw;
    err_event_t kinds[10];
    int unsigned bit_of[10];
    kinds[0]  = make_event(ERR_DIR_CE, UNIT_DIR, '0, '0, '0, '0);
    bit_of[0] = 0;
    kinds[1]  = make_event(ERR_DIR_UE, UNIT_DIR, '0, '0, '0, '0);
    bit_of[1] = 1;
    kinds[2]  = make_event(ERR_HDR_PARITY, UNIT_FABRIC, '0, '0, '0, '0);
    bit_of[2] = 3;
    kinds[3]  = make_event(ERR_DIR_FATAL, UNIT_DIR, '0, '0, '0, '0);
    bit_of[3] = 3;
    kinds[4]  = make_event(ERR_DATA_PARITY, UNIT_FABRIC, '0, '0, '0, '0);
    bit_of[4] = 4;
    kinds[5]  = make_event(ERR_POISON, UNIT_XBAR, '0, '0, '0, '0);
    bit_of[5] = 5;
    kinds[6]  = make_event(ERR_TRK_TIMEOUT, UNIT_TRACKER, '0, '0, '0, '0);
    bit_of[6] = 6;
    kinds[7]  = make_event(ERR_SNP_TIMEOUT, UNIT_SNOOP, '0, '0, '0, '0);
    bit_of[7] = 7;
    kinds[8]  = make_event(ERR_PROTOCOL, UNIT_XBAR, '0, '0, '0, '0);
    bit_of[8] = 8;
    kinds[9]  = make_event(ERR_UNKNOWN_ID, UNIT_FABRIC, '0, '0, '0, '0);
    bit_of[9] = 9;
    wr(12'h040, 32'h3FF);
    wr(12'h044, 32'h0);
    expect_read(12'h044, 32'h8, "IRQ_ENABLE keeps FATAL");
    wr(12'h048, 32'hFFFF_FFFF);
    expect_read(12'h048, 32'h0, "IRQ_RAW is read only");
    for (int kind = 0; kind < 10; kind++) begin
      pulse_err(ERR_SRC_FABRIC, kinds[kind]);
      idle(1);
      expect_read(12'h048, 32'h1 << bit_of[kind], $sformatf("IRQ_RAW for %s", kinds[kind].err.name()
                  ));
      expect_read(12'h040, bit_of[kind] == 3 ? 32'h8 : 32'h0, "IRQ_STATUS masked");
      check(irq == (bit_of[kind] == 3), "o_irq follows the enabled bits");
      wr(12'h040, 32'h1 << bit_of[kind]);
      expect_read(12'h048, 32'h0, "IRQ_RAW after W1C");
      wr(12'h050, 32'h1);
    end
    // o_irq rises one cycle after the status bit
    wr(12'h044, 32'h100);
    err[ERR_SRC_XBAR] = kinds[8];
    check(!irq, "o_irq in the cycle of the event");
    @(negedge clk);
    err = '0;
    check(!irq, "o_irq in the cycle the status bit is set");
    @(negedge clk);
    check(irq, "o_irq one cycle after the status bit");
    // W1C of one bit leaves the others, and an event in the clear cycle wins
    pulse_err(ERR_SRC_FABRIC, kinds[4]);
    idle(1);
    fork
      wr(12'h040, 32'h110);
      begin
        repeat (2) @(negedge clk);
        err[ERR_SRC_XBAR] = kinds[8];
        @(negedge clk);
        err = '0;
      end
    join
    expect_read(12'h048, 32'h100, "event in the cycle of the W1C");
    wr(12'h040, 32'h100);
    idle(2);
    check(!irq, "o_irq after clearing");
    wr(12'h044, 32'h3DA);
    wr(12'h050, 32'h1);
  endtask

  function automatic int unsigned ones(logic [31:0] bits);
    int unsigned total;
    total = 0;
    for (int index = 0; index < 32; index++) total += bits[index];
    return total;
  endfunction

  function automatic logic [11:0] counter_offset(int unsigned counter);
    return counter < 6 ? 12'h080 + 12'(4 * counter) : 12'h0A0 + 12'(4 * (counter - 6));
  endfunction

  // Random events on every input of one cycle, with the counts the register map gives them
  task automatic random_events(ref int unsigned counts[13]);
    evt_dir_ce = 4'($urandom);
    evt_dir_ue = 4'($urandom);
    evt_parity = 1'($urandom);
    evt_poison = 2'($urandom);
    evt_perf = 7'($urandom);
    counts[0] += ones(32'(evt_dir_ce));
    counts[1] += ones(32'(evt_dir_ue));
    counts[2] += evt_parity;
    counts[3] += ones(32'(evt_poison));
    for (int counter = 0; counter < 7; counter++) counts[6+counter] += evt_perf[counter];
    for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
      err[source] = '0;
      if ($urandom_range(3) == 0) begin
        case ($urandom_range(4))
          0: err[source] = make_event(ERR_TRK_TIMEOUT, UNIT_TRACKER, '0, '0, '0, '0);
          1: err[source] = make_event(ERR_SNP_TIMEOUT, UNIT_SNOOP, '0, '0, '0, '0);
          2: err[source] = make_event(ERR_PROTOCOL, UNIT_XBAR, '0, '0, '0, '0);
          3: err[source] = make_event(ERR_UNKNOWN_ID, UNIT_FABRIC, '0, '0, '0, '0);
          default: err[source] = make_event(ERR_DIR_FATAL, UNIT_DIR, '0, '0, '0, '0);
        endcase
        case (err[source].err)
          ERR_TRK_TIMEOUT, ERR_SNP_TIMEOUT: counts[4]++;
          ERR_PROTOCOL, ERR_UNKNOWN_ID: counts[5]++;
          default: counts[1]++;
        endcase
      end
    end
  endtask

  task automatic quiet_events();
    evt_dir_ce = '0;
    evt_dir_ue = '0;
    evt_parity = 1'b0;
    evt_poison = '0;
    evt_perf = '0;
    err = '0;
  endtask

  task automatic test_counters();
    int unsigned counts[13];
    int unsigned lost[13];
    for (int counter = 0; counter < 13; counter++) begin
      counts[counter] = 0;
    end
    wr(12'h0FC, 32'h3);
    for (int cycle_count = 0; cycle_count < 300; cycle_count++) begin
      random_events(counts);
      @(negedge clk);
    end
    quiet_events();
    idle(1);
    for (int counter = 0; counter < 13; counter++) begin
      expect_read(counter_offset(counter), counts[counter], $sformatf("counter %0d", counter));
    end
    // all four slices in one cycle count four
    evt_dir_ce = 4'hF;
    evt_dir_ue = 4'hF;
    @(negedge clk);
    quiet_events();
    idle(1);
    expect_read(12'h080, counts[0] + 4, "four corrected errors in one cycle");
    expect_read(12'h084, counts[1] + 4, "four uncorrectable errors in one cycle");
    counts[0] += 4;
    counts[1] += 4;
    // error counters clear alone, and every event in the clear cycle is lost
    fork
      wr(12'h0FC, 32'h1);
      begin
        repeat (2) @(negedge clk);
        for (int counter = 0; counter < 13; counter++) lost[counter] = 0;
        random_events(lost);
        @(negedge clk);
        quiet_events();
      end
    join
    for (int counter = 0; counter < 13; counter++) begin
      expect_read(counter_offset(counter), counter < 6 ? 0 : counts[counter] + lost[counter],
                  "after clearing error counters");
    end
    wr(12'h0FC, 32'h2);
    expect_read(12'h0A0, 32'h0, "after clearing performance counters");
    expect_read(12'h0FC, 32'h0, "CNT_CTRL reads zero");
`ifndef RPF_NETLIST
    // saturation, started near the top, with four slices in one cycle past the top
    // A netlist has no counter registers by these names to preset, so its run skips this check.
    u_dut.err_count_r[CNT_DIR_CE] = 32'hFFFF_FFFE;
    u_dut.err_count_r[CNT_PROTOCOL] = 32'hFFFF_FFFE;
    u_dut.perf_count_r[PERF_READ] = 32'hFFFF_FFFE;
    evt_dir_ce = 4'hF;
    evt_perf = 7'b000_1000;
    err[ERR_SRC_XBAR] = make_event(ERR_PROTOCOL, UNIT_XBAR, '0, '0, '0, '0);
    idle(4);
    quiet_events();
    idle(1);
    expect_read(12'h080, 32'hFFFF_FFFF, "error counter saturates on a step of four");
    expect_read(12'h094, 32'hFFFF_FFFF, "error counter saturates");
    expect_read(12'h0AC, 32'hFFFF_FFFF, "performance counter saturates");
`endif
    wr(12'h0FC, 32'h3);
    wr(12'h050, 32'h1);
    wr(12'h040, 32'h3FF);
  endtask

  task automatic test_injection();
    wr(12'h0C4, 32'hDEAD_BEEF);
    wr(12'h0C8, 32'h0123_4567);
    wr(12'h0CC, 32'hFFFF_FFA5);
    expect_read(12'h0CC, 32'h0000_00A5, "INJ_MASK2 width");
    inj_pulses = 0;
    wr(12'h0C0, 32'h0025_5A31);
    idle(6);
    check(inj_pulses == 1, $sformatf("%0d injection pulses for one ARM", inj_pulses));
    check(
        inj_seen.dslice == 2'd3 && inj_seen.set == 7'h5A && inj_seen.way == 3'd5 &&
              inj_seen.tag_copies == 2'b10 &&
              inj_seen.mask == {8'hA5, 32'h0123_4567, 32'hDEAD_BEEF},
        $sformatf("injection fields %p", inj_seen));
    expect_read(12'h0C0, 32'h0025_5A30, "INJ_CTRL after the injection");
    // state codeword
    wr(12'h0C0, 32'h0001_0101);
    idle(6);
    check(inj_pulses == 2 && inj_seen.tag_copies == 2'b00 && inj_seen.way == 3'd1
          && inj_seen.set == 7'h1, "state codeword injection");
    // codeword 3 chooses both tag copies and holds ARM like any other
    land_delay = 0;
    wr(12'h0C0, 32'h0036_4221);
    idle(6);
    check(inj_pulses == 3 && inj_seen.tag_copies == 2'b11 && inj_seen.dslice == 2'd2
          && inj_seen.set == 7'h42 && inj_seen.way == 3'd6, $sformatf(
          "both tag copies injection %0d pulses, fields %p", inj_pulses, inj_seen));
    expect_read(12'h0C0, 32'h0036_4221, "ARM with codeword 3 while the write is outstanding");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    expect_read(12'h0C0, 32'h0036_4220, "ARM after the write to both tag copies");
    // ARM holds until the corrupting write is reported, and the registers are locked meanwhile
    land_delay = 0;
    wr(12'h0C4, 32'h0000_0003);
    wr(12'h0C0, 32'h0002_0311);
    idle(10);
    expect_read(12'h0C0, 32'h0002_0311, "ARM while the write is outstanding");
    wr(12'h0C4, 32'h0000_0030);
    wr(12'h0C0, 32'h0001_0120);
    wr(12'h0C0, 32'h0001_0121);
    expect_read(12'h0C4, 32'h0000_0003, "INJ_MASK0 locked while armed");
    expect_read(12'h0C0, 32'h0002_0311, "INJ_CTRL locked while armed");
    check(inj_pulses == 4, "a second ARM while armed made an injection");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    expect_read(12'h0C0, 32'h0002_0310, "ARM after the corrupting write");
    land_delay = 3;
    wr(12'h0C0, 32'h0);
    wr(12'h0C4, 32'h0);
    wr(12'h0C8, 32'h0);
    wr(12'h0CC, 32'h0);
  endtask

  // Type code of an event, written from the error table
  function automatic int unsigned spec_type(err_type_e kind, err_unit_e unit);
    case (kind)
      ERR_HDR_PARITY: return 1;
      ERR_DIR_FATAL: return 2;
      ERR_DIR_UE: return 3;
      ERR_TRK_TIMEOUT: return 4;
      ERR_SNP_TIMEOUT: return unit == UNIT_RECALL ? 6 : 5;
      ERR_UNKNOWN_ID: return 7;
      ERR_PROTOCOL: return 8;
      ERR_DATA_PARITY: return 9;
      ERR_POISON: return 10;
      default: return 11;
    endcase
  endfunction

  function automatic bit is_dir_source(int source);
    return source >= int'(ERR_SRC_DIR) && source < int'(ERR_SRC_DIR + NUM_DIR_SLICES);
  endfunction

  // Unit and instance that each source reports for
  function automatic err_event_t source_event(int unsigned source);
    err_type_e kinds_dir[3] = '{ERR_DIR_CE, ERR_DIR_UE, ERR_DIR_FATAL};
    err_type_e kinds_fab[5] = '{ERR_HDR_PARITY, ERR_DATA_PARITY, ERR_POISON, ERR_UNKNOWN_ID, ERR_TRK_TIMEOUT};
    err_event_t event_out;
    logic [47:0] addr;
    addr = {16'(source), 32'($urandom)};
    case (source)
      ERR_SRC_FABRIC:
      event_out = make_event(kinds_fab[$urandom_range(3)], UNIT_FABRIC, addr, 8'($urandom), '0, '0);
      ERR_SRC_XBAR:
      event_out = make_event(($urandom_range(1) == 1) ? ERR_PROTOCOL : ERR_POISON, UNIT_XBAR, addr,
                             8'($urandom), '0, 3'($urandom));
      ERR_SRC_TRACKER:
      event_out = make_event(($urandom_range(1) == 1) ? ERR_TRK_TIMEOUT : ERR_UNKNOWN_ID,
                             ($urandom_range(1) == 1) ? UNIT_TRACKER : UNIT_FABRIC, addr, 8'($urandom), '0, '0);
      ERR_SRC_SNOOP:
      event_out = make_event(($urandom_range(1) == 1) ? ERR_SNP_TIMEOUT : ERR_PROTOCOL, UNIT_SNOOP, addr,
                             8'($urandom), '0, '0);
      ERR_SRC_RECALL:
      event_out = make_event(($urandom_range(1) == 1) ? ERR_SNP_TIMEOUT : ERR_PROTOCOL, UNIT_RECALL, addr,
                             8'($urandom), '0, '0);
      ERR_SRC_FABRIC_PAIR:
      event_out = make_event(ERR_POISON, UNIT_FABRIC, addr, 8'($urandom_range(15)), '0, '0);
      default:
      event_out = make_event(kinds_dir[$urandom_range(2)], UNIT_DIR, addr, 8'($urandom),
                             7'($urandom), 3'($urandom));
    endcase
    return event_out;
  endfunction

  // Random sets of simultaneous events against the capture rule
  task automatic test_capture_priority();
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] syndrome;
    for (int trial = 0; trial < 200; trial++) begin
      int best;
      longint best_key;
      err_event_t events[NUM_ERR_SOURCES];
      err_ext_t exts[NUM_DIR_SLICES];
      best = -1;
      best_key = 0;
      for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
        events[source] = '0;
        if ($urandom_range(2) == 0 || (trial % 7 == 0)) begin
          longint key;
          int unsigned instance_id;
          events[source] = source_event(source);
          instance_id = is_dir_source(source) ? source - ERR_SRC_DIR
              : (source == ERR_SRC_XBAR ? int'(events[source].way) : 0);
          key = (longint'(spec_type(events[source].err, events[source].unit)) << 16)
              | (longint'(events[source].unit) << 8) | longint'(instance_id);
          if (best < 0 || key < best_key) begin
            best = source;
            best_key = key;
          end
        end
      end
      for (int dslice = 0; dslice < NUM_DIR_SLICES; dslice++) begin
        exts[dslice].syndrome_hi = 8'($urandom);
        exts[dslice].codeword = 2'($urandom_range(2));
      end
      for (int source = 0; source < NUM_ERR_SOURCES; source++) err[source] = events[source];
      for (int dslice = 0; dslice < NUM_DIR_SLICES; dslice++) err_ext[dslice] = exts[dslice];
      @(negedge clk);
      err = '0;
      err_ext = '0;
      idle(2);
      rd(12'h050, info);
      rd(12'h054, addr_lo);
      rd(12'h05C, syndrome);
      if (best < 0) begin
        check(info == 0, "capture with no event");
      end else begin
        logic [31:0] want;
        logic [15:0] want_syndrome;
        bit directory;
        directory = is_dir_source(best);
        want = 32'h1 | (32'(best_key >> 16) << 4) | (32'((best_key >> 8) & 15) << 8)
            | (32'(best_key & 7) << 12);
        want_syndrome = events[best].syndrome;
        if (directory) begin
          want |= (32'(events[best].set) << 16) | (32'(events[best].way) << 24)
              | (32'(exts[best-ERR_SRC_DIR].codeword) << 28);
          want_syndrome[15:8] = exts[best-ERR_SRC_DIR].syndrome_hi;
        end
        check(info == want, $sformatf("trial %0d: ERR_INFO %h, expected %h (source %0d)", trial,
                                      info, want, best));
        check(addr_lo == events[best].addr[31:0], $sformatf("trial %0d: ERR_ADDR_LO", trial));
        check(syndrome == 32'(want_syndrome), $sformatf("trial %0d: ERR_SYNDROME %h, expected %h",
                                                        trial, syndrome, want_syndrome));
      end
      wr(12'h050, 32'h1);
      wr(12'h040, 32'h3FF);
    end
  endtask

  // Recovery status and the region-back-in-service interrupt
  task automatic test_recovery_status();
    // FATAL and QUARANTINE are still set from the earlier cases.
    expect_read(12'h010, 32'hB, "STATUS before a recovery");
    ue_busy = 1'b1;
    idle(1);
    expect_read(12'h010, 32'hF, "STATUS.UE_BUSY");
    wr(12'h044, 32'h4);
    @(negedge clk);
    ue_done = 1'b1;
    @(negedge clk);
    ue_done = 1'b0;
    ue_busy = 1'b0;
    @(negedge clk);
    check(irq, "o_irq after UE_DONE with its enable set");
    expect_read(12'h048, 32'h4, "IRQ_RAW.UE_DONE");
    expect_read(12'h010, 32'hB, "STATUS.UE_BUSY clears with the unit");
    expect_read(12'h050, 32'h0, "UE_DONE is no error record");
    wr(12'h040, 32'h4);
    wr(12'h044, 32'h3DA);
  endtask

  // A transfer waiting in its access phase completes in the first cycle
  // after initialisation.
  task automatic test_stalled_by_init();
    logic [31:0] data;
    logic        slverr;
    psel = 1'b0;
    rst_n = 1'b0;
    init_done = 1'b0;
    in_init = 1'b1;
    idle(3);
    rst_n = 1'b1;
    fork
      begin
        apb(1'b0, 12'h000, '0, '0, data, slverr);
      end
      begin
        idle(20);
        in_init   = 1'b0;
        init_done = 1'b1;
      end
    join
    // setup one cycle after the fork, access until init_done rises in cycle 20
    check(transfer_cycles == 20, $sformatf("stalled read took %0d cycles", transfer_cycles));
    check(data == 32'h0052_5046 && !slverr, "stalled read data");
  endtask

  // A reset in the middle of use brings every register back.
  task automatic test_reset_midway();
    wr(12'h020, 32'h0000_FF03);
    wr(12'h044, 32'h0000_03FF);
    pulse_err(ERR_SRC_XBAR, make_event(ERR_PROTOCOL, UNIT_XBAR, 48'h40, 8'h1, '0, '0));
    begin
      int unsigned dummy[13];
      random_events(dummy);
    end
    @(negedge clk);
    quiet_events();
    reset(5);
    idle(1);
    test_reset_values();
  endtask

  // MAIN
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    err = '0;
    err_ext = '0;
    quiet_events();
    ue_busy = 1'b0;
    ue_done = 1'b0;
    land_delay = 3;
    rst_n = 1'b0;
    init_done = 1'b0;
    in_init = 1'b1;
    inj_pulses = 0;

    reset(8);
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_first_error();
    test_interrupts();
    test_counters();
    test_capture_priority();
    test_recovery_status();
    test_injection();
    test_stalled_by_init();
    test_reset_midway();

    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
