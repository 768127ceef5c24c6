// FIFO at several depths
module tb_common_fifo;

  logic [3:0] done;

  tb_fifo #(
      .WIDTH(16),
      .DEPTH(4),
      .SEED (31)
  ) u_depth4 (
      .o_done(done[0])
  );

  tb_fifo #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (32)
  ) u_depth1 (
      .o_done(done[1])
  );

  tb_fifo #(
      .WIDTH(12),
      .DEPTH(5),
      .SEED (33)
  ) u_depth5 (
      .o_done(done[2])
  );

  tb_fifo #(
      .WIDTH(32),
      .DEPTH(2),
      .SEED (34)
  ) u_depth2 (
      .o_done(done[3])
  );

  initial begin
    wait (&done);
    $display("PASS tb_common_fifo");
    $finish;
  end

endmodule
