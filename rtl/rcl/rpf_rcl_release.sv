// Release ops of finished recall entries to their directory slices
module rpf_rcl_release
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // entry table
    input logic [NUM_RECALL-1:0] i_valid,
    input logic [NUM_RECALL-1:0] i_releasing,
    input region_t [NUM_RECALL-1:0] i_region,
    input dslice_id_t [NUM_RECALL-1:0] i_dslice,
    input gran_state_e [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_state,
    output logic [NUM_RECALL-1:0] o_idle,
    output logic [NUM_RECALL-1:0] o_rel_here,
    // directory ops
    output logic [NUM_DIR_SLICES-1:0] o_dir_rel_valid,
    input logic [NUM_DIR_SLICES-1:0] i_dir_rel_ready,
    output dir_op_t [NUM_DIR_SLICES-1:0] o_dir_rel
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned OP_TAG_W = 8;

  logic    [E-1:0] all_idle;
  logic    [D-1:0] rel_valid_r;
  dir_op_t [D-1:0] rel_r;
  logic    [E-1:0] done_entry  [D];
  rcl_id_t         rel_entry   [D];
  logic    [D-1:0] rel_any;
  logic    [D-1:0] rel_load;
  logic    [E-1:0] rel_here;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      all_idle[e] = 1'b1;
      for (int unsigned g = 0; g < G; g++) begin
        if (i_state[e][g] != GR_IDLE) begin
          all_idle[e] = 1'b0;
        end
      end
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_release
    always_comb begin
      for (int unsigned e = 0; e < E; e++) begin
        done_entry[d][e] = i_valid[e] && !i_releasing[e] && all_idle[e] &&
            (i_dslice[e] == DSLICE_W'(d));
      end
    end

    rpf_pick_first #(
        .N(E)
    ) u_pick_release (
        .i_vec  (done_entry[d]),
        .o_idx  (rel_entry[d]),
        .o_valid(rel_any[d])
    );

    assign rel_load[d] = rel_any[d] && (!rel_valid_r[d] || i_dir_rel_ready[d]);

    always_ff @(posedge i_clk) begin
      if (rel_load[d]) begin
        rel_r[d] <= '0;
        rel_r[d].opc <= DOP_RCL_RELEASE;
        rel_r[d].granule <= granule_join(i_region[rel_entry[d]], '0);
        rel_r[d].tag <= OP_TAG_W'(rel_entry[d]);
      end
    end
  end

  always_comb begin
    rel_here = '0;
    for (int unsigned d = 0; d < D; d++) begin
      if (rel_load[d]) begin
        rel_here = rel_here | (E'(1) << rel_entry[d]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= '0;
    end else begin
      rel_valid_r <= (rel_valid_r & ~i_dir_rel_ready) | rel_load;
    end
  end

  assign o_idle = all_idle;
  assign o_rel_here = rel_here;
  assign o_dir_rel_valid = rel_valid_r;
  assign o_dir_rel = rel_r;

  // ASSERTIONS
  for (genvar d = 0; d < D; d++) begin : g_assert
    a_rel_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dir_rel_valid[d] && !i_dir_rel_ready[d] |=> o_dir_rel_valid[d] && $stable(
        o_dir_rel[d]
    ));
  end

endmodule
