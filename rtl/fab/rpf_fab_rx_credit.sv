// Link credits handed to the home for one RX buffer
module rpf_fab_rx_credit #(
    parameter int unsigned CREDITS = 8,
    parameter int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_enable,
    input  logic [1:0] i_return,      // buffer entries freed this cycle
    input  logic       i_withhold,
    input  logic       i_flit_valid,
    output logic       o_lcrd
);

  // CREDITS NOT AT THE HOME
  logic [COUNT_W-1:0] held_r;
  logic [COUNT_W-1:0] held_nxt;
  logic               give;
  logic               lcrd_r;

  assign give     = i_enable && (held_r != '0) && !i_withhold;
  assign held_nxt = held_r - COUNT_W'(give) + COUNT_W'(i_return);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= COUNT_W'(CREDITS);
      lcrd_r <= 1'b0;
    end else begin
      held_r <= held_nxt;
      lcrd_r <= give;
    end
  end

  assign o_lcrd = lcrd_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] at_home_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_home_r <= '0;
    end else begin
      at_home_r <= at_home_r + COUNT_W'(lcrd_r) - COUNT_W'(i_flit_valid);
    end
  end

  a_flit_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flit_valid |-> at_home_r != '0)
  else $error("rpf_fab_rx_credit: flit arrived without a link credit");

  a_held_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= COUNT_W'(CREDITS));

  a_credits_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) + 32'(at_home_r) <= CREDITS);
`endif

endmodule
