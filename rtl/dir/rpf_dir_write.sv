// Directory slice stage P3 row write, error injection and initialisation writes
module rpf_dir_write
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
#(
    parameter int unsigned DSLICE = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_init_busy,
    input  set_t       i_init_set,
    input  inj_t       i_inj,
    // P3
    input  logic       i_p3_valid,
    input  set_t       i_p3_set,
    // The lookup and the decision are read only in part.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t    i_p3_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_mask_t  i_p3_fatal,
    /* verilator lint_off UNUSEDSIGNAL */
    input  decision_t  i_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_slot_avail,
    // row write
    output way_mask_t  o_target_mask,
    output way_mask_t  o_p3_ways,
    output dir_entry_t o_write_entry[NUM_WAYS],
    output dir_entry_t o_kept_entry [NUM_WAYS],
    output row_write_t o_ram_write,
    output row_write_t o_write_r,
    output logic       o_inj_land
);

  // WAYS WRITTEN
  way_mask_t inj_force_mask;

  assign o_target_mask = (i_decision.write != WR_NONE) ? way_mask_t'(1) << i_decision.target : '0;
  assign o_p3_ways = i_p3_valid ? (i_p3_lookup.ce | o_target_mask | inj_force_mask) : '0;

  // ROW WRITE
  // A planned target that waits for a recall slot can still be written for a correction or an
  // injection, and then keeps its own entry. Both codewords are encoded ahead, so the slot input
  // only steers the last mux.
  way_code_t kept_code   [NUM_WAYS];
  way_code_t target_code;
  row_t      write_data;

  rpf_dir_way_enc u_target_enc (
      .i_entry(i_decision.target_entry),
      .o_code (target_code)
  );

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_write
    // An invalid way is written back with no present granule.
    always_comb begin
      o_kept_entry[way] = i_p3_lookup.entries[way];
      o_kept_entry[way].gstates = i_p3_lookup.entries[way].valid
          ? i_p3_lookup.entries[way].gstates : '0;
    end

    assign o_write_entry[way] = o_target_mask[way] ? i_decision.target_entry : o_kept_entry[way];

    rpf_dir_way_enc u_way_enc (
        .i_entry(o_kept_entry[way]),
        .o_code (kept_code[way])
    );

    assign write_data[way*WAY_CODE_W+:WAY_CODE_W] = o_target_mask[way] ? target_code
                                                                       : kept_code[way];
  end

  // INJECTION
  // While armed, the first operation of any kind that reaches P3 in the set writes the chosen way
  // back with the mask applied. A way already uncorrectable is left alone, so its recovery is not
  // undone, and takes the flip at its next regular write.
  logic                         inj_armed_r;
  set_t                         inj_set_r;
  way_t                         inj_way_r;
  logic      [             1:0] inj_copies_r;
  logic      [STATE_CODE_W-1:0] inj_mask_r;
  logic                         inj_aimed;
  logic                         inj_hit;
  way_code_t                    inj_way_mask;
  logic                         inj_force;
  row_t                         inj_row_mask;
  way_mask_t                    write_ways;
  set_t                         write_set;

  assign write_ways = i_init_busy ? '1 : o_p3_ways;
  assign write_set  = i_init_busy ? i_init_set : i_p3_set;

  // Both tag copies take the same mask when both are chosen.
  always_comb begin
    if (inj_copies_r == '0) begin
      inj_way_mask = way_code_t'(inj_mask_r) << STATE_LSB;
    end else begin
      inj_way_mask = '0;
      if (inj_copies_r[0]) begin
        inj_way_mask |= way_code_t'(inj_mask_r[TAG_CODE_W-1:0]) << TAG0_LSB;
      end
      if (inj_copies_r[1]) begin
        inj_way_mask |= way_code_t'(inj_mask_r[TAG_CODE_W-1:0]) << TAG1_LSB;
      end
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_inj_mask
    assign inj_row_mask[way*WAY_CODE_W+:WAY_CODE_W] = (inj_way_r == way_t'(way)) ? inj_way_mask
                                                                                : '0;
  end
  // The landing is decided from the planned write, with the recall slot applied last. The slot
  // input steers the whole ways mask, and the landing through that mask missed the clock.
  logic inj_target;

  assign inj_target = (i_decision.planned_write != WR_NONE) && (i_decision.target == inj_way_r)
      && (!i_decision.planned_alloc || i_slot_avail);
  assign inj_aimed = inj_armed_r && write_set == inj_set_r;
  assign inj_hit = inj_aimed && (i_init_busy || (i_p3_valid && (i_p3_lookup.ce[inj_way_r]
      || inj_force || inj_target)));
  assign inj_force = i_p3_valid && inj_armed_r && i_p3_set == inj_set_r
      && !i_p3_lookup.ue[inj_way_r] && !i_p3_fatal[inj_way_r];
  assign inj_force_mask = inj_force ? way_mask_t'(1) << inj_way_r : '0;
  assign o_inj_land = inj_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r <= 1'b0;
      inj_set_r <= '0;
      inj_way_r <= '0;
      inj_copies_r <= '0;
      inj_mask_r <= '0;
    end else if (i_inj.valid && i_inj.dslice == dslice_id_t'(DSLICE)) begin
      inj_armed_r <= 1'b1;
      inj_set_r <= i_inj.set;
      inj_way_r <= i_inj.way;
      inj_copies_r <= i_inj.tag_copies;
      inj_mask_r <= i_inj.mask;
    end else if (inj_hit) begin
      inj_armed_r <= 1'b0;
    end
  end

  always_comb begin
    // Every P3 cycle is a write slot whose ways mask may be empty. The RAM enable then does not
    // wait for the decision.
    o_ram_write.valid = i_init_busy || i_p3_valid;
    o_ram_write.set   = write_set;
    o_ram_write.ways  = write_ways;
    // Initialisation writes zero rows, which decode as invalid ways with no error. The zeroing and
    // the flip are applied last, and the flip does not wait for the ways mask, which keeps the
    // P3 decision off the data. Data of a way outside the mask is never used.
    o_ram_write.data  = (i_init_busy ? '0 : write_data) ^ (inj_aimed ? inj_row_mask : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_r.valid <= 1'b0;
    end else begin
      o_write_r.valid <= o_ram_write.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_write_r.set  <= o_ram_write.set;
    o_write_r.ways <= o_ram_write.ways;
    o_write_r.data <= o_ram_write.data;
  end

  // ASSERTIONS
  // A way written beside the write target, for a correction or an injection, keeps its region.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_checks
    a_side_write_keeps_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_valid && o_p3_ways[way] && !o_target_mask[way]
      |-> (o_write_entry[way].valid == i_p3_lookup.entries[way].valid)
          && (o_write_entry[way].tag == i_p3_lookup.entries[way].tag));

    a_valid_way_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_write.valid && !i_init_busy && o_ram_write.ways[way] && o_write_entry[way].valid
      |-> o_write_entry[way].gstates != '0);
  end

  a_inj_land_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inj_hit == (inj_aimed && write_ways[inj_way_r]));

  a_target_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_target_mask));

endmodule
