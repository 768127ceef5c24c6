// SECDED encoder and decoder testbench
module tb_secded #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned EXPECT_CODE_W = 72,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_WORDS = 200,
    parameter int unsigned FULL_PAIR_WORDS = 6,
    parameter int unsigned RANDOM_PAIRS = 200000
) (
    output logic o_done
);

  localparam int unsigned CODE_W = DATA_W + rpf_secded_pkg::secded_check_bits(DATA_W);
  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] corrected;
  logic [CHECK_W-1:0] syndrome;
  logic single_err;
  logic double_err;

  rpf_secded_enc #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_enc (
      .i_data(data),
      .o_code(code)
  );

  rpf_secded_dec #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_dec (
      .i_code(received),
      .o_data(corrected),
      .o_syndrome(syndrome),
      .o_single_err(single_err),
      .o_double_err(double_err)
  );

  int unsigned errors;
  int unsigned checks;
  logic [CHECK_W-1:0] seen_syndromes[CODE_W];

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int unsigned part = 0; part < DATA_W; part += 32) begin
      value = (value << 32) | DATA_W'($urandom());
    end
    return value;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s: data %h code %h received %h corrected %h syndrome %h single %b double %b",
               what, data, code, received, corrected, syndrome, single_err, double_err);
    end
  endfunction

  // CHECKS
  task automatic check_clean();
    received = code;
    #1;
    checks++;
    if (code[DATA_W-1:0] != data) fail("data bits not in place");
    if (corrected != data || syndrome != '0 || single_err || double_err) fail("clean word");
  endtask

  task automatic check_singles();
    for (int unsigned position = 0; position < CODE_W; position++) begin
      received = code;
      received[position] = !received[position];
      #1;
      checks++;
      if (!single_err || double_err || corrected != data || syndrome == '0) begin
        fail($sformatf("single error at %0d", position));
      end
      seen_syndromes[position] = syndrome;
    end

    // Distinct syndromes for distinct positions
    for (int unsigned first = 0; first < CODE_W; first++) begin
      for (int unsigned second = first + 1; second < CODE_W; second++) begin
        if (seen_syndromes[first] == seen_syndromes[second]) begin
          fail($sformatf("positions %0d and %0d share a syndrome", first, second));
        end
      end
    end
  endtask

  task automatic check_pair(int unsigned first, int unsigned second);
    received = code;
    received[first] = !received[first];
    received[second] = !received[second];
    #1;
    checks++;
    if (!double_err || single_err || syndrome == '0) begin
      fail($sformatf("double error at %0d and %0d", first, second));
    end
  endtask

  task automatic check_word(logic [DATA_W-1:0] value, bit all_pairs);
    data = value;
    #1;
    check_clean();
    check_singles();
    if (all_pairs) begin
      for (int unsigned first = 0; first < CODE_W; first++) begin
        for (int unsigned second = first + 1; second < CODE_W; second++) begin
          check_pair(first, second);
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned first;
    int unsigned second;
    o_done = 1'b0;
    errors = 0;
    checks = 0;
    void'($urandom(SEED));

    if (CODE_W != EXPECT_CODE_W) begin
      errors++;
      $display("FAIL code width %0d for %0d data bits, expected %0d", CODE_W, DATA_W,
               EXPECT_CODE_W);
    end

    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int unsigned word = 0; word < FULL_PAIR_WORDS; word++) begin
      check_word(random_data(), 1'b1);
    end
    for (int unsigned word = 0; word < RANDOM_WORDS; word++) begin
      check_word(random_data(), 1'b0);
    end

    // Random double errors on random words
    for (int unsigned sample = 0; sample < RANDOM_PAIRS; sample ++) begin
      if (sample % 64 == 0) begin
        data = random_data();
        #1;
      end
      first  = $urandom_range(CODE_W - 1);
      second = $urandom_range(CODE_W - 2);
      if (second >= first) second++;
      check_pair(first, second);
    end

    if (errors != 0) begin
      $fatal(1, "tb_secded DATA_W=%0d: %0d of %0d checks failed", DATA_W, errors, checks);
    end
    $display("PASS tb_secded DATA_W=%0d CODE_W=%0d: %0d checks", DATA_W, CODE_W, checks);
    o_done = 1'b1;
  end

endmodule
