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
  // A balanced tree keeps the candidate with the higher rank at every node.
  logic      [NODES-1:0] node_valid;
  rank_t                 node_rank  [NODES];
  atm_line_t             node_line  [NODES];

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

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    logic take_upper;

    assign take_upper = node_valid[2*node+2]
        && (!node_valid[2*node+1] || (node_rank[2*node+2] > node_rank[2*node+1]));
    assign node_valid[node] = node_valid[2*node+1] || node_valid[2*node+2];
    assign node_rank[node] = take_upper ? node_rank[2*node+2] : node_rank[2*node+1];
    assign node_line[node] = take_upper ? node_line[2*node+2] : node_line[2*node+1];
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
`endif

  a_pick_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_valid |-> i_candidates[o_pick]);

endmodule
