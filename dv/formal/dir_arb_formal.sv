// Directory slice arbiter: a held non-snoop request is served within a bound once snoops yield,
// and a retried lookup gives every other slot to a waiting source
module rpf_dir_arb_formal
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_dir_pkg::*;
#(
    parameter int unsigned LIMIT_MIN = 0,
    parameter int unsigned LIMIT_MAX = 255,
    parameter int unsigned SNOOP_RUN = 8   // snoops taken while a source starves
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [STARVE_W-1:0] i_starve_limit,
    input logic                i_snp_lookup_valid,
    input logic                i_snp_lookup_retry,
    input logic [         5:0] i_valid
);

  // A request waits the limit (0 counts as 1) until it starves, then for at most SNOOP_RUN snoops
  // and one grant to each other source that has waited longer.
  localparam int unsigned AGE_W = 10;
  localparam int unsigned SLACK = SNOOP_RUN + NUM_WAITERS;

  logic    [5:0] ready;
  logic          snp_lookup_ready;
  stage_t        issue;
  logic          starve;
  dir_op_t       lookup;

  always_comb begin
    lookup = '0;
    lookup.retry = i_snp_lookup_retry;
  end

  rpf_dir_arb u_arb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (1'b1),
      .i_starve_limit    (i_starve_limit),
      .i_snp_lookup_valid(i_snp_lookup_valid),
      .o_snp_lookup_ready(snp_lookup_ready),
      .i_snp_lookup      (lookup),
      .i_snp_update_valid(i_valid[WAIT_SNP_UPDATE]),
      .o_snp_update_ready(ready[WAIT_SNP_UPDATE]),
      .i_snp_update      ('0),
      .i_trk_update_valid(i_valid[WAIT_TRK_UPDATE]),
      .o_trk_update_ready(ready[WAIT_TRK_UPDATE]),
      .i_trk_update      ('0),
      .i_rcl_update_valid(i_valid[WAIT_RCL_UPDATE]),
      .o_rcl_update_ready(ready[WAIT_RCL_UPDATE]),
      .i_rcl_update      ('0),
      .i_trk_check_valid (i_valid[WAIT_TRK_CHECK]),
      .o_trk_check_ready (ready[WAIT_TRK_CHECK]),
      .i_trk_check       ('0),
      .i_rcl_op_valid    (i_valid[WAIT_RCL_OP]),
      .o_rcl_op_ready    (ready[WAIT_RCL_OP]),
      .i_rcl_op          ('0),
      .i_scrub_valid     (i_valid[WAIT_SCRUB]),
      .o_scrub_ready     (ready[WAIT_SCRUB]),
      .i_scrub_set       ('0),
      .o_issue           (issue),
      .o_starve          (starve)
  );

  // ENVIRONMENT
  // A source holds its request until served. The starvation limit is held. While a source starves,
  // the fabric port withholds snoop credits, so at most SNOOP_RUN more snoops arrive.
  logic started_r = 1'b0;
  logic [5:0] held_r;
  logic [STARVE_W-1:0] limit_r;
  logic [$clog2(SNOOP_RUN+2)-1:0] snoops_r;
  logic refused_r;  // the snoop lookup of the last cycle was not taken
  logic [5:0] waited_r;  // sources that waited out of reset in the last cycle

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    held_r    <= i_valid & ~ready;
    limit_r   <= i_starve_limit;
    refused_r <= i_rst_n && i_snp_lookup_valid && !snp_lookup_ready;
    waited_r  <= i_rst_n ? (i_valid & ~ready) : '0;
    if (!i_rst_n || !starve) begin
      snoops_r <= '0;
    end else if (snp_lookup_ready && snoops_r <= SNOOP_RUN) begin
      snoops_r <= snoops_r + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_starve_limit == limit_r);
      assume (i_rst_n || ((held_r & ~i_valid) == '0));
    end
    assume (i_starve_limit >= STARVE_W'(LIMIT_MIN) && i_starve_limit <= STARVE_W'(LIMIT_MAX));
    assume (!i_snp_lookup_valid || snoops_r < SNOOP_RUN || !starve);
  end
`endif

  // WAITING TIME
  logic [AGE_W-1:0] age_r[6];
  logic [5:0]       in_bound;

  always_ff @(posedge i_clk) begin
    for (int unsigned source = 0; source < 6; source++) begin
      if (!i_rst_n || !i_valid[source] || ready[source]) begin
        age_r[source] <= '0;
      end else if (age_r[source] != '1) begin
        age_r[source] <= age_r[source] + 1'b1;
      end
    end
  end

  logic [AGE_W-1:0] bound;

  assign bound = AGE_W'((limit_r == '0) ? 1 : limit_r) + AGE_W'(SLACK);

  always_comb begin
    for (int unsigned source = 0; source < 6; source++) begin
      in_bound[source] = age_r[source] < bound;
    end
  end

`ifdef FORMAL
  // INDUCTION STRENGTHENING
  // Each wait counter of the arbiter is the waiting time, saturated. Among sources that waited
  // before this cycle, the age order says which arrived first, the lower index first on a tie.
  // Once a source starves, each cycle either takes a snoop or serves an older source, and no
  // source can become older, so its time past the limit is covered by the snoops counted and the
  // older sources already gone.
  localparam int unsigned SOURCES = 6;

  logic [STARVE_W-1:0] limit;
  logic [SOURCES-1:0]  count_ok;
  logic [SOURCES-1:0]  order_ok;
  logic [SOURCES-1:0]  progress_ok;

  assign limit = (limit_r == '0) ? STARVE_W'(1) : limit_r;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      int unsigned older;
      count_ok[source] = u_arb.wait_count_r[source]
          == ((age_r[source] >= AGE_W'(255)) ? STARVE_W'(255) : STARVE_W'(age_r[source]));
      order_ok[source] = 1'b1;
      older = 0;
      for (int unsigned other = 0; other < SOURCES; other++) begin
        if (other != source && age_r[source] != '0 && age_r[other] != '0) begin
          if (u_arb.older_r[other][source] != ((age_r[other] > age_r[source])
              || (age_r[other] == age_r[source] && other < source))) begin
            order_ok[source] = 1'b0;
          end
        end
        if (other != source && i_valid[other] && ((age_r[other] > age_r[source])
            || (age_r[other] == age_r[source] && other < source))) begin
          older++;
        end
      end
      progress_ok[source] = !i_valid[source] || age_r[source] < AGE_W'(limit)
          || int'(age_r[source]) - int'(limit) + older <= int'(snoops_r) + SOURCES - 1;
    end
  end
`endif

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_served : assert (&in_bound);
      f_first_lookup : assert (!(i_snp_lookup_valid && !i_snp_lookup_retry) || snp_lookup_ready);
      f_retry_yields :
      assert (!(i_snp_lookup_valid && i_snp_lookup_retry && (|(waited_r[4:0] & i_valid[4:0]))
                && !refused_r)
              || (!snp_lookup_ready && (|ready)));
      f_retry_taken : assert (!(refused_r && i_snp_lookup_valid) || snp_lookup_ready);
`ifdef FORMAL
      f_count : assert (&count_ok);
      f_order : assert (&order_ok);
      f_progress : assert (&progress_ok);
      f_snoops : assert (snoops_r <= SNOOP_RUN);
`endif
    end
  end

`ifndef FORMAL
  for (genvar source = 0; source < 6; source++) begin : g_twin
    a_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[source] && !ready[source] |-> age_r[source] < bound - 1'b1);
  end
`endif

endmodule
