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

  // The region match is one-hot, so every field is an AND-OR of the matching entry's row, and
  // each row is first narrowed to the granule asked for.
  //
  // A claim outlives the release of its entry, so a claimed granule hits on its own and shows
  // as claimed, state I. A claim on its way to the tracker can no longer be taken, so it shows
  // as held S with its message out. Snoops and reads then wait, a writeback finds its data
  // taken, and no rule makes the directory name the released entry. Held U would make a
  // writeback's check claim for that entry. Where a new entry holds the region, its own state
  // is shown, and the orphan flag tells the directory that the claim is not that entry's.
  logic    [E-1:0] hit_vec  [D];
  logic    [G-1:0] cam_cells[D];
  logic    [E-1:0] row_sent [D];
  gstate_e         row_held [D] [E];

  for (genvar d = 0; d < D; d++) begin : g_cam
    always_comb begin
      rcl_id_t entry;
      gstate_e held;
      logic    sent;
      logic    ue;
      logic    hit;
      cam_cells[d] = G'(1) << i_cam_gidx[d];
      entry = '0;
      held = GS_I;
      sent = 1'b0;
      ue = 1'b0;
      hit = 1'b0;
      for (int unsigned e = 0; e < E; e++) begin
        hit_vec[d][e]  = i_valid[e] && (i_region[e] == i_cam_region[d]);
        row_sent[d][e] = |(i_sent[e] & cam_cells[d]);
        row_held[d][e] = GS_I;
        for (int unsigned g = 0; g < G; g++) begin
          if (cam_cells[d][g]) begin
            row_held[d][e] = gstate_e'(row_held[d][e] | i_held[e][g]);
          end
        end
        if (hit_vec[d][e]) begin
          entry = entry | RCL_ID_W'(e);
          held = gstate_e'(held | row_held[d][e]);
          sent = sent | row_sent[d][e];
          ue = ue | i_ue[e];
          hit = 1'b1;
        end
      end

      o_cam[d].hit = hit || i_claimed[d] || i_leaving[d];
      o_cam[d].entry = entry;
      o_cam[d].gstate = (i_leaving[d] && !hit) ? GS_S : held;
      o_cam[d].msg_sent = sent || (i_leaving[d] && !hit);
      o_cam[d].ue = ue;
      o_cam[d].claimed = i_claimed[d];
      o_cam[d].claim_line = i_claim_line[d];
      o_cam[d].live = hit;
      o_cam[d].orphan = i_orphan[d];
    end
  end

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_assert
    a_region_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_vec[d]));

    a_claim_not_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_claimed[d] || i_leaving[d]) && !o_cam[d].orphan |-> o_cam[d].gstate != GS_U);

    a_orphan_is_claim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_orphan[d] |-> i_claimed[d] || i_leaving[d]);
  end

endmodule
