// Line data buffer with poison, line allocation and two banked ports
module rpf_line_buffer
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_lb_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // ALLOCATION AND FREE
    output logic        [NUM_LINE_CLASSES-1:0] o_alloc_ready,
    output line_id_t    [NUM_LINE_CLASSES-1:0] o_alloc_line,
    input  logic        [NUM_LINE_CLASSES-1:0] i_alloc,
    input  logic        [   LB_FREE_PORTS-1:0] i_free_valid,
    input  line_id_t    [   LB_FREE_PORTS-1:0] i_free_line,
    // WRITE AND READ PORTS
    input  logic        [        LB_PORTS-1:0] i_wr_valid,
    output logic        [        LB_PORTS-1:0] o_wr_ready,
    input  lb_wr_t      [        LB_PORTS-1:0] i_wr,
    input  logic        [        LB_PORTS-1:0] i_rd_valid,
    output logic        [        LB_PORTS-1:0] o_rd_ready,
    input  lb_rd_t      [        LB_PORTS-1:0] i_rd,
    output logic        [        LB_PORTS-1:0] o_rdata_valid,
    output lb_rdata_t   [        LB_PORTS-1:0] o_rdata,
    output line_count_t                        o_free_count
);

  localparam int unsigned NUM_BANKS = BEATS_PER_GRANULE;
  localparam int unsigned RAM_ADDR_W = $clog2(NUM_LINES);

  // LINE OFFERS
  // Every class keeps up to two free lines picked ahead: the one on offer
  // and a spare that replaces it at the edge where it is taken. The picks
  // look only at registers, so i_alloc steers the refill but never feeds a
  // search.
  //
  // The searches run one cycle ahead of the picks. Each candidate register
  // holds a free line found in its own part of the buffer: the snoop
  // reserve, the recall reserve, and four interleaved parts of the shared
  // lines. A class then picks a candidate without a search, so no search
  // waits for another. A reserve that has run dry spills onto the shared
  // candidates, and the order in which the classes choose rotates every
  // cycle.
  localparam int unsigned SHARED_PARTS = 4;
  localparam int unsigned NUM_CANDS = 2 + SHARED_PARTS;
  localparam int unsigned CAND_SNOOP = 0;
  localparam int unsigned CAND_RECALL = 1;
  localparam int unsigned CAND_SHARED = 2;
  localparam int unsigned CLASS_W = $bits(line_class_e);

  typedef line_vec_t [NUM_CANDS-1:0] cand_pools_t;
  typedef line_id_t [NUM_CANDS-1:0] cand_lines_t;

  function automatic cand_pools_t cand_pools();
    cand_pools_t pools;
    pools[CAND_SNOOP]  = SNOOP_POOL;
    pools[CAND_RECALL] = RECALL_POOL;
    for (int unsigned part = 0; part < SHARED_PARTS; part++) begin
      for (int unsigned line = 0; line < NUM_LINES; line++) begin
        pools[CAND_SHARED+part][line] = SHARED_POOL[line] && (line % SHARED_PARTS == part);
      end
    end
    return pools;
  endfunction

  localparam cand_pools_t CAND_POOL = cand_pools();

  function automatic cand_lines_t cand_first_lines();
    cand_lines_t lines;
    for (int unsigned cand = 0; cand < NUM_CANDS; cand++) begin
      lines[cand] = '0;
      for (int line = NUM_LINES - 1; line >= 0; line--) begin
        if (CAND_POOL[cand][line]) lines[cand] = line_id_t'(line);
      end
    end
    return lines;
  endfunction

  localparam cand_lines_t CAND_RESET_LINE = cand_first_lines();

  line_vec_t                          avail_r;
  logic        [NUM_LINE_CLASSES-1:0] offer_valid_r;
  line_id_t    [NUM_LINE_CLASSES-1:0] offer_line_r;
  logic        [NUM_LINE_CLASSES-1:0] spare_valid_r;
  line_id_t    [NUM_LINE_CLASSES-1:0] spare_line_r;
  logic        [       NUM_CANDS-1:0] cand_valid_r;
  line_id_t    [       NUM_CANDS-1:0] cand_line_r;
  line_class_e                        first_class_r;  // class that chooses first
  logic        [NUM_LINE_CLASSES-1:0] want;
  logic        [NUM_LINE_CLASSES-1:0] asks;
  logic        [NUM_LINE_CLASSES-1:0] got;
  line_id_t    [NUM_LINE_CLASSES-1:0] pick_line;
  logic        [       NUM_CANDS-1:0] cand_used;
  logic        [       NUM_CANDS-1:0] cand_load;
  line_vec_t   [       NUM_CANDS-1:0] found;
  line_vec_t                          loaded;
  line_vec_t                          freed;

  assign want = ~spare_valid_r;

  // Class picks
  always_comb begin
    logic [SHARED_PARTS-1:0] shared_left;
    cand_used = '0;
    got = '0;
    pick_line = '0;

    asks = want;
    if (want[LCLASS_SNOOP] && cand_valid_r[CAND_SNOOP]) begin
      asks[LCLASS_SNOOP] = 1'b0;
      got[LCLASS_SNOOP] = 1'b1;
      pick_line[LCLASS_SNOOP] = cand_line_r[CAND_SNOOP];
      cand_used[CAND_SNOOP] = 1'b1;
    end
    if (want[LCLASS_RECALL] && cand_valid_r[CAND_RECALL]) begin
      asks[LCLASS_RECALL] = 1'b0;
      got[LCLASS_RECALL] = 1'b1;
      pick_line[LCLASS_RECALL] = cand_line_r[CAND_RECALL];
      cand_used[CAND_RECALL] = 1'b1;
    end

    shared_left = cand_valid_r[CAND_SHARED+:SHARED_PARTS];
    for (int unsigned rank = 0; rank < NUM_LINE_CLASSES; rank++) begin
      line_class_e requester;
      logic        taken;
      requester = line_class_e'(first_class_r + CLASS_W'(rank));
      taken = 1'b0;
      for (int unsigned part = 0; part < SHARED_PARTS; part++) begin
        if (asks[requester] && shared_left[part] && !taken) begin
          taken = 1'b1;
          shared_left[part] = 1'b0;
          got[requester] = 1'b1;
          pick_line[requester] = cand_line_r[CAND_SHARED+part];
          cand_used[CAND_SHARED+part] = 1'b1;
        end
      end
    end
  end

  // Candidate searches
  assign cand_load = ~cand_valid_r | cand_used;

  always_comb begin
    loaded = '0;
    for (int unsigned cand = 0; cand < NUM_CANDS; cand++) begin
      found[cand] = lowest_one(avail_r & CAND_POOL[cand]);
      if (cand_load[cand]) loaded = loaded | found[cand];
    end
  end

  always_comb begin
    freed = '0;
    for (int unsigned port = 0; port < LB_FREE_PORTS; port++) begin
      if (i_free_valid[port]) freed = freed | one_hot_of(i_free_line[port]);
    end
  end

  // A candidate leaves the free vector when it is found, and a reset starts
  // with one candidate in every part, so offers are up in the second cycle
  // after reset. Every pick is kept, because a class only picks while its
  // spare is empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '1;
      for (int unsigned cand = 0; cand < NUM_CANDS; cand++) begin
        avail_r[CAND_RESET_LINE[cand]] <= 1'b0;
      end
      cand_valid_r  <= '1;
      first_class_r <= LCLASS_FILL;
    end else begin
      avail_r <= (avail_r & ~loaded) | freed;
      for (int unsigned cand = 0; cand < NUM_CANDS; cand++) begin
        if (cand_load[cand]) cand_valid_r[cand] <= found[cand] != '0;
      end
      first_class_r <= line_class_e'(first_class_r + 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned cand = 0; cand < NUM_CANDS; cand++) begin
      if (!i_rst_n) begin
        cand_line_r[cand] <= CAND_RESET_LINE[cand];
      end else if (cand_load[cand]) begin
        cand_line_r[cand] <= line_of(found[cand]);
      end
    end
  end

  for (genvar class_idx = 0; class_idx < NUM_LINE_CLASSES; class_idx++) begin : g_offer
    logic     offer_valid_nxt;
    logic     spare_valid_nxt;
    line_id_t offer_line_nxt;
    line_id_t spare_line_nxt;

    always_comb begin
      offer_valid_nxt = offer_valid_r[class_idx];
      offer_line_nxt  = offer_line_r[class_idx];
      spare_valid_nxt = spare_valid_r[class_idx];
      spare_line_nxt  = spare_line_r[class_idx];
      if (i_alloc[class_idx] && spare_valid_r[class_idx]) begin
        offer_line_nxt  = spare_line_r[class_idx];
        spare_valid_nxt = 1'b0;
      end else if (i_alloc[class_idx] || !offer_valid_r[class_idx]) begin
        offer_valid_nxt = got[class_idx];
        offer_line_nxt  = pick_line[class_idx];
      end else if (got[class_idx]) begin
        spare_valid_nxt = 1'b1;
        spare_line_nxt  = pick_line[class_idx];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_valid_r[class_idx] <= 1'b0;
        spare_valid_r[class_idx] <= 1'b0;
      end else begin
        offer_valid_r[class_idx] <= offer_valid_nxt;
        spare_valid_r[class_idx] <= spare_valid_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      offer_line_r[class_idx] <= offer_line_nxt;
      spare_line_r[class_idx] <= spare_line_nxt;
    end
  end

  assign o_alloc_ready = offer_valid_r;
  assign o_alloc_line  = offer_line_r;

  // FREE COUNT
  line_count_t free_count_r;
  line_count_t allocs;
  line_count_t frees;

  always_comb begin
    allocs = '0;
    frees  = '0;
    for (int unsigned class_idx = 0; class_idx < NUM_LINE_CLASSES; class_idx++) begin
      allocs = allocs + line_count_t'(i_alloc[class_idx]);
    end
    for (int unsigned port = 0; port < LB_FREE_PORTS; port++) begin
      frees = frees + line_count_t'(i_free_valid[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= line_count_t'(NUM_LINES);
    end else begin
      free_count_r <= free_count_r - allocs + frees;
    end
  end

  assign o_free_count = free_count_r;

  // BANKS
  // Bank b holds beat b of every line. Each bank takes one write and one
  // read a cycle, and when both ports want the same bank the port that lost
  // the last such conflict wins. Requests are masked while i_rst_n is low,
  // so no port is ready during reset and the first cycle after it is served.
  logic [NUM_BANKS-1:0] wr_first_r;
  logic [NUM_BANKS-1:0] rd_first_r;
  logic [NUM_BANKS-1:0][LB_PORTS-1:0] wr_grant;
  logic [NUM_BANKS-1:0][LB_PORTS-1:0] rd_grant;
  logic [NUM_BANKS-1:0][DATA_W-1:0] bank_rdata;
  beat_poison_t [NUM_BANKS-1:0] bank_rpoison_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic         [ LB_PORTS-1:0] wr_want;
    logic         [ LB_PORTS-1:0] rd_want;
    logic                         wr_port;
    logic                         rd_port;
    line_id_t                     wr_line;
    line_id_t                     rd_line;
    beat_data_t                   wr_data;
    beat_poison_t                 wr_poison;
    beat_poison_t [NUM_LINES-1:0] poison_r;

    for (genvar port = 0; port < LB_PORTS; port++) begin : g_want
      assign wr_want[port] = i_rst_n && i_wr_valid[port] && (i_wr[port].beat == bank[0]);
      assign rd_want[port] = i_rst_n && i_rd_valid[port] && (i_rd[port].beat == bank[0]);
    end

    assign wr_port = (wr_want == 2'b11) ? wr_first_r[bank] : wr_want[1];
    assign rd_port = (rd_want == 2'b11) ? rd_first_r[bank] : rd_want[1];
    assign wr_grant[bank] = (wr_want != '0) ? 2'(1 << wr_port) : '0;
    assign rd_grant[bank] = (rd_want != '0) ? 2'(1 << rd_port) : '0;
    assign wr_line = i_wr[wr_port].line;
    assign wr_data = i_wr[wr_port].data;
    assign wr_poison = i_wr[wr_port].poison;
    assign rd_line = i_rd[rd_port].line;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_first_r[bank] <= 1'b0;
        rd_first_r[bank] <= 1'b0;
      end else begin
        if (wr_want == 2'b11) wr_first_r[bank] <= !wr_port;
        if (rd_want == 2'b11) rd_first_r[bank] <= !rd_port;
      end
    end

    rpf_ram_1r1w #(
        .DEPTH(NUM_LINES),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (wr_want != '0),
        .i_waddr(RAM_ADDR_W'(wr_line)),
        .i_wdata(wr_data),
        .i_wmask('1),
        .i_re   (rd_want != '0),
        .i_raddr(RAM_ADDR_W'(rd_line)),
        .o_rdata(bank_rdata[bank])
    );

    // Poison sits in flops and follows the RAM read timing. Line ids run to 127 and only 96 lines
    // exist, so the flops are selected by compare instead of by index.
    beat_poison_t rd_poison;

    always_comb begin
      rd_poison = '0;
      for (int unsigned line = 0; line < NUM_LINES; line++) begin
        rd_poison |= (rd_line == line_id_t'(line)) ? poison_r[line] : '0;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int unsigned line = 0; line < NUM_LINES; line++) begin
        if (wr_want != '0 && wr_line == line_id_t'(line)) poison_r[line] <= wr_poison;
      end
      if (rd_want != '0) bank_rpoison_r[bank] <= rd_poison;
    end
  end

  // PORTS
  logic [LB_PORTS-1:0] rdata_valid_r;
  logic [LB_PORTS-1:0] rdata_bank_r;

  for (genvar port = 0; port < LB_PORTS; port++) begin : g_port
    assign o_wr_ready[port] = wr_grant[i_wr[port].beat][port];
    assign o_rd_ready[port] = rd_grant[i_rd[port].beat][port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rdata_valid_r[port] <= 1'b0;
      end else begin
        rdata_valid_r[port] <= i_rd_valid[port] && o_rd_ready[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_valid[port] && o_rd_ready[port]) rdata_bank_r[port] <= i_rd[port].beat;
    end

    assign o_rdata_valid[port]  = rdata_valid_r[port];
    assign o_rdata[port].data   = bank_rdata[rdata_bank_r[port]];
    assign o_rdata[port].poison = bank_rpoison_r[rdata_bank_r[port]];
  end

  // ASSERTIONS
  for (genvar port = 0; port < LB_PORTS; port++) begin : g_port_assert
    a_wr_line_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] |-> 32'(i_wr[port].line) < NUM_LINES);

    a_rd_line_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[port] |-> 32'(i_rd[port].line) < NUM_LINES);

    a_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> i_wr_valid[port] && $stable(
        i_wr[port]
    ));

    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[port] && !o_rd_ready[port] |=> i_rd_valid[port] && $stable(
        i_rd[port]
    ));
  end

  for (genvar class_idx = 0; class_idx < NUM_LINE_CLASSES; class_idx++) begin : g_class_assert
    a_alloc_when_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[class_idx] |-> o_alloc_ready[class_idx]);

    a_spare_behind_offer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        spare_valid_r[class_idx] |-> offer_valid_r[class_idx]
        && spare_line_r[class_idx] != offer_line_r[class_idx]);
  end

  for (genvar port = 0; port < LB_FREE_PORTS; port++) begin : g_free_assert
    a_free_line_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free_valid[port] |-> 32'(i_free_line[port]) < NUM_LINES);
  end

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cand_assert
    a_cand_in_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cand_valid_r[cand] |-> CAND_POOL[cand][cand_line_r[cand]] && !avail_r[cand_line_r[cand]]);

    a_found_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(found[cand]));
  end

  a_reserves_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!got[LCLASS_FILL] || SHARED_POOL[pick_line[LCLASS_FILL]])
      && (!got[LCLASS_WB] || SHARED_POOL[pick_line[LCLASS_WB]])
      && (!got[LCLASS_SNOOP] || !RECALL_POOL[pick_line[LCLASS_SNOOP]])
      && (!got[LCLASS_RECALL] || !SNOOP_POOL[pick_line[LCLASS_RECALL]]));

  for (genvar first = 0; first < NUM_LINE_CLASSES; first++) begin : g_pick_assert
    for (genvar second = first + 1; second < NUM_LINE_CLASSES; second++) begin : g_pair
      a_picks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          got[first] && got[second] |-> pick_line[first] != pick_line[second]);
    end
  end

`ifndef SYNTHESIS
  // Lines held by users, tracked here only to check allocation and free.
  line_vec_t busy_r;
  line_vec_t allocated;
  line_vec_t offered;
  logic      free_twice;

  always_comb begin
    allocated = '0;
    offered   = '0;
    for (int unsigned class_idx = 0; class_idx < NUM_LINE_CLASSES; class_idx++) begin
      if (i_alloc[class_idx]) allocated = allocated | one_hot_of(offer_line_r[class_idx]);
      if (offer_valid_r[class_idx]) offered = offered | one_hot_of(offer_line_r[class_idx]);
      if (spare_valid_r[class_idx]) offered = offered | one_hot_of(spare_line_r[class_idx]);
    end
    free_twice = 1'b0;
    for (int unsigned port = 0; port < LB_FREE_PORTS; port++) begin
      for (int unsigned other = port + 1; other < LB_FREE_PORTS; other++) begin
        if (i_free_valid[port] && i_free_valid[other]
            && i_free_line[port] == i_free_line[other]) begin
          free_twice = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r | allocated) & ~freed;
    end
  end

  a_no_double_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (allocated & busy_r) == '0)
  else $error("rpf_line_buffer: a line was allocated twice");

  a_no_free_of_free_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (freed & ~busy_r) == '0 && !free_twice)
  else $error("rpf_line_buffer: a free line was freed");

  a_offers_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offered & busy_r) == '0 && (offered & avail_r) == '0 && (avail_r & busy_r) == '0);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_count_r) == NUM_LINES - $countones(
      busy_r
  ));
`endif

  // COVER POINTS
  // A class whose offer falls has no free line to give.
  c_fill_class_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(offer_valid_r[LCLASS_FILL]));

  c_wb_class_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(offer_valid_r[LCLASS_WB]));

  c_snoop_class_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(offer_valid_r[LCLASS_SNOOP]));

  c_recall_class_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(offer_valid_r[LCLASS_RECALL]));

endmodule
