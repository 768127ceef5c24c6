// RAS unit: scrub pacing, injection sequencing and the uncorrectable-error queue
module rpf_ras
  import rpf_pkg::*;
  import rpf_core_pkg::*;
#(
    parameter int unsigned UE_DEPTH = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_init_done,
    input  logic                            i_scrub_enable,
    input  logic     [SCRUB_INTERVAL_W-1:0] i_scrub_interval,
    // injection from the registers
    input  inj_t                            i_inj,
    output logic                            o_inj_done,
    // directory slices
    output inj_t                            o_inj,
    input  dir_ras_t [  NUM_DIR_SLICES-1:0] i_dir,
    output ras_dir_t [  NUM_DIR_SLICES-1:0] o_dir,
    // recovery status
    output logic                            o_ue_busy,
    output logic                            o_ue_done
);

  localparam int unsigned D = NUM_DIR_SLICES;

  // SCRUB INTERVAL
  // One timer paces the walks of every slice. An interval of 0 acts as 1.
  logic [SCRUB_INTERVAL_W-1:0] timer_r;
  logic                        running;
  logic                        tick;

  assign running = i_init_done && i_scrub_enable;
  assign tick = running && ({1'b0, timer_r} + 1'b1 >= {1'b0, i_scrub_interval});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running || tick) begin
      timer_r <= '0;
    end else begin
      timer_r <= timer_r + 1'b1;
    end
  end

  // INJECTION
  // The request goes to every slice and the one it names arms. Its set is read at once to make
  // the corrupting write, and read again after the write to report what it finds.
  inj_t       inj_r;
  logic       inj_busy_r;
  dslice_id_t inj_dslice_r;
  set_t       inj_set_r;
  logic       inj_land;

  assign inj_land = inj_busy_r && i_dir[inj_dslice_r].inj_land;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r.valid <= 1'b0;
      inj_busy_r  <= 1'b0;
    end else begin
      inj_r.valid <= i_inj.valid;
      if (i_inj.valid) begin
        inj_busy_r <= 1'b1;
      end else if (inj_land) begin
        inj_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inj.valid) begin
      inj_r.dslice <= i_inj.dslice;
      inj_r.set <= i_inj.set;
      inj_r.way <= i_inj.way;
      inj_r.tag_copies <= i_inj.tag_copies;
      inj_r.mask <= i_inj.mask;
      inj_dslice_r <= i_inj.dslice;
      inj_set_r <= i_inj.set;
    end
  end

  assign o_inj = inj_r;
  assign o_inj_done = inj_land;

  // SCRUB WALKS
  for (genvar dslice = 0; dslice < D; dslice++) begin : g_scrub
    logic inj_read;

    assign inj_read = (i_inj.valid && i_inj.dslice == dslice_id_t'(dslice))
        || (inj_land && inj_dslice_r == dslice_id_t'(dslice));

    rpf_ras_scrub u_scrub (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_scrub_enable(i_scrub_enable),
        .i_tick        (tick),
        .i_inj_read    (inj_read),
        .i_inj_set     (i_inj.valid ? i_inj.set : inj_set_r),
        .o_valid       (o_dir[dslice].scrub_valid),
        .i_ready       (i_dir[dslice].scrub_ready),
        .o_set         (o_dir[dslice].scrub_set)
    );
  end

  // UNCORRECTABLE-ERROR QUEUE
  set_t    [D-1:0]               lookup_set;
  logic    [D-1:0][NUM_WAYS-1:0] known;
  logic    [D-1:0]               full;
  logic    [D-1:0]               insert_valid;
  region_t [D-1:0]               insert_region;
  way_t    [D-1:0]               insert_way;
  logic    [D-1:0]               pending_valid;
  region_t [D-1:0]               pending_region;
  way_t    [D-1:0]               pending_way;
  logic    [D-1:0]               handoff;
  logic    [D-1:0]               release_valid;
  set_t    [D-1:0]               release_set;
  way_t    [D-1:0]               release_way;

  for (genvar dslice = 0; dslice < D; dslice++) begin : g_ue_ports
    assign lookup_set[dslice] = i_dir[dslice].ue_lookup_set;
    assign insert_valid[dslice] = i_dir[dslice].ue_insert;
    assign insert_region[dslice] = i_dir[dslice].ue_insert_region;
    assign insert_way[dslice] = i_dir[dslice].ue_insert_way;
    assign handoff[dslice] = i_dir[dslice].ue_handoff;
    assign release_valid[dslice] = i_dir[dslice].ue_release;
    assign release_set[dslice] = i_dir[dslice].ue_release_set;
    assign release_way[dslice] = i_dir[dslice].ue_release_way;
    assign o_dir[dslice].ue_known = known[dslice];
    assign o_dir[dslice].ue_full = full[dslice];
    assign o_dir[dslice].ue_pending = pending_valid[dslice];
    assign o_dir[dslice].ue_pending_region = pending_region[dslice];
    assign o_dir[dslice].ue_pending_way = pending_way[dslice];
  end

  rpf_ras_ue_queue #(
      .PORTS(D),
      .DEPTH(UE_DEPTH)
  ) u_ue_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_set    (lookup_set),
      .o_known         (known),
      .o_full          (full),
      .i_insert_valid  (insert_valid),
      .i_insert_region (insert_region),
      .i_insert_way    (insert_way),
      .o_pending_valid (pending_valid),
      .o_pending_region(pending_region),
      .o_pending_way   (pending_way),
      .i_handoff       (handoff),
      .i_release_valid (release_valid),
      .i_release_set   (release_set),
      .i_release_way   (release_way),
      .o_busy          (o_ue_busy),
      .o_done          (o_ue_done)
  );

  // ASSERTIONS
  a_one_injection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inj.valid |-> !inj_busy_r);

  logic [D-1:0] lands;

  for (genvar dslice = 0; dslice < D; dslice++) begin : g_lands
    assign lands[dslice] = i_dir[dslice].inj_land;
  end

  a_land_only_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      lands
  ) && (inj_busy_r || lands == '0));

  a_tick_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick |-> i_init_done);

endmodule
