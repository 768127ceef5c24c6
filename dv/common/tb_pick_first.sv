// Priority encoder testbench against a linear search
module tb_pick_first #(
    parameter int unsigned N = 64,
    parameter int unsigned SEED = 1,
    parameter int unsigned SAMPLES = 100000
) (
    output logic o_done
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int PATTERNS = (N <= 12) ? (1 << N) : 0;

  logic [N-1:0] vec;
  logic [IDX_W-1:0] idx;
  logic valid;

  rpf_pick_first #(
      .N(N)
  ) u_dut (
      .i_vec  (vec),
      .o_idx  (idx),
      .o_valid(valid)
  );

  int unsigned errors;
  int unsigned checks;

  task automatic check_vector(logic [N-1:0] value);
    int expected;
    vec = value;
    #1;
    checks++;
    expected = -1;
    for (int index = N - 1; index >= 0; index--) begin
      if (value[index]) expected = index;
    end
    if (valid != (expected >= 0) || (expected >= 0 && int'(idx) != expected)) begin
      errors++;
      if (errors <= 10)
        $display("FAIL vec %h: idx %0d valid %b expected %0d", value, idx, valid, expected);
    end
  endtask

  function automatic logic [N-1:0] random_vector();
    logic [N-1:0] value;
    value = '0;
    for (int unsigned part = 0; part < N; part += 32) begin
      value = (value << 32) | N'($urandom());
    end
    return value;
  endfunction

  initial begin
    logic [N-1:0] value;
    o_done = 1'b0;
    errors = 0;
    checks = 0;
    void'($urandom(SEED));

    // Every vector for small N, else single bits, their upper fills and sparse random vectors
    if (PATTERNS > 0) begin
      for (int pattern = 0; pattern < PATTERNS; pattern++) check_vector(N'(pattern));
    end else begin
      check_vector('0);
      for (int unsigned index = 0; index < N; index++) begin
        check_vector(N'(1) << index);
        check_vector(~((N'(1) << index) - N'(1)));
      end
      for (int unsigned sample = 0; sample < SAMPLES; sample ++) begin
        value = random_vector();
        for (int unsigned thin = $urandom_range(4); thin > 0; thin--) begin
          value &= random_vector();
        end
        check_vector(value);
      end
    end

    if (errors != 0) $fatal(1, "tb_pick_first N=%0d: %0d of %0d checks failed", N, errors, checks);
    $display("PASS tb_pick_first N=%0d: %0d checks", N, checks);
    o_done = 1'b1;
  end

endmodule
