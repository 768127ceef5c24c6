// Regions under uncorrectable-error recovery, from detection until their way is rewritten invalid
module rpf_ras_ue_queue
  import rpf_pkg::*;
#(
    parameter  int unsigned PORTS  = NUM_DIR_SLICES,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned IDX_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // ways of one set already queued, per directory slice
    input  set_t    [PORTS-1:0]               i_lookup_set,
    output logic    [PORTS-1:0][NUM_WAYS-1:0] o_known,
    output logic    [PORTS-1:0]               o_full,
    // new uncorrectable way
    input  logic    [PORTS-1:0]               i_insert_valid,
    input  region_t [PORTS-1:0]               i_insert_region,
    input  way_t    [PORTS-1:0]               i_insert_way,
    // first queued way of the slice not yet handed to the recall engine
    output logic    [PORTS-1:0]               o_pending_valid,
    output region_t [PORTS-1:0]               o_pending_region,
    output way_t    [PORTS-1:0]               o_pending_way,
    input  logic    [PORTS-1:0]               i_handoff,
    // way rewritten invalid when its recall is released
    input  logic    [PORTS-1:0]               i_release_valid,
    input  set_t    [PORTS-1:0]               i_release_set,
    input  way_t    [PORTS-1:0]               i_release_way,
    // status
    output logic                              o_busy,
    output logic                              o_done
);

  // ENTRIES
  logic    [DEPTH-1:0]             used_r;
  logic    [DEPTH-1:0]             handed_r;
  logic    [DEPTH-1:0][PORT_W-1:0] port_r;
  region_t [DEPTH-1:0]             region_r;
  way_t    [DEPTH-1:0]             way_r;

  // FREE ENTRIES
  // Slice p inserts into the (p+1)-th free entry and is full when fewer are free. Taken from the
  // registers alone, so four slices can insert in one cycle without a carry between them.
  logic    [PORTS-1:0][ DEPTH-1:0] free_left;
  logic    [PORTS-1:0][ IDX_W-1:0] free_idx;
  logic    [PORTS-1:0]             free_valid;

  for (genvar port = 0; port < PORTS; port++) begin : g_free
    if (port == 0) begin : g_first
      assign free_left[port] = ~used_r;
    end else begin : g_next
      logic [DEPTH-1:0] taken;

      assign taken = free_valid[port-1] ? DEPTH'(1) << free_idx[port-1] : '0;
      assign free_left[port] = free_left[port-1] & ~taken;
    end

    rpf_pick_first #(
        .N(DEPTH)
    ) u_pick_free (
        .i_vec  (free_left[port]),
        .o_idx  (free_idx[port]),
        .o_valid(free_valid[port])
    );

    assign o_full[port] = !free_valid[port];
  end

  // LOOKUP AND HAND-OFF
  logic [PORTS-1:0][DEPTH-1:0] mine;
  logic [PORTS-1:0][IDX_W-1:0] pending_idx;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      assign mine[port][entry] = used_r[entry] && port_r[entry] == PORT_W'(port);
    end

    always_comb begin
      o_known[port] = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (mine[port][entry] && set_of_region(region_r[entry]) == i_lookup_set[port]) begin
          o_known[port][way_r[entry]] = 1'b1;
        end
      end
    end

    rpf_pick_first #(
        .N(DEPTH)
    ) u_pick_pending (
        .i_vec  (mine[port] & ~handed_r),
        .o_idx  (pending_idx[port]),
        .o_valid(o_pending_valid[port])
    );

    assign o_pending_region[port] = region_r[pending_idx[port]];
    assign o_pending_way[port] = way_r[pending_idx[port]];
  end

  // RELEASE
  // Every way rewritten invalid is reported, and only a queued one matches.
  logic [DEPTH-1:0] released;

  always_comb begin
    released = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (i_release_valid[port] && mine[port][entry] && set_of_region(
                region_r[entry]
            ) == i_release_set[port] && way_r[entry] == i_release_way[port]) begin
          released[entry] = 1'b1;
        end
      end
    end
  end

  // UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r   <= '0;
      handed_r <= '0;
    end else begin
      used_r <= used_r & ~released;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (i_handoff[port]) begin
          handed_r[pending_idx[port]] <= 1'b1;
        end
        if (i_insert_valid[port] && free_valid[port]) begin
          used_r[free_idx[port]]   <= 1'b1;
          handed_r[free_idx[port]] <= 1'b0;
        end
      end
    end
  end

  // Payload registers are read only while their entry is used.
  always_ff @(posedge i_clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (i_insert_valid[port] && free_valid[port]) begin
        port_r[free_idx[port]]   <= PORT_W'(port);
        region_r[free_idx[port]] <= i_insert_region[port];
        way_r[free_idx[port]]    <= i_insert_way[port];
      end
    end
  end

  // STATUS
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= released != '0;
    end
  end

  assign o_busy = used_r != '0;
  assign o_done = done_r;

  // ASSERTIONS
  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    a_insert_has_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid[port] |-> !o_full[port]);

    a_insert_is_new :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid[port] |-> !(set_of_region(
        i_insert_region[port]
    ) == i_lookup_set[port] && o_known[port][i_insert_way[port]]));

    a_handoff_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_handoff[port] |-> o_pending_valid[port]);
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_checks
    a_free_entry_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !used_r[entry] |-> !released[entry]);

    for (genvar other = entry + 1; other < DEPTH; other++) begin : g_other
      a_no_duplicate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(used_r[entry] && used_r[other] && port_r[entry] == port_r[other]
          && set_of_region(
          region_r[entry]
      ) == set_of_region(
          region_r[other]
      ) && way_r[entry] == way_r[other]));
    end
  end

  // COVER POINTS
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    &used_r);

endmodule
