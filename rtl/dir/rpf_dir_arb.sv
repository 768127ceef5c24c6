// Stage P0 source arbitration and starvation guard of the directory slice
module rpf_dir_arb
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_enable,
    input  logic    [STARVE_W-1:0] i_starve_limit,
    // sources
    input  logic                   i_snp_lookup_valid,
    output logic                   o_snp_lookup_ready,
    input  dir_op_t                i_snp_lookup,
    input  logic                   i_snp_update_valid,
    output logic                   o_snp_update_ready,
    input  dir_op_t                i_snp_update,
    input  logic                   i_trk_update_valid,
    output logic                   o_trk_update_ready,
    input  dir_op_t                i_trk_update,
    input  logic                   i_rcl_update_valid,
    output logic                   o_rcl_update_ready,
    input  dir_op_t                i_rcl_update,
    input  logic                   i_trk_check_valid,
    output logic                   o_trk_check_ready,
    input  dir_op_t                i_trk_check,
    input  logic                   i_rcl_op_valid,
    output logic                   o_rcl_op_ready,
    input  dir_op_t                i_rcl_op,
    input  logic                   i_scrub_valid,
    output logic                   o_scrub_ready,
    input  set_t                   i_scrub_set,
    // issued operation
    output stage_t                 o_issue,
    output logic                   o_starve
);

  // WAITING SOURCES
  logic [NUM_WAITERS-1:0] waiting;
  logic [NUM_WAITERS-1:0] starving;
  logic [NUM_WAITERS-1:0] granted;
  logic [STARVE_W-1:0] wait_count_r[NUM_WAITERS];
  logic [STARVE_W-1:0] wait_count_nxt[NUM_WAITERS];

  assign waiting[WAIT_SNP_UPDATE] = i_enable && i_snp_update_valid;
  assign waiting[WAIT_TRK_UPDATE] = i_enable && i_trk_update_valid;
  assign waiting[WAIT_RCL_UPDATE] = i_enable && i_rcl_update_valid;
  assign waiting[WAIT_TRK_CHECK]  = i_enable && i_trk_check_valid;
  assign waiting[WAIT_RCL_OP]     = i_enable && i_rcl_op_valid;
  assign waiting[WAIT_SCRUB]      = i_enable && i_scrub_valid;

  // A limit of 0 acts as 1, so a count of zero never starves. The compare is made a cycle ahead
  // on the count the waiter will have if it keeps waiting, because the limit from the register
  // file reached the grant too late. A new limit therefore applies a cycle after it is written.
  logic [NUM_WAITERS-1:0] reached_r;

  for (genvar waiter = 0; waiter < NUM_WAITERS; waiter++) begin : g_starving
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reached_r[waiter] <= 1'b0;
      end else if (wait_count_r[waiter] == '1) begin
        reached_r[waiter] <= (wait_count_r[waiter] >= i_starve_limit);
      end else begin
        reached_r[waiter] <= ((wait_count_r[waiter] + 1'b1) >= i_starve_limit);
      end
    end

    assign starving[waiter] = waiting[waiter] && (wait_count_r[waiter] != '0) && reached_r[waiter];

    a_reached_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wait_count_r[waiter] != '0) && $stable(i_starve_limit)
      |-> reached_r[waiter] == (wait_count_r[waiter] >= i_starve_limit));
  end

  assign o_starve = |starving;

  // AGE ORDER
  // A source whose count is zero has just started to wait, so it is younger than every source
  // already waiting. Sources that start together are ordered by index.
  logic [NUM_WAITERS-1:0] arrival;
  logic [NUM_WAITERS-1:0] older_r  [NUM_WAITERS];  // older_r[i][j]: i has waited longer than j
  logic [NUM_WAITERS-1:0] older_nxt[NUM_WAITERS];
  logic [NUM_WAITERS-1:0] oldest;

  for (genvar waiter = 0; waiter < NUM_WAITERS; waiter++) begin : g_arrival
    assign arrival[waiter] = waiting[waiter] && (wait_count_r[waiter] == '0);
  end

  always_comb begin
    for (int unsigned row = 0; row < NUM_WAITERS; row++) begin
      for (int unsigned col = 0; col < NUM_WAITERS; col++) begin
        if (row == col) begin
          older_nxt[row][col] = 1'b0;
        end else if (arrival[col]) begin
          older_nxt[row][col] = !arrival[row] || (row < col);
        end else if (arrival[row]) begin
          older_nxt[row][col] = 1'b0;
        end else begin
          older_nxt[row][col] = older_r[row][col];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned row = 0; row < NUM_WAITERS; row++) begin
        older_r[row] <= '0;
      end
    end else begin
      older_r <= older_nxt;
    end
  end

  // The starving source that no other starving source has waited longer than
  always_comb begin
    for (int unsigned col = 0; col < NUM_WAITERS; col++) begin
      oldest[col] = starving[col];
      for (int unsigned row = 0; row < NUM_WAITERS; row++) begin
        if (starving[row] && older_r[row][col]) begin
          oldest[col] = 1'b0;
        end
      end
    end
  end

  // RETRY YIELD
  // A snoop that waited on a recall retries every 22 cycles, and 21 or more of them at one slice
  // would take every slot and keep back the recall outcomes they wait for. A retried lookup
  // therefore gives its slot to a waiting update, check or recall operation, or to a starving
  // source, but never twice in a row, so retries still take every other slot. A first lookup
  // keeps its priority. Only sources that already waited a cycle count, so the choice starts
  // from the wait counters and stays off the path from the request valids to P1.
  logic                   yield;
  logic                   yielded_r;
  logic                   others_wait;
  logic [NUM_WAITERS-1:0] waited;

  for (genvar waiter = 0; waiter < NUM_WAITERS; waiter++) begin : g_waited
    assign waited[waiter] = (wait_count_r[waiter] != '0);
  end

  assign others_wait = (|waited[WAIT_RCL_OP:WAIT_SNP_UPDATE])
      || (waited[WAIT_SCRUB] && reached_r[WAIT_SCRUB]);
  assign yield = i_enable && i_snp_lookup_valid && i_snp_lookup.retry && others_wait && !yielded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yielded_r <= 1'b0;
    end else begin
      yielded_r <= yield;
    end
  end

  // UPDATE ROUND ROBIN
  logic [2:0] update_grant;
  logic       update_valid;
  logic       update_pick;
  logic       snoop_pick;
  logic       slot_free;

  assign snoop_pick  = i_enable && i_snp_lookup_valid && !yield;
  assign slot_free   = i_enable && !snoop_pick;
  assign update_pick = slot_free && !o_starve && update_valid;

  rpf_rr_arb #(
      .N(3)
  ) u_update_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (waiting[WAIT_RCL_UPDATE:WAIT_SNP_UPDATE]),
      .i_advance    (update_pick),
      .o_grant      (update_grant),
      // The grant vector alone selects the issued update.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_grant_idx  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_valid(update_valid)
  );

  // FIXED PRIORITY
  // Once any source starves, the slots that snoops leave go to the oldest starving source.
  logic                   lower_free;
  logic [NUM_WAITERS-1:0] normal_grant;

  assign lower_free = slot_free && !update_valid;

  assign normal_grant[WAIT_RCL_UPDATE:WAIT_SNP_UPDATE] = update_pick ? update_grant : 3'b000;
  assign normal_grant[WAIT_TRK_CHECK] = lower_free && waiting[WAIT_TRK_CHECK];
  assign normal_grant[WAIT_RCL_OP] = lower_free && !waiting[WAIT_TRK_CHECK] && waiting[WAIT_RCL_OP];
  assign normal_grant[WAIT_SCRUB] = lower_free && !waiting[WAIT_TRK_CHECK]
      && !waiting[WAIT_RCL_OP] && waiting[WAIT_SCRUB];

  assign granted = o_starve ? (slot_free ? oldest : '0) : normal_grant;

  // The same choice for a free slot, which the snoop's valid and retry mark only select at the end
  logic [NUM_WAITERS-1:0] free_grant;
  logic [NUM_WAITERS-1:0] free_normal;

  assign free_normal[WAIT_RCL_UPDATE:WAIT_SNP_UPDATE] = update_valid ? update_grant : 3'b000;
  assign free_normal[WAIT_TRK_CHECK] = !update_valid && waiting[WAIT_TRK_CHECK];
  assign free_normal[WAIT_RCL_OP] = !update_valid && !waiting[WAIT_TRK_CHECK]
      && waiting[WAIT_RCL_OP];
  assign free_normal[WAIT_SCRUB] = !update_valid && !waiting[WAIT_TRK_CHECK]
      && !waiting[WAIT_RCL_OP] && waiting[WAIT_SCRUB];
  assign free_grant = o_starve ? oldest : free_normal;

  assign o_snp_lookup_ready = snoop_pick;
  assign o_snp_update_ready = granted[WAIT_SNP_UPDATE];
  assign o_trk_update_ready = granted[WAIT_TRK_UPDATE];
  assign o_rcl_update_ready = granted[WAIT_RCL_UPDATE];
  assign o_trk_check_ready = granted[WAIT_TRK_CHECK];
  assign o_rcl_op_ready = granted[WAIT_RCL_OP];
  assign o_scrub_ready = granted[WAIT_SCRUB];

  // ISSUE
  dir_op_t scrub_op;

  always_comb begin
    scrub_op = '0;
    scrub_op.opc = DOP_SCRUB;
    scrub_op.granule = granule_join(region_join('0, i_scrub_set), '0);
  end

  stage_t free_issue;

  always_comb begin
    free_issue = '0;
    if (free_grant[WAIT_SNP_UPDATE]) begin
      free_issue = '{valid: 1'b1, src: DSRC_SNP_UPDATE, op: i_snp_update};
    end else if (free_grant[WAIT_TRK_UPDATE]) begin
      free_issue = '{valid: 1'b1, src: DSRC_TRK_UPDATE, op: i_trk_update};
    end else if (free_grant[WAIT_RCL_UPDATE]) begin
      free_issue = '{valid: 1'b1, src: DSRC_RCL_UPDATE, op: i_rcl_update};
    end else if (free_grant[WAIT_TRK_CHECK]) begin
      free_issue = '{valid: 1'b1, src: DSRC_TRK_CHECK, op: i_trk_check};
    end else if (free_grant[WAIT_RCL_OP]) begin
      free_issue = '{valid: 1'b1, src: DSRC_RCL_OP, op: i_rcl_op};
    end else if (free_grant[WAIT_SCRUB]) begin
      free_issue = '{valid: 1'b1, src: DSRC_SCRUB, op: scrub_op};
    end
  end

  always_comb begin
    o_issue = '0;
    if (snoop_pick) begin
      o_issue = '{valid: 1'b1, src: DSRC_SNP_LOOKUP, op: i_snp_lookup};
    end else if (slot_free) begin
      o_issue = free_issue;
    end
  end

  // STARVATION COUNTERS
  for (genvar waiter = 0; waiter < NUM_WAITERS; waiter++) begin : g_count
    always_comb begin
      if (!waiting[waiter] || granted[waiter]) begin
        wait_count_nxt[waiter] = '0;
      end else if (wait_count_r[waiter] == '1) begin
        wait_count_nxt[waiter] = wait_count_r[waiter];
      end else begin
        wait_count_nxt[waiter] = wait_count_r[waiter] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_count_r[waiter] <= '0;
      end else begin
        wait_count_r[waiter] <= wait_count_nxt[waiter];
      end
    end
  end

  // ASSERTIONS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({snoop_pick, granted}));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (granted & ~waiting) == '0);

  a_snoop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_snp_lookup_valid && !i_snp_lookup.retry |-> snoop_pick && granted == '0);

  a_retry_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_snp_lookup_valid && i_snp_lookup.retry && others_wait && !yielded_r
    |-> !snoop_pick);

  a_retry_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    yielded_r && i_enable && i_snp_lookup_valid |-> snoop_pick);

  a_slot_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && !snoop_pick && (|waiting) |-> |granted);

  a_starving_served_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|granted) && (|starving) |-> (granted & ~starving) == '0);

  a_oldest_served_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|granted) && (|starving) |-> granted == oldest);

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|starving) |-> $onehot(oldest));

  a_free_grant_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_free |-> granted == free_grant);

  a_idle_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_issue.valid);

endmodule
