// Round-robin arbiter and priority encoder at several sizes
module tb_common_arb;

  logic [6:0] done;

  tb_arb #(
      .N(1),
      .SEED(41)
  ) u_arb1 (
      .o_done(done[0])
  );

  tb_arb #(
      .N(5),
      .SEED(42)
  ) u_arb5 (
      .o_done(done[1])
  );

  tb_arb #(
      .N(8),
      .SEED(43)
  ) u_arb8 (
      .o_done(done[2])
  );

  tb_pick_first #(
      .N(1),
      .SEED(44)
  ) u_pick1 (
      .o_done(done[3])
  );

  tb_pick_first #(
      .N(12),
      .SEED(45)
  ) u_pick12 (
      .o_done(done[4])
  );

  tb_pick_first #(
      .N(37),
      .SEED(46)
  ) u_pick37 (
      .o_done(done[5])
  );

  tb_pick_first #(
      .N(64),
      .SEED(47)
  ) u_pick64 (
      .o_done(done[6])
  );

  initial begin
    wait (&done);
    $display("PASS tb_common_arb");
    $finish;
  end

endmodule
