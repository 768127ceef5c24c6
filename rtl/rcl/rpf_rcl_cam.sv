// Recall engine lookups for the directory slices at P2
module rpf_rcl_cam
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // entry table
    input  logic     [    NUM_RECALL-1:0]                          i_valid,
    input  logic     [    NUM_RECALL-1:0]                          i_ue,
    input  logic     [    NUM_RECALL-1:0]                          i_single,
    input  gidx_t    [    NUM_RECALL-1:0]                          i_single_gidx,
    input  region_t  [    NUM_RECALL-1:0]                          i_region,
    input  gstate_e  [    NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_held,
    input  logic     [    NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_sent,
    // claim lookup in the lines
    input  logic     [NUM_DIR_SLICES-1:0]                          i_claimed,
    input  logic     [NUM_DIR_SLICES-1:0]                          i_leaving,
    input  line_id_t [NUM_DIR_SLICES-1:0]                          i_claim_line,
    input  logic     [NUM_DIR_SLICES-1:0]                          i_orphan,
    // queries
    input  region_t  [NUM_DIR_SLICES-1:0]                          i_cam_region,
    input  gidx_t    [NUM_DIR_SLICES-1:0]                          i_cam_gidx,
    output rcl_cam_t [NUM_DIR_SLICES-1:0]                          o_cam
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;

  // A region has at most one region entry, and each of its granules at most one granule entry.
  // Each match is one-hot, so every field is an AND-OR of the matching entry's row. A region
  // entry's row is narrowed to the granule asked for. A granule entry hits only on its own
  // granule, so its row is read from the entry table ahead of the query.
  //
  // The lookup gives the two hits and the claim, and leaves the combined fields of rcl_cam_t
  // zero. The directory slice combines them itself (rcl_cam_combine) after merging the
  // allocations and commands of the same cycle, so a combined copy here would only lengthen
  // this port-to-port path.
  //
  // A claim outlives the release of its entry, so a claimed granule hits on its own and shows
  // as claimed, state I. A claim on its way to the tracker can no longer be taken, so it shows
  // as held S with its message out. Snoops and reads then wait, a writeback finds its data
  // taken, and no rule makes the directory name the released entry. Held U would make a
  // writeback's check claim for that entry. Where a new entry holds the region, its own state
  // is shown, and the orphan flag tells the directory that the claim is not that entry's.
  logic    [E-1:0] region_vec  [D];
  logic    [E-1:0] single_vec  [D];
  logic    [G-1:0] cam_cells   [D];
  logic    [E-1:0] row_sent    [D];
  gstate_e         row_held    [D] [E];

  // GRANULE ENTRY ROWS
  gstate_e         single_held [E];
  logic    [E-1:0] single_sent;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      single_held[e] = i_held[e][i_single_gidx[e]];
      single_sent[e] = i_sent[e][i_single_gidx[e]];
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_cam
    always_comb begin
      rcl_cam_t cam;
      rcl_hit_t region_hit;
      rcl_hit_t single_hit;
      logic     same_region;
      cam_cells[d] = G'(1) << i_cam_gidx[d];
      region_hit   = '{hit: 1'b0, entry: '0, gstate: GS_I, msg_sent: 1'b0, ue: 1'b0};
      single_hit   = '{hit: 1'b0, entry: '0, gstate: GS_I, msg_sent: 1'b0, ue: 1'b0};
      for (int unsigned e = 0; e < E; e++) begin
        same_region = i_valid[e] && (i_region[e] == i_cam_region[d]);
        region_vec[d][e] = same_region && !i_single[e];
        single_vec[d][e] = same_region && i_single[e] && (i_single_gidx[e] == i_cam_gidx[d]);
        row_sent[d][e] = |(i_sent[e] & cam_cells[d]);
        row_held[d][e] = GS_I;
        for (int unsigned g = 0; g < G; g++) begin
          if (cam_cells[d][g]) begin
            row_held[d][e] = gstate_e'(row_held[d][e] | i_held[e][g]);
          end
        end
        if (region_vec[d][e]) begin
          region_hit.hit = 1'b1;
          region_hit.entry = region_hit.entry | RCL_ID_W'(e);
          region_hit.gstate = gstate_e'(region_hit.gstate | row_held[d][e]);
          region_hit.msg_sent = region_hit.msg_sent | row_sent[d][e];
          region_hit.ue = region_hit.ue | i_ue[e];
        end
        if (single_vec[d][e]) begin
          single_hit.hit = 1'b1;
          single_hit.entry = single_hit.entry | RCL_ID_W'(e);
          single_hit.gstate = gstate_e'(single_hit.gstate | single_held[e]);
          single_hit.msg_sent = single_hit.msg_sent | single_sent[e];
        end
      end

      cam = '0;
      cam.claimed = i_claimed[d];
      cam.claim_line = i_claim_line[d];
      cam.orphan = i_orphan[d];
      cam.leaving = i_leaving[d];
      cam.region = region_hit;
      cam.single = single_hit;
      o_cam[d] = cam;
    end
  end

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_assert
    a_region_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(region_vec[d]));

    a_granule_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(single_vec[d]));

    // A region entry never recalls a granule that a granule entry covers.
    a_region_idle_beside_granule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cam[d].region.hit && o_cam[d].single.hit
      |-> (o_cam[d].region.gstate == GS_I) && !o_cam[d].region.msg_sent);

    a_claim_not_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_claimed[d] || i_leaving[d]) && !o_cam[d].orphan
      |-> rcl_cam_combine(o_cam[d]).gstate != GS_U);

    a_orphan_is_claim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_orphan[d] |-> i_claimed[d] || i_leaving[d]);
  end

endmodule
