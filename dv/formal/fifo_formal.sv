// FIFO against a shift-register queue model: nothing lost, nothing duplicated, order kept
module rpf_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push_ready;
  logic               pop_valid;
  logic [WIDTH-1:0]   pop_data;
  logic [COUNT_W-1:0] count;

  rpf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  // RESET FIRST
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // QUEUE MODEL
  logic               push;
  logic               pop;
  logic [WIDTH-1:0]   model_r    [DEPTH];
  logic [WIDTH-1:0]   model_nxt  [DEPTH];
  logic [COUNT_W-1:0] model_count_r;
  logic [COUNT_W-1:0] model_count_nxt;
  logic [COUNT_W-1:0] model_kept;

  assign push = i_push_valid && push_ready;
  assign pop  = pop_valid && i_pop_ready;

  always_comb begin
    model_kept = model_count_r - COUNT_W'(pop);
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      model_nxt[slot] = pop ? ((slot + 1 < DEPTH) ? model_r[slot+1] : model_r[slot]) : model_r[slot];
      if (push && (COUNT_W'(slot) == model_kept)) begin
        model_nxt[slot] = i_push_data;
      end
    end
    model_count_nxt = model_kept + COUNT_W'(push);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_nxt;
    end
    model_r <= model_nxt;
  end

  // INDUCTION STRENGTHENING
  // Entry slot of the model sits at the FIFO's head plus slot, modulo the depth.
  function automatic logic [PTR_W-1:0] entry_of(logic [PTR_W-1:0] head, int unsigned slot);
    int unsigned index;
    index = int'(head) + slot;
    if (index >= DEPTH) begin
      index = index - DEPTH;
    end
    return PTR_W'(index);
  endfunction

  logic entries_match;
  logic tail_matches;

  always_comb begin
    entries_match = 1'b1;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if ((COUNT_W'(slot) < model_count_r)
          && (u_fifo.entries[entry_of(u_fifo.head_r, slot)] != model_r[slot])) begin
        entries_match = 1'b0;
      end
    end
  end

  assign tail_matches = (u_fifo.tail_r == entry_of(u_fifo.head_r, int'(model_count_r) % DEPTH))
      && (u_fifo.head_r <= PTR_W'(DEPTH - 1));

  // PROPERTIES
  // The same properties as one-expression assertions for the proof and as concurrent assertions
  // for simulation.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_count : assert (count == model_count_r && model_count_r <= COUNT_W'(DEPTH));
      f_ready : assert (push_ready == (model_count_r != COUNT_W'(DEPTH)));
      f_valid : assert (pop_valid == (model_count_r != '0));
      f_order : assert (!pop_valid || pop_data == model_r[0]);
      f_entries : assert (entries_match && tail_matches);
    end
  end

`ifndef FORMAL
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_count_r);

  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      model_count_r != COUNT_W'(DEPTH) |-> push_ready);

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_count_r != '0 |-> pop_valid);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid |-> pop_data == model_r[0]);

  a_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_match && tail_matches);
`endif

endmodule
