// Outcome ops of answered granules, queued to their directory slices
module rpf_rcl_outcome
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // entry table
    input logic [NUM_RECALL-1:0] i_valid,
    input region_t [NUM_RECALL-1:0] i_region,
    input dslice_id_t [NUM_RECALL-1:0] i_dslice,
    input gran_state_e [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_state,
    // candidates and their loads into the queues
    output logic [NUM_DIR_SLICES-1:0] o_load,
    output rcl_id_t [NUM_DIR_SLICES-1:0] o_cand_entry,
    output gidx_t [NUM_DIR_SLICES-1:0] o_cand_gidx,
    input line_id_t [NUM_DIR_SLICES-1:0] i_cand_line,
    // directory ops
    output logic [NUM_DIR_SLICES-1:0] o_dir_upd_valid,
    input logic [NUM_DIR_SLICES-1:0] i_dir_upd_ready,
    output dir_op_t [NUM_DIR_SLICES-1:0] o_dir_upd
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned OP_TAG_W = 8;
  localparam int unsigned UP_DEPTH = 2;

  // CANDIDATES
  // An answered granule is chosen a cycle ahead into a candidate register, from registers
  // alone, and the choice skips the current candidate. The candidate loads into a queue two
  // deep per slice, so loading never waits on the slice's ready.
  logic    [E-1:0][G-1:0] answered;
  logic    [E-1:0][G-1:0] choosable;
  logic    [E-1:0]        answered_entry[D];
  rcl_id_t                pick_entry    [D];
  logic    [D-1:0]        pick_any;
  logic    [G-1:0]        pick_vec      [D];
  gidx_t                  pick_gidx     [D];
  logic    [D-1:0]        cand_valid_r;
  rcl_id_t [D-1:0]        cand_entry_r;
  gidx_t   [D-1:0]        cand_gidx_r;
  logic    [D-1:0]        up_room;
  logic    [D-1:0]        up_load;
  dir_op_t [D-1:0]        up_op;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        answered[e][g] = (i_state[e][g] == GR_CLEAN) || (i_state[e][g] == GR_DIRTY);
      end
    end
    choosable = answered;
    for (int unsigned d = 0; d < D; d++) begin
      if (cand_valid_r[d]) begin
        choosable[cand_entry_r[d]][cand_gidx_r[d]] = 1'b0;
      end
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_outcome
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        answered_entry[d][e] = i_valid[e] && (|choosable[e]) && (i_dslice[e] == DSLICE_W'(d));
      end
    end

    rpf_rr_arb #(
        .N(E)
    ) u_arb_outcome (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (answered_entry[d]),
        .i_advance    (pick_any[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The index is enough.
        .o_grant      (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_grant_idx  (pick_entry[d]),
        .o_grant_valid(pick_any[d])
    );

    assign pick_vec[d] = choosable[pick_entry[d]];

    rpf_pick_first #(
        .N(G)
    ) u_pick_outcome (
        .i_vec  (pick_vec[d]),
        .o_idx  (pick_gidx[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The entry was chosen for having an answered granule.
        .o_valid()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // A candidate that a command ended meanwhile is dropped.
    assign up_load[d] = cand_valid_r[d] && answered[cand_entry_r[d]][cand_gidx_r[d]] && up_room[d];

    // The slice keeps nothing after a recall, so the outcome always records I.
    always_comb begin
      up_op[d] = '0;
      up_op[d].opc = DOP_RCL_OUTCOME;
      up_op[d].granule = granule_join(i_region[cand_entry_r[d]], cand_gidx_r[d]);
      up_op[d].tag = OP_TAG_W'(cand_entry_r[d]);
      up_op[d].state = GS_I;
      up_op[d].dirty = (i_state[cand_entry_r[d]][cand_gidx_r[d]] == GR_DIRTY);
      up_op[d].line = i_cand_line[d];
    end

    rpf_fifo #(
        .WIDTH($bits(dir_op_t)),
        .DEPTH(UP_DEPTH)
    ) u_up_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(up_load[d]),
        .o_push_ready(up_room[d]),
        .i_push_data (up_op[d]),
        .o_pop_valid (o_dir_upd_valid[d]),
        .i_pop_ready (i_dir_upd_ready[d]),
        .o_pop_data  (o_dir_upd[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Room is all the loader needs.
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      cand_entry_r[d] <= pick_entry[d];
      cand_gidx_r[d]  <= pick_gidx[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= pick_any;
    end
  end

  assign o_load = up_load;
  assign o_cand_entry = cand_entry_r;
  assign o_cand_gidx = cand_gidx_r;

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_assert
    a_upd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_upd_valid[d] && !i_dir_upd_ready[d] |=> o_dir_upd_valid[d] && $stable(
        o_dir_upd[d]
    ));

    a_outcome_routed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_load[d] |-> i_dslice[cand_entry_r[d]] == DSLICE_W'(d));
  end

endmodule
