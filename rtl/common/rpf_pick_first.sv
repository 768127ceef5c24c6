// Lowest set bit of a vector, found by a balanced tree
module rpf_pick_first #(
    parameter int unsigned N = 64,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic [IDX_W-1:0] o_idx,
    output logic             o_valid
);

  localparam int unsigned LEVELS = $clog2(N);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = 2 * LEAVES - 1;

  // Heap order: node k has children 2k+1 (lower half) and 2k+2, and leaf j is node LEAVES-1+j.
  logic [NODES-1:0] node_valid;
  logic [IDX_W-1:0] node_idx[NODES]  /*verilator split_var*/;  // no false loop under coverage

  // LEAVES
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < N) begin : g_used
      assign node_valid[LEAVES-1+leaf] = i_vec[leaf];
    end else begin : g_pad
      assign node_valid[LEAVES-1+leaf] = 1'b0;
    end
    assign node_idx[LEAVES-1+leaf] = '0;
  end

  // TREE
  // A node at height h takes the lower child when it has a bit set, else the upper child with index
  // bit h-1 set.
  for (genvar depth = 0; depth < LEVELS; depth++) begin : g_level
    for (genvar node = (1 << depth) - 1; node < (1 << (depth + 1)) - 1; node++) begin : g_node
      localparam logic [IDX_W-1:0] UPPER_BIT = IDX_W'(1) << (LEVELS - 1 - depth);
      assign node_valid[node] = node_valid[2*node+1] | node_valid[2*node+2];
      assign node_idx[node] = node_valid[2*node+1] ? node_idx[2*node+1]
                                                   : (node_idx[2*node+2] | UPPER_BIT);
    end
  end

  assign o_valid = node_valid[0];
  assign o_idx   = node_idx[0];

  // ASSERTIONS
  // An unknown input passes, so a four-state simulator does not fail on X before reset.
  always_comb begin
    assert final ($isunknown(i_vec) || o_valid == (|i_vec));
    assert final ($isunknown(i_vec) || !o_valid || i_vec[o_idx]);
    assert final ($isunknown(i_vec) || (i_vec & ((N'(1) << o_idx) - N'(1))) == '0);
  end

endmodule
