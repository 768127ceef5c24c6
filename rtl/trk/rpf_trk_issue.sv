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
    input  logic     [    N-1:0] i_drop,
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
  // The round-robin choice is made twice from the requests, the second time without the first
  // winner. A late drop of the first winner then only picks the second one, which keeps the drop
  // off both choices and the payload. The result is the choice among the requests left after the
  // drop, because at most one requester is dropped in a cycle.
  logic     [    N-1:0] above_r;  // requesters after the last one served
  logic     [    N-1:0] above_nxt;
  logic     [    N-1:0] want_rest;
  logic     [    N-1:0] first_grant;
  logic     [    N-1:0] second_grant;
  logic     [    N-1:0] grant;
  logic     [IDX_W-1:0] first_idx;
  logic     [IDX_W-1:0] second_idx;
  logic     [IDX_W-1:0] grant_idx;
  logic                 first_valid;
  logic                 second_valid;
  logic                 grant_valid;
  logic                 dropped;
  logic                 open;
  logic                 vetoed;
  logic     [    N-1:0] first_masked;
  logic     [    N-1:0] second_masked;
  logic     [IDX_W-1:0] first_masked_idx;
  logic     [IDX_W-1:0] first_any_idx;
  logic     [IDX_W-1:0] second_masked_idx;
  logic     [IDX_W-1:0] second_any_idx;
  logic                 first_masked_valid;
  logic                 second_masked_valid;

  assign open = !valid_r || i_ready;

  // FIRST CHOICE
  assign first_masked = i_want & above_r;

  rpf_pick_first #(
      .N(N)
  ) u_first_masked (
      .i_vec  (first_masked),
      .o_idx  (first_masked_idx),
      .o_valid(first_masked_valid)
  );

  rpf_pick_first #(
      .N(N)
  ) u_first_any (
      .i_vec  (i_want),
      .o_idx  (first_any_idx),
      .o_valid(first_valid)
  );

  assign first_idx = first_masked_valid ? first_masked_idx : first_any_idx;

  for (genvar index = 0; index < N; index++) begin : g_first
    assign first_grant[index] = first_valid && (first_idx == IDX_W'(index));
  end

  // SECOND CHOICE
  assign want_rest = i_want & ~first_grant;
  assign second_masked = want_rest & above_r;

  rpf_pick_first #(
      .N(N)
  ) u_second_masked (
      .i_vec  (second_masked),
      .o_idx  (second_masked_idx),
      .o_valid(second_masked_valid)
  );

  rpf_pick_first #(
      .N(N)
  ) u_second_any (
      .i_vec  (want_rest),
      .o_idx  (second_any_idx),
      .o_valid(second_valid)
  );

  assign second_idx = second_masked_valid ? second_masked_idx : second_any_idx;

  for (genvar index = 0; index < N; index++) begin : g_second
    assign second_grant[index] = second_valid && (second_idx == IDX_W'(index));
  end

  // LATE DROP
  assign dropped = |(first_grant & i_drop);
  assign grant = dropped ? second_grant : first_grant;
  assign grant_idx = dropped ? second_idx : first_idx;
  assign grant_valid = dropped ? second_valid : first_valid;

  assign above_nxt[0] = (open && grant_valid) ? 1'b0 : above_r[0];

  for (genvar index = 1; index < N; index++) begin : g_above
    assign above_nxt[index] = (open && grant_valid) ? (IDX_W'(index) > grant_idx) : above_r[index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else begin
      above_r <= above_nxt;
    end
  end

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
      payload_r <= dropped ? i_payload[second_idx] : i_payload[first_idx];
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

  a_drop_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_want & i_drop));

  a_drop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load & i_drop) == '0);

  a_load_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load & ~i_want) == '0);

endmodule
