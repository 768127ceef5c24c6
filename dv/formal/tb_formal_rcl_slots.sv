// Random driver for the recall entry allocation properties
module tb_formal_rcl_slots;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned D = NUM_DIR_SLICES;
  localparam int unsigned E = NUM_RECALL;

  logic                     clk;
  logic                     rst_n;
  logic    [D-1:0]          alloc_valid;
  logic    [D-1:0]          release_valid;
  rcl_id_t [D-1:0]          release_entry;
  int unsigned              allocs;
  int unsigned              busiest;

  rpf_rcl_slots_formal u_slots (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc_valid  (alloc_valid),
      .i_release_valid(release_valid),
      .i_release_entry(release_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // A slice allocates only while its slot is available and releases a random entry of its own.
  // The rates change every 500 cycles, so the entries run out now and then.
  int unsigned alloc_pct;
  int unsigned release_pct;

  initial begin
    rst_n = 1'b0;
    alloc_valid = '0;
    release_valid = '0;
    release_entry = '0;
    alloc_pct = 50;
    release_pct = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        alloc_pct   = $urandom_range(10, 90);
        release_pct = $urandom_range(5, 60);
      end
      #1;
      for (int unsigned d = 0; d < D; d++) begin
        logic [E-1:0] own;
        int unsigned  count;
        alloc_valid[d] = u_slots.slot_avail[d] && ($urandom_range(99) < alloc_pct);
        own = '0;
        count = 0;
        for (int unsigned e = 0; e < E; e++) begin
          own[e] = u_slots.valid_r[e] && (u_slots.dslice_r[e] == dslice_id_t'(d));
          count += own[e];
        end
        release_valid[d] = 1'b0;
        if (count != 0 && $urandom_range(99) < release_pct) begin
          int unsigned pick;
          pick = $urandom_range(count - 1);
          for (int unsigned e = 0; e < E; e++) begin
            if (own[e]) begin
              if (pick == 0) begin
                release_valid[d] = 1'b1;
                release_entry[d] = rcl_id_t'(e);
              end
              pick--;
            end
          end
        end
      end
      @(posedge clk);
      allocs += $countones(alloc_valid);
      if ($countones(u_slots.valid_r) > busiest) busiest = $countones(u_slots.valid_r);
    end
    if (busiest < E - 1) begin
      $fatal(1, "tb_formal_rcl_slots: at most %0d entries in use", busiest);
    end
    $display("PASS tb_formal_rcl_slots: %0d cycles, %0d allocations, at most %0d entries in use",
             CYCLES, allocs, busiest);
    $finish;
  end

endmodule
