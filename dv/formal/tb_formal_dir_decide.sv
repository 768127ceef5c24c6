// Random driver for the directory decision properties
module tb_formal_dir_decide;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LOOKUP_W = $bits(lookup_t);
  localparam int unsigned OP_W = $bits(dir_op_t);

  logic    clk;
  logic    valid;
  dir_op_t op;
  lookup_t lookup;
  logic    quarantined;
  logic    slot_avail;

  rpf_dir_decide_formal u_formal (
      .i_clk        (clk),
      .i_valid      (valid),
      .i_op         (op),
      .i_lookup     (lookup),
      .i_quarantined(quarantined),
      .i_slot_avail (slot_avail)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // Every field starts random. The hit way, the way states of the granule and the other-granule
  // flags are then set as the view builds them, and the rarer conditions are drawn at low rates.
  logic [LOOKUP_W-1:0] lookup_bits;
  logic [    OP_W-1:0] op_bits;
  int unsigned         answers;
  int unsigned         forwards;
  int unsigned         writes;
  int unsigned         drops;
  int unsigned         env_misses;

  initial begin
    valid = 1'b0;
    op = '0;
    lookup = '0;
    quarantined = 1'b0;
    slot_avail = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      for (int unsigned bit_index = 0; bit_index < LOOKUP_W; bit_index += 32) begin
        lookup_bits = (lookup_bits << 32) | LOOKUP_W'($urandom);
      end
      for (int unsigned bit_index = 0; bit_index < OP_W; bit_index += 32) begin
        op_bits = (op_bits << 32) | OP_W'($urandom);
      end
      lookup = lookup_t'(lookup_bits);
      op = dir_op_t'(op_bits);
      op.opc = dir_opc_e'($urandom_range(7));
      op.req = dir_req_e'($urandom_range(6));
      op.snp_op = fsnp_op_e'($urandom_range(2));
      if (op.opc == DOP_SNP_OUTCOME) op.state = chance(50) ? GS_I : GS_S;

      lookup.hit = chance(75) ? way_mask_t'(1) << $urandom_range(NUM_WAYS - 1) : '0;
      lookup.ue = chance(12) ? lookup.ue : '0;
      lookup.ce = chance(20) ? lookup.ce : '0;
      lookup.rcl.hit = chance(25);
      lookup.rcl.ue = chance(12);
      lookup.rcl.claimed = chance(20);
      lookup.rcl.orphan = chance(10);
      lookup.rcl.live = chance(70);
      lookup.rcl_fresh = chance(10);
      lookup.atm.held = chance(10);
      lookup.trk.wb_claimed = chance(12);
      lookup.trk.rsp_unaccepted = chance(15);
      lookup.snp_fwd = chance(15);
      // The unit's own assertions expect no recall and no claimed writeback of a granule the
      // atomic unit holds.
      if (lookup.atm.held) begin
        lookup.rcl.hit = 1'b0;
        lookup.trk.wb_claimed = 1'b0;
      end
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        if (lookup.hit[way]) lookup.entries[way].valid = 1'b1;
        lookup.gs[way] = gstate_at(lookup.entries[way].gstates, gidx_of_granule(op.granule));
        lookup.others[way] = |gstate_set(lookup.entries[way].gstates,
                                         gidx_of_granule(op.granule), GS_I);
      end
      valid = chance(90);
      quarantined = chance(12);
      slot_avail = chance(80);

      @(posedge clk);
      env_misses += int'(!u_formal.env_ok);
      answers += int'(u_formal.lookup_op && u_formal.decision.res.res == DRES_ANSWER_DIR);
      forwards += int'(u_formal.lookup_op && u_formal.decision.res.res == DRES_FORWARD);
      writes += int'(u_formal.written);
      drops += int'(u_formal.written && u_formal.decision.target_entry.gstates
                    != u_formal.old_entry.gstates);
    end
    if (env_misses != 0 || answers == 0 || forwards == 0 || drops == 0) begin
      $error("tb_formal_dir_decide: %0d inputs outside the view's rules, %0d answers, %0d forwards, %0d changed rows",
             env_misses, answers, forwards, drops);
    end else begin
      $display("PASS tb_formal_dir_decide: %0d cycles, %0d answered from the directory, %0d forwarded, %0d writes, %0d changed rows",
               CYCLES, answers, forwards, writes, drops);
    end
    $finish;
  end

endmodule
