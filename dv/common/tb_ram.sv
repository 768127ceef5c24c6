// RAM wrapper testbench against an array model
module tb_ram #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 40,
    parameter bit EXPECT_MACRO = 1'b0,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000
) (
    output logic o_done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MAX_CYCLES = CYCLES + 4 * DEPTH + 200;

  logic clk;
  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  rpf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(clk),
      .i_we(we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_re(re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // IMPLEMENTATION CHOICE
  // Each branch names a signal of the form it expects, so a wrong choice does not build.
  if (EXPECT_MACRO) begin : g_expect_macro
    initial $display("tb_ram: %0d macro columns", $size(u_dut.g_macro.padded_rdata) / 64);
  end else begin : g_expect_flops
    initial $display("tb_ram: %0d flop words", $size(u_dut.g_flops.words));
  end

  // MODEL
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int unsigned errors;
  int unsigned reads;
  int unsigned collisions;
  int unsigned cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!o_done && cycle > MAX_CYCLES) $fatal(1, "tb_ram: watchdog at cycle %0d", cycle);
  end

  // One cycle with the inputs as driven. The model reads before it writes.
  task automatic clock_step();
    if (re) begin
      expected = model[raddr];
      expected_known = 1'b1;
      reads++;
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end
    @(negedge clk);
  endtask

  task automatic drive_idle();
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
  endtask

  task automatic check_output(string phase);
    if (expected_known && rdata !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %s cycle %0d: read %h expected %h", phase, cycle, rdata, expected);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned mode;
    o_done = 1'b0;
    errors = 0;
    reads = 0;
    collisions = 0;
    cycle = 0;
    expected_known = 1'b0;
    void'($urandom(SEED));
    drive_idle();

    // Fill every word, with the mask split over two writes
    @(negedge clk);
    for (int unsigned address = 0; address < DEPTH; address++) begin
      logic [WIDTH-1:0] half_mask;
      half_mask = random_word();
      we = 1'b1;
      waddr = ADDR_W'(address);
      wdata = random_word();
      wmask = half_mask;
      clock_step();
      wdata = random_word();
      wmask = ~half_mask;
      clock_step();
    end
    drive_idle();

    // Random traffic. Mode 0 keeps both addresses in four words to force collisions.
    for (int unsigned step = 0; step < CYCLES; step++) begin
      if (step % 500 == 0) mode = $urandom_range(2);
      we = ($urandom_range(3) != 0);
      re = ($urandom_range(3) != 0);
      if (mode == 0) begin
        waddr = ADDR_W'($urandom_range(3));
        raddr = ADDR_W'($urandom_range(3));
      end else begin
        waddr = ADDR_W'($urandom_range(DEPTH - 1));
        raddr = (mode == 1) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
      end
      wdata = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase
      clock_step();
      check_output("traffic");
    end

    // Hold: read data stays while no read is made and words are rewritten
    for (int unsigned step = 0; step < 20; step++) begin
      re = 1'b0;
      we = 1'b1;
      waddr = raddr;
      wdata = random_word();
      wmask = '1;
      clock_step();
      check_output("hold");
    end
    drive_idle();
    clock_step();

    if (collisions == 0 || reads < CYCLES / 2) begin
      errors++;
      $display("FAIL stimulus: %0d reads, %0d read-write collisions", reads, collisions);
    end
    if (errors != 0) begin
      $fatal(1, "tb_ram DEPTH=%0d WIDTH=%0d: %0d errors", DEPTH, WIDTH, errors);
    end
    $display("PASS tb_ram DEPTH=%0d WIDTH=%0d: %0d reads, %0d collisions", DEPTH, WIDTH, reads,
             collisions);
    o_done = 1'b1;
  end

endmodule
