// RAM wrapper in flop and macro form
module tb_common_ram;

  logic [3:0] done;

  tb_ram #(
      .DEPTH(32),
      .WIDTH(40),
      .EXPECT_MACRO(1'b0),
      .SEED(21)
  ) u_flop_32x40 (
      .o_done(done[0])
  );

  tb_ram #(
      .DEPTH(20),
      .WIDTH(16),
      .EXPECT_MACRO(1'b0),
      .SEED(22)
  ) u_flop_20x16 (
      .o_done(done[1])
  );

  // Line buffer shape with a partly used last column
  tb_ram #(
      .DEPTH(96),
      .WIDTH(100),
      .EXPECT_MACRO(1'b1),
      .SEED(23)
  ) u_macro_96x100 (
      .o_done(done[2])
  );

  tb_ram #(
      .DEPTH(128),
      .WIDTH(148),
      .EXPECT_MACRO(1'b1),
      .SEED(24)
  ) u_macro_128x148 (
      .o_done(done[3])
  );

  initial begin
    wait (&done);
    $display("PASS tb_common_ram");
    $finish;
  end

endmodule
