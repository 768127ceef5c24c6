// FIFO testbench against a queue model
module tb_fifo #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 20000
) (
    output logic o_done
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned MAX_CYCLES = CYCLES + 100;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  rpf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data(push_data),
      .o_pop_valid(pop_valid),
      .i_pop_ready(pop_ready),
      .o_pop_data(pop_data),
      .o_count(count)
  );

  logic [WIDTH-1:0] model[$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned both_cycles;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!o_done && cycle > MAX_CYCLES) $fatal(1, "tb_fifo: watchdog at cycle %0d", cycle);
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL cycle %0d %s: count %0d model %0d push_ready %b pop_valid %b data %h", cycle,
               what, count, model.size(), push_ready, pop_valid, pop_data);
    end
  endfunction

  // Outputs against the model, then one clock edge
  task automatic clock_step();
    bit push;
    bit pop;
    if (rst_n) begin
      if (int'(count) != model.size()) fail("count");
      if (push_ready != (model.size() < DEPTH)) fail("push_ready");
      if (pop_valid != (model.size() != 0)) fail("pop_valid");
      if (pop_valid && model.size() != 0 && pop_data !== model[0]) fail("pop_data");
    end
    push = rst_n && push_valid && push_ready;
    pop  = rst_n && pop_valid && pop_ready;
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back(push_data);
      pushes++;
    end
    if (model.size() == DEPTH) full_cycles++;
    if (push && pop) both_cycles++;
    if (!rst_n) model.delete();
    @(negedge clk);
  endtask

  // SEQUENCE
  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    o_done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    both_cycles = 0;
    cycle = 0;
    void'($urandom(SEED));
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    @(negedge clk);
    clock_step();
    rst_n = 1'b1;

    // Phases of random rates, with a reset in mid-traffic every 3,000 cycles
    for (int unsigned step = 0; step < CYCLES; step++) begin
      if (step % 300 == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      rst_n = !(step % 3000 == 1500 || step % 3000 == 1501);
      push_valid = ($urandom_range(99) < push_percent);
      pop_ready = ($urandom_range(99) < pop_percent);
      push_data = WIDTH'($urandom());
      clock_step();
    end

    if (full_cycles == 0 || (DEPTH > 1 && both_cycles == 0) || pops < CYCLES / 10) begin
      errors++;
      $display("FAIL stimulus: %0d pops, %0d full cycles, %0d push-and-pop cycles", pops,
               full_cycles, both_cycles);
    end
    if (errors != 0) begin
      $fatal(1, "tb_fifo WIDTH=%0d DEPTH=%0d: %0d errors", WIDTH, DEPTH, errors);
    end
    $display("PASS tb_fifo WIDTH=%0d DEPTH=%0d: %0d pushes, %0d pops, %0d full cycles", WIDTH,
             DEPTH, pushes, pops, full_cycles);
    o_done = 1'b1;
  end

endmodule
