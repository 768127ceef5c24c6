// Round-robin choice of one entry, or of a bypass when no entry asks, into a registered output
module rpf_trk_issue #(
    parameter int unsigned N = 64,
    parameter type PAYLOAD_T = logic,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic     [    N-1:0] i_want,
    input  logic     [    N-1:0] i_veto,
    input  PAYLOAD_T             i_payload       [N],
    input  logic                 i_bypass_valid,
    input  logic     [IDX_W-1:0] i_bypass_idx,
    input  PAYLOAD_T             i_bypass_payload,
    input  logic                 i_ready,
    output logic                 o_valid,
    output PAYLOAD_T             o_payload,
    output logic     [    N-1:0] o_load,
    output logic                 o_bypass_taken,
    output logic     [    N-1:0] o_accept
);

  logic                 valid_r;
  PAYLOAD_T             payload_r;
  logic     [IDX_W-1:0] idx_r;

  // CHOICE
  logic     [    N-1:0] grant;
  logic     [IDX_W-1:0] grant_idx;
  logic                 grant_valid;
  logic                 open;
  logic                 vetoed;

  assign open = !valid_r || i_ready;

  rpf_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_want),
      .i_advance    (open && grant_valid),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  // A veto drops the chosen entry's load after the choice, so a late veto stays off the choice
  // and the payload. The register then stays empty for the cycle, and the choice moves on.
  assign vetoed = |(grant & i_veto);
  assign o_load = open ? grant & ~i_veto : '0;
  assign o_bypass_taken = open && !grant_valid && i_bypass_valid;

  for (genvar index = 0; index < N; index++) begin : g_accept
    assign o_accept[index] = valid_r && i_ready && (idx_r == IDX_W'(index));
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (open) begin
      valid_r <= grant_valid ? !vetoed : i_bypass_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open && grant_valid) begin
      payload_r <= i_payload[grant_idx];
      idx_r <= grant_idx;
    end else if (o_bypass_taken) begin
      payload_r <= i_bypass_payload;
      idx_r <= i_bypass_idx;
    end
  end

  assign o_valid   = valid_r;
  assign o_payload = payload_r;

  // ASSERTIONS
  a_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_payload
  ) && $stable(
      idx_r
  ));

  a_load_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_load));

  a_veto_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load & i_veto) == '0);

  a_load_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load & ~i_want) == '0);

endmodule
