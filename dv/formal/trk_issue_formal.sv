// Tracker issue choice: one load, only of a requester, and a held requester within N - 1 loads
module rpf_trk_issue_formal #(
    parameter int unsigned N = 4,
    parameter int unsigned PAYLOAD_W = 3,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [        N-1:0]                i_want,
    input logic [        N-1:0]                i_veto,
    input logic [        N-1:0]                i_drop,
    input logic [        N-1:0][PAYLOAD_W-1:0] i_payload,
    input logic                                i_bypass_valid,
    input logic [    IDX_W-1:0]                i_bypass_idx,
    input logic [PAYLOAD_W-1:0]                i_bypass_payload,
    input logic                                i_ready
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  typedef logic [PAYLOAD_W-1:0] payload_t;

  payload_t         payload      [N];
  logic             valid;
  payload_t         out_payload;
  logic     [N-1:0] load;
  logic             bypass_taken;
  logic     [N-1:0] accept;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      payload[index] = i_payload[index];
    end
  end

  rpf_trk_issue #(
      .N(N),
      .PAYLOAD_T(payload_t)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_want          (i_want),
      .i_veto          (i_veto),
      .i_drop          (i_drop),
      .i_payload       (payload),
      .i_bypass_valid  (i_bypass_valid),
      .i_bypass_idx    (i_bypass_idx),
      .i_bypass_payload(i_bypass_payload),
      .i_ready         (i_ready),
      .o_valid         (valid),
      .o_payload       (out_payload),
      .o_load          (load),
      .o_bypass_taken  (bypass_taken),
      .o_accept        (accept)
  );

  // RESET FIRST
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // ENVIRONMENT
  // The tracker drops at most one requester in a cycle.
  logic [N-1:0] dropped_want;
  logic         drop_single;

  assign dropped_want = i_want & i_drop;
  assign drop_single  = (dropped_want & (dropped_want - 1'b1)) == '0;

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (drop_single);
  end
`endif

  // OUTPUT REGISTER MODEL
  logic                 open;
  logic                 model_valid_r;
  payload_t             model_payload_r;
  logic     [IDX_W-1:0] model_idx_r;
  logic     [IDX_W-1:0] load_idx;
  payload_t             load_payload;

  assign open = !valid || i_ready;

  always_comb begin
    load_idx = '0;
    load_payload = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (load[index]) begin
        load_idx = load_idx | IDX_W'(index);
        load_payload = load_payload | payload[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_valid_r <= 1'b0;
    end else if (open) begin
      model_valid_r <= (load != '0) || bypass_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open && (load != '0)) begin
      model_payload_r <= load_payload;
      model_idx_r <= load_idx;
    end else if (bypass_taken) begin
      model_payload_r <= i_bypass_payload;
      model_idx_r <= i_bypass_idx;
    end
  end

  // ONE LOAD, ONLY OF A REQUESTER
  // An entry is loaded only while it asks and is neither vetoed nor dropped. Another requester
  // that is not dropped is loaded in its place unless a veto empties the register, and the
  // bypass is taken exactly when no requester is left after the drop.
  logic [N-1:0] eligible;
  logic [N-1:0] accept_expected;
  logic         one_load;
  logic         load_eligible;
  logic         no_idle;
  logic         bypass_rule;
  logic         register_ok;

  assign eligible = i_want & ~i_veto & ~i_drop;
  assign one_load = ((load & (load - 1'b1)) == '0) && !(bypass_taken && (load != '0))
      && ((accept & (accept - 1'b1)) == '0);
  assign load_eligible = (load & ~eligible) == '0;
  assign no_idle = !open || ((i_want & ~i_drop) == '0) || ((i_want & i_veto) != '0) || (load != '0);
  assign bypass_rule = bypass_taken == (open && i_bypass_valid && ((i_want & ~i_drop) == '0));

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      accept_expected[index] = valid && i_ready && (model_idx_r == IDX_W'(index));
    end
  end

  assign register_ok = (valid == model_valid_r) && (!valid || (out_payload == model_payload_r))
      && (accept == accept_expected);

  // LOADS OF OTHERS WHILE A REQUESTER WAITS
  // The count restarts when the requester is loaded, stops asking, or is vetoed or dropped.
  logic [WAIT_W-1:0] waited_r    [N];
  logic [     N-1:0] restart;
  logic [     N-1:0] passed_over;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      restart[index] = !i_want[index] || i_veto[index] || i_drop[index] || load[index];
      passed_over[index] = !restart[index] && (load != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < N; index++) begin
      if (!i_rst_n || restart[index]) begin
        waited_r[index] <= '0;
      end else if (passed_over[index] && (waited_r[index] != WAIT_W'(N))) begin
        waited_r[index] <= waited_r[index] + 1'b1;
      end
    end
  end

  logic [N-1:0] in_bound;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      in_bound[index] = waited_r[index] < WAIT_W'(N);
    end
  end

  // INDUCTION STRENGTHENING
  // The mask holds the requesters above the last one chosen, a run of ones up to the top. The
  // loads that passed a waiting requester were choices further round the ring from it than the
  // last one, and the register holds what the model holds.
  logic                mask_shape;
  int unsigned         last_chosen;
  logic        [N-1:0] ring_ok;
  logic                index_ok;

  always_comb begin
    mask_shape  = 1'b1;
    last_chosen = N - 1;
    for (int unsigned index = 1; index < N; index++) begin
      if (u_issue.above_r[index-1] && !u_issue.above_r[index]) begin
        mask_shape = 1'b0;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      if (u_issue.above_r[index]) begin
        last_chosen = last_chosen - 1;
      end
    end
    for (int unsigned index = 0; index < N; index++) begin
      ring_ok[index] = (waited_r[index] == '0)
          || ((last_chosen + N - index) % N >= int'(waited_r[index]));
    end
  end

  assign index_ok = !valid || (u_issue.idx_r == model_idx_r);

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_one_load : assert (one_load);
      f_load_eligible : assert (load_eligible);
      f_no_idle : assert (no_idle);
      f_bypass : assert (bypass_rule);
      f_register : assert (register_ok);
      f_bound : assert (&in_bound);
      f_mask : assert (mask_shape && (&ring_ok) && index_ok);
    end
  end

`ifndef FORMAL
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_single |-> one_load);

  a_load_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_single |-> load_eligible);

  a_no_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_single |-> no_idle);

  a_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_single |-> bypass_rule);

  a_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) register_ok);

  for (genvar index = 0; index < N; index++) begin : g_twin
    a_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_over[index] |-> waited_r[index] < WAIT_W'(N - 1));
  end

  a_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_shape && (&ring_ok) && index_ok);
`endif

endmodule
