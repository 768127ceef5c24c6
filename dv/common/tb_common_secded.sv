// SECDED codes at the directory's two widths
module tb_common_secded;

  logic [1:0] done;

  tb_secded #(
      .DATA_W(64),
      .EXPECT_CODE_W(72),
      .SEED(11)
  ) u_state (
      .o_done(done[0])
  );

  tb_secded #(
      .DATA_W(31),
      .EXPECT_CODE_W(38),
      .SEED(12)
  ) u_tag (
      .o_done(done[1])
  );

  initial begin
    wait (&done);
    $display("PASS tb_common_secded");
    $finish;
  end

endmodule
