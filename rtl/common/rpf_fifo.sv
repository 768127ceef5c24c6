// First-word fall-through FIFO in flops
module rpf_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push_valid,
    output logic                       o_push_ready,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_pop_valid,
    input  logic                       i_pop_ready,
    output logic [          WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  // Ready depends on the count alone, so a push is refused when full even if a pop leaves in the
  // same cycle. This keeps o_push_ready off the i_pop_ready path. Full throughput needs DEPTH >= 2.
  logic push;
  logic pop;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  assign o_push_ready = (count_r != COUNT_W'(DEPTH));
  assign o_pop_valid = (count_r != '0);
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // POINTERS
  assign head_nxt = !pop ? head_r : (head_r == LAST) ? '0 : head_r + 1'b1;
  assign tail_nxt = !push ? tail_r : (tail_r == LAST) ? '0 : tail_r + 1'b1;
  assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // STORAGE
  logic [WIDTH-1:0] entries[DEPTH];

  always_ff @(posedge i_clk) begin
    if (push) begin
      entries[tail_r] <= i_push_data;
    end
  end

  assign o_pop_data = entries[head_r];
  assign o_count = count_r;

  // ASSERTIONS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < COUNT_W'(DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  if (DEPTH + 1 < (1 << COUNT_W)) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  end

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0 || count_r == COUNT_W'(DEPTH)) == (head_r == tail_r));

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ));

endmodule
