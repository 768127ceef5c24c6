// Directory commands to the recall engine, decoded per slice and per entry
module rpf_rcl_commands
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input logic [NUM_DIR_SLICES-1:0] i_cmd_valid,
    input rcl_cmd_t [NUM_DIR_SLICES-1:0] i_cmd,
    input logic [NUM_DIR_SLICES-1:0] i_dir_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the op code of a result is needed.
    input dir_res_t [NUM_DIR_SLICES-1:0] i_dir_res,
    /* verilator lint_on UNUSEDSIGNAL */
    // per slice
    output rcl_id_t [NUM_DIR_SLICES-1:0] o_entry,
    output gidx_t [NUM_DIR_SLICES-1:0] o_gidx,
    output granule_t [NUM_DIR_SLICES-1:0] o_granule,
    output logic [NUM_DIR_SLICES-1:0] o_ok,
    output logic [NUM_DIR_SLICES-1:0] o_own,
    output logic [NUM_DIR_SLICES-1:0] o_kill,
    output logic [NUM_DIR_SLICES-1:0] o_gone,
    output logic [NUM_DIR_SLICES-1:0] o_claim_valid,
    output logic [NUM_DIR_SLICES-1:0] o_taken_valid,
    output logic [NUM_DIR_SLICES-1:0] o_release_valid,
    // per entry
    output logic [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] o_entry_cells,
    output logic [NUM_RECALL-1:0] o_entry_kill,
    output logic [NUM_RECALL-1:0] o_entry_own,
    output logic [NUM_RECALL-1:0] o_entry_gone,
    output logic [NUM_RECALL-1:0] o_entry_set,
    output logic [NUM_RECALL-1:0] o_entry_set_shared,
    output logic [NUM_RECALL-1:0] o_entry_release
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;

  // A command that comes with the result of our outcome op in the same slice belongs to that
  // op. Any other one was decided by another op on the granule. Only the entry's own slice
  // names an entry, so the slices' decoded commands are merged by OR.
  rcl_id_t         cmd_entry        [D];
  gidx_t           cmd_gidx         [D];
  logic    [D-1:0] cmd_ok;
  logic    [D-1:0] cmd_own;
  logic    [D-1:0] cmd_kill;
  logic    [D-1:0] cmd_gone;
  logic    [D-1:0] cmd_set;
  logic    [D-1:0] cmd_set_shared;
  logic    [D-1:0] claim_valid;
  logic    [D-1:0] taken_valid;
  logic    [D-1:0] release_valid;
  logic    [G-1:0] cmd_cells        [E];
  logic    [E-1:0] entry_kill;
  logic    [E-1:0] entry_own;
  logic    [E-1:0] entry_gone;
  logic    [E-1:0] entry_set;
  logic    [E-1:0] entry_set_shared;
  logic    [E-1:0] entry_release;

  // SLICES
  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      cmd_entry[d] = i_cmd[d].entry;
      cmd_gidx[d] = gidx_of_granule(i_cmd[d].granule);
      cmd_ok[d] = i_cmd_valid[d] && (i_cmd[d].cmd != RCMD_TAKEN);
      cmd_own[d] = i_dir_res_valid[d] && (i_dir_res[d].opc == DOP_RCL_OUTCOME);
      cmd_kill[d] = (i_cmd[d].cmd == RCMD_GONE_CLEAN) || (i_cmd[d].cmd == RCMD_CLAIM_BY_WB) ||
          (i_cmd[d].cmd == RCMD_CLAIM) || (i_cmd[d].cmd == RCMD_DISCARD);
      cmd_gone[d] = !cmd_own[d] &&
          ((i_cmd[d].cmd == RCMD_GONE_CLEAN) || (i_cmd[d].cmd == RCMD_CLAIM_BY_WB));
      cmd_set_shared[d] = (i_cmd[d].cmd == RCMD_SET_SHARED);
      cmd_set[d] = (i_cmd[d].cmd == RCMD_SET_UNIQUE) || cmd_set_shared[d];
      claim_valid[d] = cmd_ok[d] && cmd_own[d] && (i_cmd[d].cmd == RCMD_CLAIM);
      taken_valid[d] = i_cmd_valid[d] && (i_cmd[d].cmd == RCMD_TAKEN);
      release_valid[d] = cmd_ok[d] && (i_cmd[d].cmd == RCMD_RELEASE);
    end
  end

  // ENTRIES
  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      cmd_cells[e] = '0;
      entry_kill[e] = 1'b0;
      entry_own[e] = 1'b0;
      entry_gone[e] = 1'b0;
      entry_set[e] = 1'b0;
      entry_set_shared[e] = 1'b0;
      entry_release[e] = 1'b0;
      for (int unsigned d = 0; d < D; d++) begin
        if (cmd_ok[d] && (cmd_entry[d] == RCL_ID_W'(e))) begin
          cmd_cells[e] = cmd_cells[e] | (G'(1) << cmd_gidx[d]);
          entry_kill[e] = entry_kill[e] | cmd_kill[d];
          entry_own[e] = entry_own[e] | cmd_own[d];
          entry_gone[e] = entry_gone[e] | cmd_gone[d];
          entry_set[e] = entry_set[e] | cmd_set[d];
          entry_set_shared[e] = entry_set_shared[e] | cmd_set_shared[d];
          entry_release[e] = entry_release[e] | release_valid[d];
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      o_entry[d] = cmd_entry[d];
      o_gidx[d] = cmd_gidx[d];
      o_granule[d] = i_cmd[d].granule;
    end
    for (int unsigned e = 0; e < E; e++) begin
      o_entry_cells[e] = cmd_cells[e];
    end
  end

  assign o_ok = cmd_ok;
  assign o_own = cmd_own;
  assign o_kill = cmd_kill;
  assign o_gone = cmd_gone;
  assign o_claim_valid = claim_valid;
  assign o_taken_valid = taken_valid;
  assign o_release_valid = release_valid;
  assign o_entry_kill = entry_kill;
  assign o_entry_own = entry_own;
  assign o_entry_gone = entry_gone;
  assign o_entry_set = entry_set;
  assign o_entry_set_shared = entry_set_shared;
  assign o_entry_release = entry_release;

endmodule
