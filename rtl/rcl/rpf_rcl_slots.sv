// Recall entry allocation from a free list, and the slot kept free for every directory slice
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
    input  rcl_id_t    [NUM_DIR_SLICES-1:0]                 i_release_entry,
    output logic       [NUM_DIR_SLICES-1:0][NUM_RECALL-1:0] o_alloc_onehot,
    output logic       [NUM_DIR_SLICES-1:0]                 o_slot_avail
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned COUNT_W = $clog2(E + 1);
  localparam int unsigned RANK_W = $clog2(D);

  // The ring pointers wrap by overflow.
  if ((1 << RCL_ID_W) != E) begin : g_ring_size
    $error("rpf_rcl_slots: NUM_RECALL must be 2**RCL_ID_W");
  end

  // FREE LIST
  // Free entries wait in a ring in the order of their release. Slice d takes the entry at the
  // head plus the number of lower slices allocating in the same cycle, so an allocation reads
  // the ring registers through one mux instead of searching the valid flags.
  rcl_id_t               list_r                   [E];
  rcl_id_t               list_nxt                 [E];
  rcl_id_t               head_r;
  rcl_id_t               tail_r;
  logic    [COUNT_W-1:0] count_r;  // free entries
  rcl_id_t               offer                    [D];
  logic    [      D-1:0] offer_found;
  logic    [      D-1:0] alloc_found;
  logic    [COUNT_W-1:0] taken;
  logic    [COUNT_W-1:0] returned;

  always_comb begin
    for (int unsigned k = 0; k < D; k++) begin
      offer[k] = list_r[head_r+RCL_ID_W'(k)];
      offer_found[k] = (count_r > COUNT_W'(k));
    end
  end

  always_comb begin
    logic [RANK_W-1:0] rank;
    rank  = '0;
    taken = '0;
    for (int unsigned d = 0; d < D; d++) begin
      o_alloc_onehot[d] = i_alloc_valid[d] ? (E'(1) << offer[rank]) : '0;
      alloc_found[d] = offer_found[rank];
      rank = rank + RANK_W'(i_alloc_valid[d]);
      taken = taken + COUNT_W'(i_alloc_valid[d]);
    end
  end

  // Released entries join at the tail in slice order.
  always_comb begin
    list_nxt = list_r;
    returned = '0;
    for (int unsigned d = 0; d < D; d++) begin
      if (i_release_valid[d]) begin
        list_nxt[tail_r+RCL_ID_W'(returned)] = i_release_entry[d];
      end
      returned = returned + COUNT_W'(i_release_valid[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= COUNT_W'(E);
      for (int unsigned p = 0; p < E; p++) begin
        list_r[p] <= RCL_ID_W'(p);
      end
    end else begin
      head_r  <= head_r + RCL_ID_W'(taken);
      tail_r  <= tail_r + RCL_ID_W'(returned);
      count_r <= count_r - taken + returned;
      list_r  <= list_nxt;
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

  // Entries named by the ring between head and tail
  logic [E-1:0] listed;

  always_comb begin
    listed = '0;
    for (int unsigned p = 0; p < E; p++) begin
      if (COUNT_W'(RCL_ID_W'(RCL_ID_W'(p) - head_r)) < count_r) begin
        listed[list_r[p]] = 1'b1;
      end
    end
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'($countones(
      ~i_valid
  )));

  a_free_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) listed == ~i_valid);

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

    a_release_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid[d] |-> i_valid[i_release_entry[d]]);
  end

endmodule
