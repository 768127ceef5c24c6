// Random driver for the SECDED properties
module tb_formal_secded;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic [63:0] data64;
  logic [ 6:0] first64;
  logic [ 6:0] second64;
  logic [30:0] data31;
  logic [ 5:0] first31;
  logic [ 5:0] second31;

  rpf_secded_formal #(
      .DATA_W(64)
  ) u_data64 (
      .i_clk   (clk),
      .i_data  (data64),
      .i_first (first64),
      .i_second(second64)
  );

  rpf_secded_formal #(
      .DATA_W(31)
  ) u_data31 (
      .i_clk   (clk),
      .i_data  (data31),
      .i_first (first31),
      .i_second(second31)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Positions are drawn over the code word. A pair naming one bit twice is not a double error,
  // and the properties skip it.
  initial begin
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      data64 <= {$urandom, $urandom};
      data31 <= 31'($urandom);
      first64 <= 7'($urandom_range(71));
      second64 <= 7'($urandom_range(71));
      first31 <= 6'($urandom_range(37));
      second31 <= 6'($urandom_range(37));
      @(posedge clk);
    end
    $display("PASS tb_formal_secded: %0d cycles", CYCLES);
    $finish;
  end

endmodule
