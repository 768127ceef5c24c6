// Recall entry allocation and the slot kept free for every directory slice
module rpf_rcl_slots
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic       [    NUM_RECALL-1:0]                 i_valid,
    input  dslice_id_t [    NUM_RECALL-1:0]                 i_dslice,
    input  logic       [NUM_DIR_SLICES-1:0]                 i_alloc_valid,
    input  logic       [NUM_DIR_SLICES-1:0]                 i_release_valid,
    output logic       [NUM_DIR_SLICES-1:0][NUM_RECALL-1:0] o_alloc_onehot,
    output logic       [NUM_DIR_SLICES-1:0]                 o_slot_avail
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned COUNT_W = $clog2(E + 1);
  localparam int unsigned RANK_W = $clog2(D);

  // ALLOCATION
  // Slice d takes the free entry whose rank among the free entries is the number of lower
  // slices allocating in the same cycle. The ranked free entries come from registers alone.
  logic    [E-1:0] free_mask   [D+1];
  logic    [E-1:0] free_onehot [  D];
  rcl_id_t         free_idx    [  D];
  logic    [D-1:0] free_found;
  logic    [D-1:0] alloc_found;

  assign free_mask[0] = ~i_valid;

  for (genvar k = 0; k < D; k++) begin : g_free
    rpf_pick_first #(
        .N(E)
    ) u_pick_free (
        .i_vec  (free_mask[k]),
        .o_idx  (free_idx[k]),
        .o_valid(free_found[k])
    );

    assign free_onehot[k] = free_found[k] ? (E'(1) << free_idx[k]) : '0;
    assign free_mask[k+1] = free_mask[k] & ~free_onehot[k];
  end

  always_comb begin
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int unsigned d = 0; d < D; d++) begin
      o_alloc_onehot[d] = i_alloc_valid[d] ? free_onehot[rank] : '0;
      alloc_found[d] = free_found[rank];
      rank = rank + RANK_W'(i_alloc_valid[d]);
    end
  end

  // SLOT RESERVE
  // A slice with no entry may always take a free one. A slice with entries needs more free
  // entries than the slices without any, and below a margin of one per slice only one such
  // slice may allocate in a cycle, chosen in turn. This keeps one free entry for every empty
  // slice even when several slices allocate together. The entries of each slice are counted,
  // so the reserve does not wait for the allocated entry numbers.
  logic [COUNT_W-1:0] used_r         [D];
  logic [COUNT_W-1:0] used_nxt       [D];
  logic [COUNT_W-1:0] free_count;
  logic [      D-1:0] empty;
  logic [        1:0] turn_r;
  logic [      D-1:0] slot_avail_r;
  logic [      D-1:0] slot_avail_nxt;

  always_comb begin
    logic [COUNT_W-1:0] reserved_others;
    free_count = COUNT_W'(E);
    for (int unsigned d = 0; d < D; d++) begin
      used_nxt[d] = used_r[d] + COUNT_W'(i_alloc_valid[d]) - COUNT_W'(i_release_valid[d]);
      free_count = free_count - used_nxt[d];
      empty[d] = (used_nxt[d] == '0);
    end
    for (int unsigned d = 0; d < D; d++) begin
      reserved_others = '0;
      for (int unsigned other = 0; other < D; other++) begin
        if (other != d) begin
          reserved_others = reserved_others + COUNT_W'(empty[other]);
        end
      end
      if (empty[d]) begin
        slot_avail_nxt[d] = (free_count != '0);
      end else begin
        slot_avail_nxt[d] = (free_count > reserved_others + COUNT_W'(D - 1)) ||
            ((free_count > reserved_others) && (turn_r + 2'd1 == 2'(d)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
      slot_avail_r <= '1;
      for (int unsigned d = 0; d < D; d++) begin
        used_r[d] <= '0;
      end
    end else begin
      turn_r <= turn_r + 2'd1;
      slot_avail_r <= slot_avail_nxt;
      for (int unsigned d = 0; d < D; d++) begin
        used_r[d] <= used_nxt[d];
      end
    end
  end

  assign o_slot_avail = slot_avail_r;

  // ASSERTIONS
  function automatic logic [E-1:0] slice_entries(dslice_id_t dslice);
    logic [E-1:0] vec;
    for (int unsigned e = 0; e < E; e++) begin
      vec[e] = (i_dslice[e] == dslice);
    end
    return vec;
  endfunction

  for (genvar d = 0; d < D; d++) begin : g_assert
    a_alloc_avail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid[d] |-> o_slot_avail[d] && alloc_found[d]);

    a_used_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[d] == COUNT_W'($countones(
        i_valid & slice_entries(DSLICE_W'(d))
    )));

    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid[d] |-> used_r[d] != '0);
  end

endmodule
