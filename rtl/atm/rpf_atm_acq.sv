// Acquisitions, far atomics, fill capture and claimed writebacks of the atomic unit
module rpf_atm_acq
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_atm_pkg::*;
#(
    parameter int unsigned L = NUM_ATM_LINES
) (
    input logic i_clk,
    input logic i_rst_n,

    // LINES
    input  logic      [L-1:0] i_acq_wait,
    input  logic      [L-1:0] i_far_wait,
    input  granule_t          i_granule  [L],
    input  line_id_t          i_data_line[L],
    input  logic      [L-1:0] i_wb_wait,

    // PICK
    output atm_line_t o_pick_line,
    output logic      o_pick_valid,
    input  logic      i_pick_poisoned,
    output logic      o_load,
    output logic      o_far_skip,

    // TRACKER
    output logic      o_acq_valid,
    input  logic      i_acq_ready,
    output atm_acq_t  o_acq,
    input  line_id_t  i_acq_fill_line,
    output logic      o_far_valid,
    input  logic      i_far_ready,
    output atm_far_t  o_far,
    output atm_line_t o_far_line,
    input  logic      i_pending_next,  // admission or line state asking for an offer next cycle
    output logic      o_pending,
    output logic      o_wb_valid,
    input  logic      i_wb_ready,
    output rcl_wb_t   o_wb,
    output logic      o_wb_fire,
    output atm_line_t o_wb_line,

    // FILLS
    input  logic      i_fill_valid,
    input  line_id_t  i_fill_line,
    input  logic      i_fill_beat,
    input  logic      i_tmo_acq,
    input  atm_line_t i_tmo_line,
    output logic      o_tap,
    output atm_line_t o_tap_line
);

  // ACQUISITIONS AND FAR ATOMICS
  // Both enter the tracker on one admission channel, so they share one offer register. A far
  // queue head whose operand or compare value is poisoned is answered at the pick instead.
  logic      acq_valid_r;
  logic      acq_far_r;
  atm_line_t acq_line_r;
  granule_t  acq_granule_r;
  logic      pending_r;
  atm_line_t acq_pick;
  logic      acq_pick_valid;
  logic      acq_pick_far;
  logic      acq_pick_poison;
  logic      acq_load;
  logic      acq_fire;

  rpf_pick_first #(
      .N(L)
  ) u_pick_acq (
      .i_vec  (i_acq_wait),
      .o_idx  (acq_pick),
      .o_valid(acq_pick_valid)
  );

  assign acq_pick_far = i_far_wait[acq_pick];
  assign acq_pick_poison = acq_pick_far && i_pick_poisoned;
  assign acq_fire = acq_valid_r && (acq_far_r ? i_far_ready : i_acq_ready);
  assign acq_load = acq_pick_valid && !acq_pick_poison && (!acq_valid_r || acq_fire);

  assign o_pick_line = acq_pick;
  assign o_pick_valid = acq_pick_valid;
  assign o_load = acq_load;
  assign o_far_skip = acq_pick_valid && acq_pick_poison && (!acq_valid_r || acq_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_valid_r <= 1'b0;
    end else if (acq_load) begin
      acq_valid_r <= 1'b1;
    end else if (acq_fire) begin
      acq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acq_load) begin
      acq_line_r <= acq_pick;
      acq_far_r <= acq_pick_far;
      acq_granule_r <= i_granule[acq_pick];
    end
  end

  // Offers and the pending flag leave from registers, because the tracker decodes them in the
  // cycle it admits them. Pending is set a cycle ahead from the next line states.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= i_pending_next || acq_load || (acq_valid_r && !acq_fire);
    end
  end

  assign o_acq_valid = acq_valid_r && !acq_far_r;
  assign o_acq.line = acq_line_r;
  assign o_acq.granule = acq_granule_r;
  assign o_far_valid = acq_valid_r && acq_far_r;
  assign o_far_line = acq_line_r;
  assign o_pending = pending_r;

  // The tracker admits a far atomic by line and granule and reads the rest through its lookup.
  always_comb begin
    o_far = '0;
    o_far.line = acq_line_r;
    o_far.addr = {acq_granule_r, GRANULE_OFFSET'(0)};
  end

  // FILL CAPTURE
  // Beats are matched by their line-buffer line, which maps back to the acquiring line.
  logic      [NUM_LINES-1:0] map_valid_r;
  atm_line_t                 map_line_r  [NUM_LINES];
  line_id_t                  fill_line_r [L];
  logic      [        1:0]   tapped_r    [L];
  logic                      tap;
  atm_line_t                 tap_line;

  assign tap = i_fill_valid && map_valid_r[i_fill_line];
  assign tap_line = map_line_r[i_fill_line];
  assign o_tap = tap;
  assign o_tap_line = tap_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= '0;
    end else begin
      if (tap && (tapped_r[tap_line] != 2'b00)) begin
        map_valid_r[i_fill_line] <= 1'b0;
      end
      if (i_tmo_acq) begin
        map_valid_r[fill_line_r[i_tmo_line]] <= 1'b0;
      end
      if (acq_fire && !acq_far_r) begin
        map_valid_r[i_acq_fill_line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acq_fire && !acq_far_r) begin
      map_line_r[i_acq_fill_line] <= acq_line_r;
      fill_line_r[acq_line_r] <= i_acq_fill_line;
    end
    if (acq_load) begin
      tapped_r[acq_pick] <= 2'b00;
    end
    if (tap) begin
      tapped_r[tap_line][i_fill_beat] <= 1'b1;
    end
  end

  // CLAIMED WRITEBACKS
  // The offer leaves from a register, because the tracker matches its granule against every entry
  // and feeds the match into its TXREQ choice. The line in the register is kept off the pick.
  logic      [L-1:0] wb_candidates;
  atm_line_t         wb_pick;
  logic              wb_any;
  logic              wb_valid_r;
  atm_line_t         wb_line_r;
  rcl_wb_t           wb_r;
  logic              wb_fire;
  logic              wb_load;

  always_comb begin
    wb_candidates = i_wb_wait;
    if (wb_valid_r) begin
      wb_candidates[wb_line_r] = 1'b0;
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_wb (
      .i_vec  (wb_candidates),
      .o_idx  (wb_pick),
      .o_valid(wb_any)
  );

  assign wb_fire = wb_valid_r && i_wb_ready;
  assign wb_load = wb_any && (!wb_valid_r || wb_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else if (wb_load) begin
      wb_valid_r <= 1'b1;
    end else if (wb_fire) begin
      wb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_load) begin
      wb_line_r <= wb_pick;
      wb_r.granule <= i_granule[wb_pick];
      wb_r.line <= i_data_line[wb_pick];
    end
  end

  assign o_wb_valid = wb_valid_r;
  assign o_wb = wb_r;
  assign o_wb_fire = wb_fire;
  assign o_wb_line = wb_line_r;

  // ASSERTIONS
  a_acq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acq_valid && !i_acq_ready |=> o_acq_valid && $stable(
      o_acq
  ));

  a_far_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_far_valid && !i_far_ready |=> o_far_valid && $stable(
      o_far_line
  ));

  a_wb_offer_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid |-> i_wb_wait[wb_line_r] && (o_wb.granule == i_granule[wb_line_r])
                   && (o_wb.line == i_data_line[wb_line_r]));

  a_wb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ));

  a_offer_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_acq_valid && o_far_valid));

  a_tap_unmapped_after_tmo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tmo_acq |=> !(map_valid_r[fill_line_r[$past(i_tmo_line)]]
                    && (map_line_r[fill_line_r[$past(i_tmo_line)]] == $past(i_tmo_line))));

endmodule
