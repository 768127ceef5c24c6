// Round-robin arbiter with a combinational grant
module rpf_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_grant_valid
);

  // PRIORITY MASK
  logic [N-1:0] above_r;  // requesters after the last one served
  logic [N-1:0] above_nxt;

  // GRANT
  logic [N-1:0] masked_req;
  logic [IDX_W-1:0] masked_idx;
  logic masked_valid;
  logic [IDX_W-1:0] any_idx;
  logic any_valid;

  assign masked_req = i_req & above_r;

  rpf_pick_first #(
      .N(N)
  ) u_pick_masked (
      .i_vec  (masked_req),
      .o_idx  (masked_idx),
      .o_valid(masked_valid)
  );

  rpf_pick_first #(
      .N(N)
  ) u_pick_any (
      .i_vec  (i_req),
      .o_idx  (any_idx),
      .o_valid(any_valid)
  );

  assign o_grant_idx   = masked_valid ? masked_idx : any_idx;
  assign o_grant_valid = any_valid;

  for (genvar index = 0; index < N; index++) begin : g_grant
    assign o_grant[index] = any_valid && (o_grant_idx == IDX_W'(index));
  end

  assign above_nxt[0] = (i_advance && any_valid) ? 1'b0 : above_r[0];

  for (genvar index = 1; index < N; index++) begin : g_above
    assign above_nxt[index] = (i_advance && any_valid) ? (IDX_W'(index) > o_grant_idx)
                                                       : above_r[index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else begin
      above_r <= above_nxt;
    end
  end

  // ASSERTIONS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid == (|i_req));

  a_advance_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_grant_valid);

endmodule
