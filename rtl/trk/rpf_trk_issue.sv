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
  // The round-robin choice is made twice from the requests, the second time as if the first
  // winner had not asked. A late drop of the first winner then only picks the second one, which
  // keeps the drop off both choices and the payload. The result is the choice among the requests
  // left after the drop, because at most one requester is dropped in a cycle. Both winners come
  // from prefix counts of the requests, so the second choice does not wait for the first.
  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;

  typedef struct packed {
    logic [N-1:0] one;  // at least one request below the bit
    logic [N-1:0] two;  // at least two requests below the bit
  } below_t;

  function automatic below_t count_below(logic [N-1:0] vec);
    logic   [N-1:0] one;
    logic   [N-1:0] two;
    logic   [N-1:0] one_nxt;
    logic   [N-1:0] two_nxt;
    below_t         result;
    one = vec;
    two = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      one_nxt = one;
      two_nxt = two;
      for (int unsigned index = 0; index < N; index++) begin
        if (index >= (1 << level)) begin
          one_nxt[index] = one[index] | one[index-(1<<level)];
          two_nxt[index] = two[index] | two[index-(1<<level)]
              | (one[index] & one[index-(1<<level)]);
        end
      end
      one = one_nxt;
      two = two_nxt;
    end
    for (int unsigned index = 0; index < N; index++) begin
      result.one[index] = (index == 0) ? 1'b0 : one[index-1];
      result.two[index] = (index == 0) ? 1'b0 : two[index-1];
    end
    return result;
  endfunction

  function automatic logic [IDX_W-1:0] index_of(logic [N-1:0] onehot);
    logic [IDX_W-1:0] index_found;
    index_found = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (onehot[index]) begin
        index_found = index_found | IDX_W'(index);
      end
    end
    return index_found;
  endfunction

  logic   [    N-1:0] above_r;  // requesters after the last one served
  logic   [    N-1:0] above_nxt;
  logic   [    N-1:0] masked;
  logic   [    N-1:0] unmasked;
  below_t             masked_below;
  // Only the first of the others is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  below_t             unmasked_below;
  /* verilator lint_on UNUSEDSIGNAL */
  below_t             want_below;
  logic   [    N-1:0] masked_first;
  logic   [    N-1:0] masked_second;
  logic   [    N-1:0] unmasked_first;
  logic   [    N-1:0] want_first;
  logic   [    N-1:0] want_second;
  logic               masked_any;
  logic               masked_two;
  logic   [    N-1:0] first_grant;
  logic   [    N-1:0] second_grant;
  logic   [    N-1:0] grant;
  logic   [IDX_W-1:0] first_idx;
  logic   [IDX_W-1:0] second_idx;
  logic   [IDX_W-1:0] grant_idx;
  logic               first_valid;
  logic               second_valid;
  logic               grant_valid;
  logic               dropped;
  logic               open;
  logic               vetoed;

  assign open = !valid_r || i_ready;

  // Requesters above the last one served go first, then the others, each group from bit 0 up.
  assign masked = i_want & above_r;
  assign unmasked = i_want & ~above_r;
  assign masked_below = count_below(masked);
  assign unmasked_below = count_below(unmasked);
  assign want_below = count_below(i_want);

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      masked_first[index] = masked[index] && !masked_below.one[index];
      masked_second[index] = masked[index] && masked_below.one[index] && !masked_below.two[index];
      unmasked_first[index] = unmasked[index] && !unmasked_below.one[index];
      want_first[index] = i_want[index] && !want_below.one[index];
      want_second[index] = i_want[index] && want_below.one[index] && !want_below.two[index];
    end
  end

  assign masked_any = |masked;
  assign masked_two = |masked_second;

  // FIRST AND SECOND WINNERS
  assign first_grant = masked_any ? masked_first : want_first;
  assign second_grant = masked_two ? masked_second : masked_any ? unmasked_first : want_second;
  assign first_idx = index_of(first_grant);
  assign second_idx = index_of(second_grant);
  assign first_valid = |i_want;
  assign second_valid = |second_grant;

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
