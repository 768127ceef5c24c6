// Random driver for the directory slice arbiter properties
module tb_formal_dir_arb;

  import rpf_dir_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                clk;
  logic                rst_n;
  logic [STARVE_W-1:0] starve_limit;
  logic                snp_lookup_valid;
  logic                snp_lookup_retry;
  logic [         5:0] valid;
  int unsigned         longest;
  int unsigned         longest_over;  // longest wait past the limit in force
  int unsigned         starved;

  rpf_dir_arb_formal u_arb (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_starve_limit    (starve_limit),
      .i_snp_lookup_valid(snp_lookup_valid),
      .i_snp_lookup_retry(snp_lookup_retry),
      .i_valid           (valid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // STIMULUS
  // Sources hold their requests until served. Snoops come at a high rate and stop once
  // SNOOP_RUN of them have been taken while a source starves, as the fabric port's withholding
  // would stop them. The limit changes at each reset, over small values, 0 and the largest.
  int unsigned snoop_pct;
  int unsigned request_pct;

  initial begin
    rst_n = 1'b0;
    valid = '0;
    snp_lookup_valid = 1'b0;
    snp_lookup_retry = 1'b0;
    starve_limit = 3;
    snoop_pct = 50;
    request_pct = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        snoop_pct   = $urandom_range(20, 95);
        request_pct = $urandom_range(10, 90);
      end
      if (cycle % 4000 == 3999) begin
        rst_n = 1'b0;
        starve_limit = ($urandom_range(3) == 0) ? STARVE_W'(255) : STARVE_W'($urandom_range(0, 6));
      end else begin
        rst_n = 1'b1;
      end
      #1;
      snp_lookup_valid = ($urandom_range(99) < snoop_pct)
          && !(u_arb.starve && u_arb.snoops_r >= u_arb.SNOOP_RUN);
      snp_lookup_retry = ($urandom_range(99) < 40);
      for (int unsigned source = 0; source < 6; source++) begin
        if (!u_arb.held_r[source] || !rst_n) begin
          valid[source] = rst_n && ($urandom_range(99) < request_pct);
        end
      end
      @(posedge clk);
      starved += int'(u_arb.starve);
      for (int unsigned source = 0; source < 6; source++) begin
        if (u_arb.age_r[source] > longest) longest = u_arb.age_r[source];
        if (u_arb.age_r[source] > u_arb.limit_r
            && u_arb.age_r[source] - u_arb.limit_r > longest_over) begin
          longest_over = u_arb.age_r[source] - u_arb.limit_r;
        end
      end
    end
    if (starved == 0) begin
      $error("tb_formal_dir_arb: no source starved, so the bound was never exercised");
    end else begin
      $display("PASS tb_formal_dir_arb: %0d cycles, longest wait %0d cycles, %0d past the limit",
               CYCLES, longest, longest_over);
    end
    $finish;
  end

endmodule
