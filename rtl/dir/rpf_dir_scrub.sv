// Scrub pacing and the scrub read that follows an error injection
module rpf_dir_scrub
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_enable,
    input  logic                     i_scrub_enable,
    input  logic [SCRUB_TIMER_W-1:0] i_interval,
    input  logic                     i_inj_land_valid,
    input  set_t                     i_inj_land_set,
    output logic                     o_valid,
    input  logic                     i_ready,
    output set_t                     o_set
);

  // INTERVAL TIMER
  logic [SCRUB_TIMER_W-1:0] timer_r;
  logic [SCRUB_TIMER_W-1:0] timer_nxt;
  logic                     tick;

  assign tick = i_enable && i_scrub_enable && ({1'b0, timer_r} + 1'b1 >= {1'b0, i_interval});

  always_comb begin
    if (!i_enable || !i_scrub_enable || tick) begin
      timer_nxt = '0;
    end else begin
      timer_nxt = timer_r + 1'b1;
    end
  end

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

  // The read after an injection goes ahead of the paced walk.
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
    if (tick) begin
      paced_nxt = 1'b1;
    end
    if (!i_scrub_enable) begin
      paced_nxt = 1'b0;
    end

    if (take_injected) begin
      injected_nxt = 1'b0;
    end
    if (i_inj_land_valid) begin
      injected_nxt = 1'b1;
      injected_set_nxt = i_inj_land_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      paced_r <= 1'b0;
      pointer_r <= '0;
      injected_r <= 1'b0;
      injected_set_r <= '0;
    end else begin
      timer_r <= timer_nxt;
      paced_r <= paced_nxt;
      pointer_r <= pointer_nxt;
      injected_r <= injected_nxt;
      injected_set_r <= injected_set_nxt;
    end
  end

  // ASSERTIONS
  a_ready_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready |-> o_valid);

  a_idle_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !paced_r);

endmodule
