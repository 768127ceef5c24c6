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
    output logic                             o_evt_parity,
    output err_event_t                       o_err_pair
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

  // PAIRED POISON
  // Poison and a word parity error of one RXDAT beat arrive together. The poison record then rides
  // with the parity record, so both reach the register file in the same cycle.
  logic       pair_arrive;
  err_event_t pair_in;
  err_event_t pair_oldest_r;
  err_event_t pair_newest_r;

  assign pair_arrive = i_err[ESRC_DAT_WORD].valid && i_err[ESRC_DAT_POISON].valid;
  assign pair_in = pair_arrive ? i_err[ESRC_DAT_POISON] : '0;

  for (genvar source = 0; source < NUM_ERR_SOURCES; source++) begin : g_source
    logic arrive;

    if (source == ESRC_DAT_POISON) begin : g_poison
      assign arrive = i_err[source].valid && !pair_arrive;
    end else begin : g_other
      assign arrive = i_err[source].valid;
    end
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

  always_ff @(posedge i_clk) begin
    if (grant[ESRC_DAT_WORD] && count_r[ESRC_DAT_WORD] > ERR_COUNT_W'(1)) begin
      pair_oldest_r <= pair_newest_r;
    end else if (i_err[ESRC_DAT_WORD].valid && (!pending[ESRC_DAT_WORD] ||
                 (last_one[ESRC_DAT_WORD] && grant[ESRC_DAT_WORD]))) begin
      pair_oldest_r <= pair_in;
    end
    if (i_err[ESRC_DAT_WORD].valid) begin
      pair_newest_r <= pair_in;
    end
  end

  // REPORT
  // The record is selected by the one-hot grant, so no index can run past the six sources.
  err_event_t err_r;
  err_event_t pair_r;
  err_event_t granted;

  always_comb begin
    granted = '0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      granted |= grant[source] ? oldest_r[source] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r  <= '0;
      pair_r <= '0;
    end else begin
      err_r  <= granted;
      pair_r <= grant[ESRC_DAT_WORD] ? pair_oldest_r : '0;
    end
  end

  assign o_err = err_r;
  assign o_err_pair = pair_r;
  assign o_evt_parity = err_r.valid && (err_r.err inside {ERR_HDR_PARITY, ERR_DATA_PARITY});

  // ASSERTIONS
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_matches_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant == (grant_valid ? NUM_ERR_SOURCES'(1) << grant_idx : '0));

  a_pair_with_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_r.valid |-> err_r.valid && (err_r.err == ERR_DATA_PARITY) && (pair_r.err == ERR_POISON));

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost == '0)
  else $warning("rpf_fab_err: an error report was lost to overflow");

endmodule
