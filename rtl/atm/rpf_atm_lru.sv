// Recency ranks of the atomic lines and the least recently used of a candidate set
module rpf_atm_lru
  import rpf_core_pkg::*;
  import rpf_atm_pkg::*;
#(
    parameter int unsigned L = NUM_ATM_LINES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_use_valid,
    input atm_line_t i_use_line,

    input  logic      [L-1:0] i_candidates,
    output atm_line_t         o_pick,
    output logic              o_pick_valid
);

  localparam int unsigned LEVELS = $clog2(L);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = 2 * LEAVES - 1;

  // RANKS
  // The ranks are a permutation of 0 to L-1, 0 for the line used last. A use is applied a cycle
  // late from a register, which keeps the rank compare off the ALU path.
  rank_t     rank_r      [L];
  logic      use_valid_r;
  atm_line_t use_line_r;
  rank_t     use_rank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_valid_r <= 1'b0;
    end else begin
      use_valid_r <= i_use_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    use_line_r <= i_use_line;
  end

  assign use_rank = rank_r[use_line_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned line = 0; line < L; line++) begin
        rank_r[line] <= rank_t'(line);
      end
    end else if (use_valid_r) begin
      for (int unsigned line = 0; line < L; line++) begin
        if (atm_line_t'(line) == use_line_r) begin
          rank_r[line] <= '0;
        end else if (rank_r[line] < use_rank) begin
          rank_r[line] <= rank_r[line] + 1'b1;
        end
      end
    end
  end

  // OLDEST CANDIDATE
  // A balanced tree keeps the candidate with the higher rank at every node. The nodes at depth
  // CUT are registered to keep the tree inside a cycle, so the pick names the oldest candidate of
  // the cycle before.
  localparam int unsigned CUT = LEVELS / 2;
  localparam int unsigned CUTS = 1 << CUT;

  logic      [NODES-1:0] node_valid;
  rank_t                 node_rank  [NODES];
  atm_line_t             node_line  [NODES];
  logic      [NODES-1:1] view_valid;  // what the parent reads, registered at depth CUT
  rank_t                 view_rank  [1:NODES-1];
  atm_line_t             view_line  [1:NODES-1];
  logic      [ CUTS-1:0] cut_valid_r;
  rank_t                 cut_rank_r [CUTS];
  atm_line_t             cut_line_r [CUTS];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < L) begin : g_used
      assign node_valid[LEAVES-1+leaf] = i_candidates[leaf];
      assign node_rank[LEAVES-1+leaf]  = rank_r[leaf];
    end else begin : g_pad
      assign node_valid[LEAVES-1+leaf] = 1'b0;
      assign node_rank[LEAVES-1+leaf]  = '0;
    end
    assign node_line[LEAVES-1+leaf] = atm_line_t'(leaf);
  end

  for (genvar node = 1; node < NODES; node++) begin : g_view
    if ($clog2(node + 2) - 1 == CUT) begin : g_cut
      assign view_valid[node] = cut_valid_r[node-(CUTS-1)];
      assign view_rank[node]  = cut_rank_r[node-(CUTS-1)];
      assign view_line[node]  = cut_line_r[node-(CUTS-1)];
    end else begin : g_through
      assign view_valid[node] = node_valid[node];
      assign view_rank[node]  = node_rank[node];
      assign view_line[node]  = node_line[node];
    end
  end

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    logic take_upper;

    assign take_upper = view_valid[2*node+2]
        && (!view_valid[2*node+1] || (view_rank[2*node+2] > view_rank[2*node+1]));
    assign node_valid[node] = view_valid[2*node+1] || view_valid[2*node+2];
    assign node_rank[node] = take_upper ? view_rank[2*node+2] : view_rank[2*node+1];
    assign node_line[node] = take_upper ? view_line[2*node+2] : view_line[2*node+1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r <= '0;
    end else begin
      cut_valid_r <= node_valid[CUTS-1+:CUTS];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned cut = 0; cut < CUTS; cut++) begin
      cut_rank_r[cut] <= node_rank[CUTS-1+cut];
      cut_line_r[cut] <= node_line[CUTS-1+cut];
    end
  end

  assign o_pick = node_line[0];
  assign o_pick_valid = node_valid[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [L-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int unsigned line = 0; line < L; line++) begin
      rank_seen[rank_r[line]] = 1'b1;
    end
  end

  a_ranks_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rank_seen);

  // The pick is the candidate of last cycle that no other candidate outranked in that cycle.
  logic  [L-1:0] candidates_r;
  rank_t         rank_past_r  [L];
  logic  [L-1:0] outranked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidates_r <= '0;
    end else begin
      candidates_r <= i_candidates;
    end
  end

  always_ff @(posedge i_clk) begin
    rank_past_r <= rank_r;
  end

  always_comb begin
    for (int unsigned line = 0; line < L; line++) begin
      outranked[line] = candidates_r[line] && (rank_past_r[line] > rank_past_r[o_pick]);
    end
  end

  a_pick_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_valid |-> candidates_r[o_pick]);

  a_pick_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_valid |-> outranked == '0);

  a_pick_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_valid == (candidates_r != '0));
`endif

endmodule
