// Recall entry allocation: no entry handed out twice, and a free entry kept for every empty slice
module rpf_rcl_slots_formal
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [NUM_DIR_SLICES-1:0] i_alloc_valid,
    input logic       [NUM_DIR_SLICES-1:0] i_release_valid,
    input rcl_id_t    [NUM_DIR_SLICES-1:0] i_release_entry
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned D = NUM_DIR_SLICES;

  // ENTRY MODEL
  // The recall engine's entries: valid from the cycle after allocation until a release.
  logic       [E-1:0]                 valid_r;
  logic       [E-1:0]                 valid_nxt;
  dslice_id_t [E-1:0]                 dslice_r;
  logic       [D-1:0][E-1:0]          alloc_onehot;
  logic       [D-1:0]                 slot_avail;
  logic       [E-1:0]                 released;

  rpf_rcl_slots u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (valid_r),
      .i_dslice       (dslice_r),
      .i_alloc_valid  (i_alloc_valid),
      .i_release_valid(i_release_valid),
      .i_release_entry(i_release_entry),
      .o_alloc_onehot (alloc_onehot),
      .o_slot_avail   (slot_avail)
  );

  always_comb begin
    released = '0;
    for (int unsigned d = 0; d < D; d++) begin
      if (i_release_valid[d]) begin
        released[i_release_entry[d]] = 1'b1;
      end
    end
    valid_nxt = valid_r & ~released;
    for (int unsigned d = 0; d < D; d++) begin
      valid_nxt = valid_nxt | alloc_onehot[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
    for (int unsigned d = 0; d < D; d++) begin
      for (int unsigned e = 0; e < E; e++) begin
        if (alloc_onehot[d][e]) begin
          dslice_r[e] <= dslice_id_t'(d);
        end
      end
    end
  end

  // ENVIRONMENT
  // A slice allocates only while its slot is available and releases one entry of its own.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  logic [D-1:0] alloc_allowed;
  logic [D-1:0] release_allowed;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      alloc_allowed[d] = !i_alloc_valid[d] || slot_avail[d];
      release_allowed[d] = !i_release_valid[d] || (valid_r[i_release_entry[d]]
          && (dslice_r[i_release_entry[d]] == dslice_id_t'(d)));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (&alloc_allowed);
    assume (&release_allowed);
  end
`endif

  // PROPERTIES
  logic         distinct;
  logic [D-1:0] empty_served;
  logic         counts_match;

  always_comb begin
    logic [E-1:0] taken;
    taken    = valid_r;
    distinct = 1'b1;
    for (int unsigned d = 0; d < D; d++) begin
      if ((alloc_onehot[d] & taken) != '0) begin
        distinct = 1'b0;
      end
      taken = taken | alloc_onehot[d];
    end
  end

  always_comb begin
    counts_match = 1'b1;
    for (int unsigned d = 0; d < D; d++) begin
      logic [$clog2(E+1)-1:0] owned;
      owned = '0;
      for (int unsigned e = 0; e < E; e++) begin
        owned = owned + (valid_r[e] && (dslice_r[e] == dslice_id_t'(d)));
      end
      empty_served[d] = (owned != '0) || slot_avail[d];
      if (owned != u_slots.used_r[d]) begin
        counts_match = 1'b0;
      end
    end
  end

  // FREE RING
  // The ring between head and tail (the module's listed) names exactly the free entries, each
  // once.
  logic ring_counted;

  always_comb begin
    logic [$clog2(E+1)-1:0] free_entries;
    free_entries = '0;
    for (int unsigned e = 0; e < E; e++) begin
      free_entries = free_entries + ($clog2(E + 1))'(!valid_r[e]);
    end
    ring_counted = (u_slots.count_r == free_entries);
  end

  // INDUCTION STRENGTHENING
  // The registered slot flags follow from the entry counts and the previous turn.
  logic [D-1:0] avail_model;
  logic         reserve_held;

  always_comb begin
    logic [$clog2(E+1)-1:0] free_count;
    logic [$clog2(E+1)-1:0] reserved_others;
    logic [1:0]             turn_before;
    free_count  = ($clog2(E + 1))'(E);
    turn_before = u_slots.turn_r - 2'd1;
    reserved_others = '0;
    for (int unsigned d = 0; d < D; d++) begin
      free_count = free_count - u_slots.used_r[d];
      reserved_others = reserved_others + (u_slots.used_r[d] == '0);
    end
    reserve_held = (free_count >= reserved_others);
    for (int unsigned d = 0; d < D; d++) begin
      reserved_others = '0;
      for (int unsigned other = 0; other < D; other++) begin
        if (other != d && u_slots.used_r[other] == '0) begin
          reserved_others = reserved_others + 1'b1;
        end
      end
      if (u_slots.used_r[d] == '0) begin
        avail_model[d] = (free_count != '0);
      end else begin
        avail_model[d] = (free_count > reserved_others + ($clog2(E + 1))'(D - 1))
            || ((free_count > reserved_others) && (turn_before + 2'd1 == 2'(d)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_avail_model : assert (slot_avail == avail_model);
      f_reserve : assert (reserve_held);
      f_ring_listed : assert (u_slots.listed == ~valid_r);
      f_ring_count : assert (ring_counted);
      f_distinct : assert (distinct);
      f_empty_served : assert (&empty_served);
      f_counts : assert (counts_match);
    end
  end

`ifndef FORMAL
  // The ring's twins are a_free_listed and a_free_count of the module.
  for (genvar d = 0; d < D; d++) begin : g_twin
    a_empty_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_slots.used_r[d] == '0 |-> slot_avail[d]);
  end

  a_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) distinct);

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_match);

  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_held);
`endif

endmodule
