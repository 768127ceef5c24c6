// Round-robin arbiter testbench against a pointer model
module tb_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000
) (
    output logic o_done
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MAX_CYCLES = CYCLES + 100;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic grant_valid;

  rpf_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req(req),
      .i_advance(advance),
      .o_grant(grant),
      .o_grant_idx(grant_idx),
      .o_grant_valid(grant_valid)
  );

  int unsigned errors;
  int unsigned grants;
  int unsigned cycle;
  int unsigned next_first;  // model: search starts here
  int unsigned waited[N];  // grants to others while this request was held

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!o_done && cycle > MAX_CYCLES) $fatal(1, "tb_arb: watchdog at cycle %0d", cycle);
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL cycle %0d %s: req %b grant %b idx %0d valid %b model start %0d", cycle, what,
               req, grant, grant_idx, grant_valid, next_first);
    end
  endfunction

  task automatic clock_step();
    int expected;
    #1;
    expected = -1;
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (expected < 0 && req[(next_first+offset)%N]) expected = int'((next_first + offset) % N);
    end
    if (rst_n) begin
      if (grant_valid != (expected >= 0)) fail("grant_valid");
      if (expected >= 0 && (int'(grant_idx) != expected || grant != (N'(1) << expected))) begin
        fail("grant");
      end
      if (expected < 0 && grant != '0) fail("grant without request");
      for (int unsigned index = 0; index < N; index++) begin
        if (!req[index]) waited[index] = 0;
      end
      if (advance && expected >= 0) begin
        grants++;
        next_first = (expected + 1) % N;
        for (int unsigned index = 0; index < N; index++) begin
          if (index == expected) waited[index] = 0;
          else if (req[index]) waited[index]++;
          if (waited[index] >= N) fail($sformatf("requester %0d starved", index));
        end
      end
    end else begin
      next_first = 0;
      for (int unsigned index = 0; index < N; index++) waited[index] = 0;
    end
    @(negedge clk);
  endtask

  // SEQUENCE
  initial begin
    int unsigned density;
    o_done = 1'b0;
    errors = 0;
    grants = 0;
    cycle  = 0;
    void'($urandom(SEED));
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    @(negedge clk);
    clock_step();
    rst_n = 1'b1;

    // Requests held until granted in the sticky phases, random otherwise
    for (int unsigned step = 0; step < CYCLES; step++) begin
      if (step % 200 == 0) density = $urandom_range(100);
      rst_n = (step % 5000 != 2500);
      for (int unsigned index = 0; index < N; index++) begin
        if ((step / 1000) % 2 == 0) begin
          if (!req[index] || (advance && grant[index])) req[index] = ($urandom_range(99) < density);
        end else begin
          req[index] = ($urandom_range(99) < density);
        end
      end
      advance = (|req) && ($urandom_range(3) != 0);
      clock_step();
    end

    if (grants < CYCLES / 10) begin
      errors++;
      $display("FAIL stimulus: %0d grants", grants);
    end
    if (errors != 0) $fatal(1, "tb_arb N=%0d: %0d errors", N, errors);
    $display("PASS tb_arb N=%0d: %0d grants", N, grants);
    o_done = 1'b1;
  end

endmodule
