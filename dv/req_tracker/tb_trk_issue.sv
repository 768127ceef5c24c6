// Random testbench of the tracker's issue choice with a late drop, against a round-robin reference
module tb_trk_issue;

  localparam int unsigned N = 64;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned CYCLES = 100000;

  typedef logic [15:0] payload_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  logic     [    N-1:0] want;
  logic     [    N-1:0] veto;
  logic     [    N-1:0] drop;
  payload_t             payload       [N];
  logic                 bypass_valid;
  logic     [IDX_W-1:0] bypass_idx;
  payload_t             bypass_payload;
  logic                 ready;

  // DUT
  logic                 dut_valid;
  payload_t             dut_payload;
  logic     [    N-1:0] dut_load;
  logic                 dut_bypass_taken;
  logic     [    N-1:0] dut_accept;

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(payload_t)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_want          (want),
      .i_veto          (veto),
      .i_drop          (drop),
      .i_payload       (payload),
      .i_bypass_valid  (bypass_valid),
      .i_bypass_idx    (bypass_idx),
      .i_bypass_payload(bypass_payload),
      .i_ready         (ready),
      .o_valid         (dut_valid),
      .o_payload       (dut_payload),
      .o_load          (dut_load),
      .o_bypass_taken  (dut_bypass_taken),
      .o_accept        (dut_accept)
  );

  // REFERENCE
  // The shared arbiter chooses among the requests left after the drop, into a model register.
  logic     [    N-1:0] ref_want;
  logic     [    N-1:0] ref_grant;
  logic     [IDX_W-1:0] ref_grant_idx;
  logic                 ref_grant_valid;
  logic                 ref_open;
  logic                 ref_valid_r;
  payload_t             ref_payload_r;
  logic     [IDX_W-1:0] ref_idx_r;
  logic     [    N-1:0] ref_load;
  logic                 ref_bypass_taken;
  logic     [    N-1:0] ref_accept;

  assign ref_want = want & ~drop;
  assign ref_open = !ref_valid_r || ready;

  rpf_rr_arb #(
      .N(N)
  ) u_ref_arb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (ref_want),
      .i_advance    (ref_open && ref_grant_valid),
      .o_grant      (ref_grant),
      .o_grant_idx  (ref_grant_idx),
      .o_grant_valid(ref_grant_valid)
  );

  assign ref_load = ref_open ? ref_grant & ~veto : '0;
  assign ref_bypass_taken = ref_open && !ref_grant_valid && bypass_valid;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      ref_accept[index] = ref_valid_r && ready && (ref_idx_r == IDX_W'(index));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid_r <= 1'b0;
    end else if (ref_open) begin
      ref_valid_r <= ref_grant_valid ? !(|(ref_grant & veto)) : bypass_valid;
    end
    if (ref_open && ref_grant_valid) begin
      ref_payload_r <= payload[ref_grant_idx];
      ref_idx_r <= ref_grant_idx;
    end else if (ref_bypass_taken) begin
      ref_payload_r <= bypass_payload;
      ref_idx_r <= bypass_idx;
    end
  end

  // RANDOM INPUTS
  // A drop may name any number of entries that do not ask, and at most one that does, as a
  // claimed writeback names at most one head.
  task automatic drive(int unsigned density);
    logic [IDX_W-1:0] pick;
    want = '0;
    for (int unsigned index = 0; index < N; index++) begin
      want[index] = ($urandom_range(99) < density);
      payload[index] = payload_t'($urandom);
    end
    drop = {$urandom, $urandom} & ~want;
    if ((want != '0) && ($urandom_range(1) == 0)) begin
      do pick = IDX_W'($urandom_range(N - 1)); while (!want[pick]);
      drop[pick] = 1'b1;
    end
    veto = ($urandom_range(7) == 0) ? ({$urandom, $urandom} & {$urandom, $urandom}) : '0;
    bypass_valid = 1'($urandom_range(1));
    bypass_idx = IDX_W'($urandom);
    bypass_payload = payload_t'($urandom);
    ready = ($urandom_range(3) != 0);
  endtask

  // CHECKS
  int unsigned errors;
  int unsigned dropped_first;
  int unsigned loads;

  initial begin
    int unsigned seed;
    int unsigned density;
    errors = 0;
    dropped_first = 0;
    loads = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    drive(0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      density = (cycle / 1000) % 4 == 0 ? 2 : (cycle / 1000) % 4 == 1 ? 10 : 40;
      drive(density);
      #1;
      if ((dut_valid !== ref_valid_r) || (dut_load !== ref_load)
          || (dut_bypass_taken !== ref_bypass_taken) || (dut_accept !== ref_accept)
          || (ref_valid_r && (dut_payload !== ref_payload_r))) begin
        errors++;
        if (errors <= 5) begin
          $display("tb_trk_issue: cycle %0d: valid %b/%b load %h/%h bypass %b/%b payload %h/%h",
                   cycle, dut_valid, ref_valid_r, dut_load, ref_load, dut_bypass_taken,
                   ref_bypass_taken, dut_payload, ref_payload_r);
        end
      end
      dropped_first += int'(u_dut.dropped);
      loads += int'(dut_load != '0);
      @(posedge clk);
      #1;
    end

    $display("tb_trk_issue: %0d cycles, %0d loads, %0d first winners dropped, %0d errors", CYCLES,
             loads, dropped_first, errors);
    if ((errors != 0) || (dropped_first == 0) || (loads == 0)) begin
      $fatal(1, "tb_trk_issue: FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
