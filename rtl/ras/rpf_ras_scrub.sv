// Scrub walk and injection reads of one directory slice
module rpf_ras_scrub
  import rpf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_scrub_enable,
    input  logic i_tick,
    // injection reads: the read that carries the corrupting write, and the one after it
    input  logic i_inj_read,
    input  set_t i_inj_set,
    // read requests to the slice arbiter
    output logic o_valid,
    input  logic i_ready,
    output set_t o_set
);

  // PENDING READS
  logic paced_r;
  logic paced_nxt;
  set_t pointer_r;
  set_t pointer_nxt;
  logic injected_r;
  logic injected_nxt;
  set_t injected_set_r;
  set_t injected_set_nxt;
  logic take_injected;
  logic take_paced;

  // Injection reads go ahead of the paced walk.
  assign o_valid = injected_r || paced_r;
  assign o_set = injected_r ? injected_set_r : pointer_r;
  assign take_injected = i_ready && injected_r;
  assign take_paced = i_ready && !injected_r && paced_r;

  always_comb begin
    paced_nxt = paced_r;
    pointer_nxt = pointer_r;
    injected_nxt = injected_r;
    injected_set_nxt = injected_set_r;

    if (take_paced) begin
      paced_nxt   = 1'b0;
      pointer_nxt = pointer_r + 1'b1;
    end
    if (i_tick) begin
      paced_nxt = 1'b1;
    end
    if (!i_scrub_enable) begin
      paced_nxt = 1'b0;
    end

    // A request in the cycle of a take stays pending, so the read after a landing is never lost.
    if (take_injected) begin
      injected_nxt = 1'b0;
    end
    if (i_inj_read) begin
      injected_nxt = 1'b1;
      injected_set_nxt = i_inj_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paced_r <= 1'b0;
      pointer_r <= '0;
      injected_r <= 1'b0;
      injected_set_r <= '0;
    end else begin
      paced_r <= paced_nxt;
      pointer_r <= pointer_nxt;
      injected_r <= injected_nxt;
      injected_set_r <= injected_set_nxt;
    end
  end

  // ASSERTIONS
  a_ready_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready |-> o_valid);

  a_set_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_inj_read && i_scrub_enable |=> o_valid && $stable(o_set));

  a_walk_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_paced |=> pointer_r == $past(
      pointer_r
  ) + 1'b1);

endmodule
