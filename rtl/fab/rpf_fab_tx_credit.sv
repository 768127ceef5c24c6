// Link credits granted by the home for one TX channel
module rpf_fab_tx_credit
  import rpf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_lcrd,
    input  logic i_take,
    output logic o_avail
);

  logic [TX_CREDIT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + TX_CREDIT_W'(i_lcrd) - TX_CREDIT_W'(i_take);
    end
  end

  assign o_avail = count_r != '0;

  // ASSERTIONS
  a_take_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);

  a_home_within_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lcrd && !i_take |-> count_r < TX_CREDIT_W'(TX_CREDIT_MAX))
  else $error("rpf_fab_tx_credit: home granted more than TX_CREDIT_MAX credits");

endmodule
