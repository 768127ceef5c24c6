// Random driver for the FIFO properties
module tb_formal_fifo;

  localparam int unsigned CYCLES = 20000;

  logic       clk;
  logic       rst_n;
  logic [1:0] push_valid;
  logic [1:0] pop_ready;
  logic [3:0] push_data[2];
  int unsigned cycle;
  int unsigned full_cycles;
  int unsigned pops;

  rpf_fifo_formal #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_depth3 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[0]),
      .i_push_data (push_data[0]),
      .i_pop_ready (pop_ready[0])
  );

  rpf_fifo_formal #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_depth4 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[1]),
      .i_push_data (push_data[1]),
      .i_pop_ready (pop_ready[1])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // The push and pop rates change every 500 cycles, so the queues run full, empty and in between.
  int unsigned push_pct;
  int unsigned pop_pct;

  initial begin
    rst_n = 1'b0;
    push_valid = '0;
    pop_ready = '0;
    push_data[0] = '0;
    push_data[1] = '0;
    push_pct = 50;
    pop_pct = 50;
    repeat (3) @(posedge clk);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_pct = $urandom_range(10, 95);
        pop_pct  = $urandom_range(10, 95);
      end
      rst_n <= (cycle % 5000) < 4998;
      for (int unsigned index = 0; index < 2; index++) begin
        push_valid[index] <= $urandom_range(99) < push_pct;
        pop_ready[index]  <= $urandom_range(99) < pop_pct;
        push_data[index]  <= 4'($urandom);
      end
      @(posedge clk);
      if (!u_depth4.push_ready) full_cycles++;
      if (u_depth4.pop_valid && pop_ready[1]) pops++;
    end
    if (full_cycles == 0 || pops < CYCLES / 10) begin
      $fatal(1, "tb_formal_fifo: too little traffic (%0d full cycles, %0d pops)", full_cycles, pops);
    end
    $display("PASS tb_formal_fifo: %0d cycles, %0d full, %0d pops", CYCLES, full_cycles, pops);
    $finish;
  end

endmodule
