// Granule lookup over the tracker entries for another unit's pipeline
module rpf_trk_cam
  import rpf_pkg::*;
  import rpf_core_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned S = 32
) (
    input  granule_t         i_granule,
    input  logic     [N-1:0] i_busy,
    input  granule_t         i_entry_granule  [N],
    input  line_id_t         i_entry_line     [N],
    input  logic     [N-1:0] i_wb_claimed,
    input  logic     [N-1:0] i_wb_unacked,
    input  logic     [N-1:0] i_upgrade_unsent,
    input  logic     [N-1:0] i_upgrade_at_home,
    input  logic     [N-1:0] i_rsp_unaccepted,
    input  logic     [S-1:0] i_slot_valid,
    input  granule_t         i_slot_granule   [S],
    output logic     [N-1:0] o_match,
    output trk_cam_t         o_cam
);

  logic [N-1:0] wb_hit;
  logic [N-1:0] upgrade_hit;

  for (genvar entry = 0; entry < N; entry++) begin : g_match
    assign o_match[entry] = i_busy[entry] && (i_entry_granule[entry] == i_granule);
  end

  logic [S-1:0] slot_match;

  for (genvar slot = 0; slot < S; slot++) begin : g_slot
    assign slot_match[slot] = i_slot_valid[slot] && (i_slot_granule[slot] == i_granule);
  end

  assign wb_hit = o_match & i_wb_claimed;
  assign upgrade_hit = o_match & (i_upgrade_unsent | i_upgrade_at_home);

  // At most one entry of a granule holds a claim or an upgrade, so the fields are ORed.
  always_comb begin
    o_cam = '0;
    o_cam.any = |o_match;
    o_cam.wb_claimed = |wb_hit;
    o_cam.wb_unacked = |(o_match & i_wb_unacked);
    o_cam.upgrade_unsent = |(o_match & i_upgrade_unsent);
    o_cam.upgrade_at_home = |(o_match & i_upgrade_at_home);
    o_cam.rsp_unaccepted = |(o_match & i_rsp_unaccepted) || |slot_match;
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (wb_hit[entry]) begin
        o_cam.wb_entry = o_cam.wb_entry | trk_id_t'(entry);
        o_cam.wb_line  = o_cam.wb_line | i_entry_line[entry];
      end
      if (upgrade_hit[entry]) begin
        o_cam.upgrade_entry = o_cam.upgrade_entry | trk_id_t'(entry);
      end
    end
  end

  // ASSERTIONS
  always_comb begin
    assert final ($onehot0(wb_hit));
    assert final ($onehot0(upgrade_hit));
  end

endmodule
