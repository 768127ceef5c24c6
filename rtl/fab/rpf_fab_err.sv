// Error records of the fabric port, one reported a cycle
module rpf_fab_err
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  err_event_t [NUM_ERR_SOURCES-1:0] i_err,
    output err_event_t                       o_err,
    output logic                             o_evt_parity
);

  // Each source counts its waiting errors and keeps the oldest and the newest
  // record. Past two waiting, the middle records are lost but every error is
  // still reported, with the newest record, up to ERR_COUNT_MAX waiting.
  localparam int unsigned ERR_COUNT_W = 4;
  localparam logic [ERR_COUNT_W-1:0] ERR_COUNT_MAX = '1;

  logic       [        NUM_ERR_SOURCES-1:0]                  pending;
  logic       [        NUM_ERR_SOURCES-1:0]                  grant;
  logic       [        NUM_ERR_SOURCES-1:0]                  lost;
  logic       [        NUM_ERR_SOURCES-1:0]                  last_one;
  logic       [$clog2(NUM_ERR_SOURCES)-1:0]                  grant_idx;
  logic                                                      grant_valid;
  logic       [        NUM_ERR_SOURCES-1:0][ERR_COUNT_W-1:0] count_r;
  err_event_t [        NUM_ERR_SOURCES-1:0]                  oldest_r;
  err_event_t [        NUM_ERR_SOURCES-1:0]                  newest_r;

  rpf_rr_arb #(
      .N(NUM_ERR_SOURCES)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (pending),
      .i_advance    (grant_valid),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  for (genvar source = 0; source < NUM_ERR_SOURCES; source++) begin : g_source
    logic arrive;

    assign arrive = i_err[source].valid;
    assign pending[source] = count_r[source] != '0;
    assign last_one[source] = count_r[source] == ERR_COUNT_W'(1);
    assign lost[source] = arrive && !grant[source] && (count_r[source] == ERR_COUNT_MAX);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[source] <= '0;
      end else if (!lost[source]) begin
        count_r[source] <= count_r[source] + ERR_COUNT_W'(arrive) - ERR_COUNT_W'(grant[source]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (grant[source] && count_r[source] > ERR_COUNT_W'(1)) begin
        oldest_r[source] <= newest_r[source];
      end else if (arrive && (!pending[source] || (last_one[source] && grant[source]))) begin
        oldest_r[source] <= i_err[source];
      end
      if (arrive) begin
        newest_r[source] <= i_err[source];
      end
    end
  end

  // REPORT
  // The record is selected by the one-hot grant, so no index can run past the six sources.
  err_event_t err_r;
  err_event_t granted;

  always_comb begin
    granted = '0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      granted |= grant[source] ? oldest_r[source] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= granted;
    end
  end

  assign o_err = err_r;
  assign o_evt_parity = err_r.valid && (err_r.err inside {ERR_HDR_PARITY, ERR_DATA_PARITY});

  // ASSERTIONS
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_matches_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant == (grant_valid ? NUM_ERR_SOURCES'(1) << grant_idx : '0));

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost == '0)
  else $warning("rpf_fab_err: an error report was lost to overflow");

endmodule
