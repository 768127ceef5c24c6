// Requests held under Retry and banked credit grants, per credit type
module rpf_retry_bank
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_fab_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_retry_valid,
    input pcrd_type_e i_retry_type,
    input trk_id_t i_retry_entry,
    input logic i_grant_valid,
    input pcrd_type_e i_grant_type,
    input logic i_spend_valid,  // a new request went without AllowRetry
    input pcrd_type_e i_spend_type,
    output logic [NUM_PCRD_TYPES-1:0] o_banked,
    output logic o_reissue_valid,
    output trk_id_t o_reissue_entry
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(RETRY_DEPTH + 1);

  logic        [NUM_PCRD_TYPES-1:0]                    push;
  logic        [NUM_PCRD_TYPES-1:0]                    push_ready;
  logic        [NUM_PCRD_TYPES-1:0]                    queued;
  logic        [NUM_PCRD_TYPES-1:0]                    pop;
  trk_id_t     [NUM_PCRD_TYPES-1:0]                    head;
  logic        [NUM_PCRD_TYPES-1:0][QUEUE_COUNT_W-1:0] queue_count;
  bank_count_t [NUM_PCRD_TYPES-1:0]                    bank_r;
  logic        [NUM_PCRD_TYPES-1:0]                    bank_add;
  logic        [NUM_PCRD_TYPES-1:0]                    bank_spend;

  // QUEUES AND BANKS
  for (genvar pcrd = 0; pcrd < NUM_PCRD_TYPES; pcrd++) begin : g_type
    assign push[pcrd] = i_retry_valid && (i_retry_type == pcrd_type_e'(pcrd));
    assign pop[pcrd] = i_grant_valid && (i_grant_type == pcrd_type_e'(pcrd)) && queued[pcrd];
    assign bank_add[pcrd] = i_grant_valid && (i_grant_type == pcrd_type_e'(pcrd)) && !queued[pcrd];
    assign bank_spend[pcrd] = i_spend_valid && (i_spend_type == pcrd_type_e'(pcrd));

    rpf_fifo #(
        .WIDTH(TRK_ID_W),
        .DEPTH(RETRY_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(push[pcrd]),
        .o_push_ready(push_ready[pcrd]),
        .i_push_data (i_retry_entry),
        .o_pop_valid (queued[pcrd]),
        .i_pop_ready (pop[pcrd]),
        .o_pop_data  (head[pcrd]),
        .o_count     (queue_count[pcrd])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_r[pcrd] <= '0;
      end else begin
        bank_r[pcrd] <= bank_r[pcrd] + BANK_COUNT_W'(bank_add[pcrd])
            - BANK_COUNT_W'(bank_spend[pcrd]);
      end
    end

    assign o_banked[pcrd] = bank_r[pcrd] != '0;
  end

  // REISSUE
  logic    reissue_valid_r;
  trk_id_t reissue_entry_r;
  trk_id_t reissue_entry_nxt;

  always_comb begin
    reissue_entry_nxt = reissue_entry_r;
    for (int unsigned pcrd = 0; pcrd < NUM_PCRD_TYPES; pcrd++) begin
      if (pop[pcrd]) reissue_entry_nxt = head[pcrd];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reissue_valid_r <= 1'b0;
      reissue_entry_r <= '0;
    end else begin
      reissue_valid_r <= |pop;
      reissue_entry_r <= reissue_entry_nxt;
    end
  end

  assign o_reissue_valid = reissue_valid_r;
  assign o_reissue_entry = reissue_entry_r;

  // ASSERTIONS
  a_retry_type_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retry_valid |-> 32'(i_retry_type) < NUM_PCRD_TYPES);

  a_grant_type_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> 32'(i_grant_type) < NUM_PCRD_TYPES);

  a_queue_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & ~push_ready) == '0);

  a_spend_only_banked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_spend & ~o_banked) == '0);

  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pop));

  for (genvar pcrd = 0; pcrd < NUM_PCRD_TYPES; pcrd++) begin : g_assert
    a_bank_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_add[pcrd] |-> bank_r[pcrd] != '1);

    a_held_within_trackers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(queue_count[pcrd]) <= NUM_TRACKERS);
  end

  // COVER POINTS
  c_grant_reissues :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |pop);

  c_grant_banked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |bank_add);

  c_banked_grant_spent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |bank_spend);

endmodule
