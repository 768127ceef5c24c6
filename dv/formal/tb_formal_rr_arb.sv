// Random driver for the round-robin arbiter properties
module tb_formal_rr_arb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned N = 5;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] req;
  logic         advance;
  int unsigned  cycle;
  int unsigned  longest;

  rpf_rr_arb_formal #(
      .N(N)
  ) u_arb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // A requester mostly holds its request until served and sometimes withdraws it.
  always_comb begin
    advance = rst_n && (|req) && ($urandom_range(99) < 70);
  end

  initial begin
    rst_n = 1'b0;
    req = '0;
    repeat (3) @(posedge clk);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n <= (cycle % 5000) < 4998;
      for (int unsigned index = 0; index < N; index++) begin
        if (advance && u_arb.grant[index]) begin
          req[index] <= $urandom_range(99) < 50;
        end else if (req[index]) begin
          req[index] <= $urandom_range(99) < 97;
        end else begin
          req[index] <= $urandom_range(99) < 40;
        end
      end
      @(posedge clk);
      for (int unsigned index = 0; index < N; index++) begin
        if (u_arb.waited_r[index] > longest) longest = u_arb.waited_r[index];
      end
    end
    if (longest != N - 1) begin
      $fatal(1, "tb_formal_rr_arb: longest wait %0d grants, the bound %0d was not reached", longest,
             N - 1);
    end
    $display("PASS tb_formal_rr_arb: %0d cycles, longest wait %0d grants", CYCLES, longest);
    $finish;
  end

endmodule
