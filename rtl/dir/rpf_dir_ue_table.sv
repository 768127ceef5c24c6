// Ways with an uncorrectable state codeword, from detection until their recall is released
module rpf_dir_ue_table
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // ways of one set already known
    input  set_t      i_lookup_set,
    output way_mask_t o_known,
    output logic      o_full,
    // new uncorrectable way
    input  logic      i_insert_valid,
    input  region_t   i_insert_region,
    input  way_t      i_insert_way,
    // oldest way not yet handed to the recall engine
    output logic      o_pending_valid,
    output region_t   o_pending_region,
    output way_t      o_pending_way,
    input  logic      i_handoff,
    // way rewritten invalid at its release
    input  logic      i_release_valid,
    input  set_t      i_release_set,
    input  way_t      i_release_way
);

  // SLOTS
  logic    [NUM_UE_SLOTS-1:0] used_r;
  logic    [NUM_UE_SLOTS-1:0] handed_r;
  region_t                    region_r [NUM_UE_SLOTS];
  way_t                       way_r    [NUM_UE_SLOTS];

  // LOOKUP
  always_comb begin
    o_known = '0;
    for (int unsigned slot = 0; slot < NUM_UE_SLOTS; slot++) begin
      if (used_r[slot] && set_of_region(region_r[slot]) == i_lookup_set) begin
        o_known[way_r[slot]] = 1'b1;
      end
    end
  end

  assign o_full = &used_r;

  // FREE SLOT AND HAND-OFF CHOICE
  logic [UE_IDX_W-1:0] free_idx;
  logic                free_valid;
  logic [UE_IDX_W-1:0] pending_idx;

  rpf_pick_first #(
      .N(NUM_UE_SLOTS)
  ) u_pick_free (
      .i_vec  (~used_r),
      .o_idx  (free_idx),
      .o_valid(free_valid)
  );

  rpf_pick_first #(
      .N(NUM_UE_SLOTS)
  ) u_pick_pending (
      .i_vec  (used_r & ~handed_r),
      .o_idx  (pending_idx),
      .o_valid(o_pending_valid)
  );

  assign o_pending_region = region_r[pending_idx];
  assign o_pending_way = way_r[pending_idx];

  // UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r   <= '0;
      handed_r <= '0;
      for (int unsigned slot = 0; slot < NUM_UE_SLOTS; slot++) begin
        region_r[slot] <= '0;
        way_r[slot]    <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NUM_UE_SLOTS; slot++) begin
        if (i_release_valid && used_r[slot] && set_of_region(
                region_r[slot]
            ) == i_release_set && way_r[slot] == i_release_way) begin
          used_r[slot] <= 1'b0;
        end
      end
      if (i_handoff) begin
        handed_r[pending_idx] <= 1'b1;
      end
      if (i_insert_valid && free_valid) begin
        used_r[free_idx]   <= 1'b1;
        handed_r[free_idx] <= 1'b0;
        region_r[free_idx] <= i_insert_region;
        way_r[free_idx]    <= i_insert_way;
      end
    end
  end

  // ASSERTIONS
  a_insert_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_valid |-> !o_full);

  a_insert_is_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_valid |-> !(set_of_region(
      i_insert_region
  ) == i_lookup_set && o_known[i_insert_way]));

  a_handoff_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handoff |-> o_pending_valid);

  for (genvar slot = 0; slot < NUM_UE_SLOTS; slot++) begin : g_unique
    for (genvar other = slot + 1; other < NUM_UE_SLOTS; other++) begin : g_other
      a_no_duplicate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(used_r[slot] && used_r[other] && region_r[slot][SET_W-1:0] == region_r[other][SET_W-1:0]
          && way_r[slot] == way_r[other]));
    end
  end

endmodule
