// Round-robin arbiter: a held request is served within N - 1 grants to others
module rpf_rr_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [N-1:0]     grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  rpf_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_req),
      .i_advance    (i_advance),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  // RESET FIRST
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // The arbiter is advanced only when it grants, as its own assertion asks.
`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_advance || (|i_req));
  end
`endif

  // GRANTS TO OTHERS
  logic [WAIT_W-1:0] waited_r [N];
  logic [   N-1:0] served;
  logic [   N-1:0] passed_over;

  assign served      = i_advance ? grant : '0;
  assign passed_over = (i_advance && grant_valid) ? (i_req & ~grant) : '0;

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < N; index++) begin
      if (!i_rst_n || !i_req[index] || served[index]) begin
        waited_r[index] <= '0;
      end else if (passed_over[index] && (waited_r[index] != WAIT_W'(N))) begin
        waited_r[index] <= waited_r[index] + 1'b1;
      end
    end
  end

  // INDUCTION STRENGTHENING
  // The mask holds the requesters above the last one served, so it is a run of ones up to the top.
  // Each grant that passes a waiting requester lies further round the ring from it than the last.
  logic         mask_shape;
  int unsigned  last_served;
  logic [N-1:0] ring_ok;

  always_comb begin
    mask_shape  = 1'b1;
    last_served = N - 1;
    for (int unsigned index = 1; index < N; index++) begin
      if (u_arb.above_r[index-1] && !u_arb.above_r[index]) begin
        mask_shape = 1'b0;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      if (u_arb.above_r[index]) begin
        last_served = last_served - 1;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      ring_ok[index] = (waited_r[index] == '0)
          || ((last_served + N - index) % N >= int'(waited_r[index]));
    end
  end

  // PROPERTIES
  logic [N-1:0] in_bound;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      in_bound[index] = waited_r[index] < WAIT_W'(N);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_bound : assert (&in_bound);
      f_mask : assert (mask_shape && (&ring_ok));
    end
  end

`ifndef FORMAL
  for (genvar index = 0; index < N; index++) begin : g_twin
    a_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_over[index] |-> waited_r[index] < WAIT_W'(N - 1));
  end

  a_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_shape && (&ring_ok));
`endif

endmodule
