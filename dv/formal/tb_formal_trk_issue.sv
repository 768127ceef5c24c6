// Random driver for the tracker issue choice properties
module tb_formal_trk_issue;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned N = 5;
  localparam int unsigned PAYLOAD_W = 3;
  localparam int unsigned IDX_W = $clog2(N);

  logic                                       clk;
  logic                                       rst_n;
  logic        [        N-1:0]                want;
  logic        [        N-1:0]                veto;
  logic        [        N-1:0]                drop;
  logic        [        N-1:0][PAYLOAD_W-1:0] payload;
  logic                                       bypass_valid;
  logic        [    IDX_W-1:0]                bypass_idx;
  logic        [PAYLOAD_W-1:0]                bypass_payload;
  logic                                       ready;
  int unsigned                                longest;
  int unsigned                                loads;
  int unsigned                                drops_taken;
  int unsigned                                vetoes_taken;
  int unsigned                                bypasses;

  rpf_trk_issue_formal #(
      .N        (N),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_formal (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_want          (want),
      .i_veto          (veto),
      .i_drop          (drop),
      .i_payload       (payload),
      .i_bypass_valid  (bypass_valid),
      .i_bypass_idx    (bypass_idx),
      .i_bypass_payload(bypass_payload),
      .i_ready         (ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // A requester mostly holds its request until loaded. Vetoes are rare, and at most one entry is
  // dropped in a cycle, as in the tracker. Quiet stretches let the bypass in.
  int unsigned cycle;
  logic        quiet;

  assign quiet = ((cycle / 500) % 4) == 3;

  always @(posedge clk) begin
    for (int unsigned index = 0; index < N; index++) begin
      if (u_formal.load[index]) begin
        want[index] <= chance(quiet ? 5 : 50);
      end else if (want[index]) begin
        want[index] <= chance(97);
      end else begin
        want[index] <= chance(quiet ? 2 : 40);
      end
      veto[index] <= chance(3);
      payload[index] <= PAYLOAD_W'($urandom);
    end
    drop <= chance(15) ? N'(1) << $urandom_range(N - 1) : '0;
    bypass_valid <= chance(30);
    bypass_idx <= IDX_W'($urandom_range(N - 1));
    bypass_payload <= PAYLOAD_W'($urandom);
    ready <= chance(70);
  end

  // EVENTS SEEN
  always @(posedge clk) begin
    if (rst_n) begin
      loads <= loads + int'(u_formal.load != '0);
      drops_taken <= drops_taken + int'(u_formal.u_issue.open && u_formal.u_issue.dropped);
      vetoes_taken <= vetoes_taken + int'(u_formal.u_issue.open && u_formal.u_issue.vetoed);
      bypasses <= bypasses + int'(u_formal.bypass_taken);
    end
    for (int unsigned index = 0; index < N; index++) begin
      if (u_formal.waited_r[index] > longest) begin
        longest <= u_formal.waited_r[index];
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    want = '0;
    veto = '0;
    drop = '0;
    payload = '0;
    bypass_valid = 1'b0;
    bypass_idx = '0;
    bypass_payload = '0;
    ready = 1'b0;
    cycle = 0;
    longest = 0;
    loads = 0;
    drops_taken = 0;
    vetoes_taken = 0;
    bypasses = 0;
    repeat (3) @(posedge clk);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n <= (cycle % 5000) < 4998;
      @(posedge clk);
    end
    if (longest != N - 1) begin
      $fatal(1, "tb_formal_trk_issue: longest wait %0d loads, the bound %0d was not reached",
             longest, N - 1);
    end
    if (drops_taken == 0 || vetoes_taken == 0 || bypasses == 0) begin
      $fatal(1, "tb_formal_trk_issue: %0d drops, %0d vetoes and %0d bypasses taken", drops_taken,
             vetoes_taken, bypasses);
    end
    $display("PASS tb_formal_trk_issue: %0d loads, %0d drops, %0d vetoes, %0d bypasses, wait %0d",
             loads, drops_taken, vetoes_taken, bypasses, longest);
    $finish;
  end

endmodule
