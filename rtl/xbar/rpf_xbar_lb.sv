// Line buffer ports of the crossbar: writeback lines, writes, reads and frees
module rpf_xbar_lb
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // writeback line allocation
    input  logic     [NUM_SLICES-1:0] i_alloc_req,
    output logic     [NUM_SLICES-1:0] o_alloc_grant,
    input  logic                      i_lb_alloc_ready,
    output logic                      o_lb_alloc,
    // writes of snoop-response and writeback data
    input  logic     [NUM_SLICES-1:0] i_rsp_wr_req,
    input  lb_wr_t   [NUM_SLICES-1:0] i_rsp_wr,
    output logic     [NUM_SLICES-1:0] o_rsp_wr_grant,
    input  logic     [NUM_SLICES-1:0] i_wb_wr_req,
    input  lb_wr_t   [NUM_SLICES-1:0] i_wb_wr,
    output logic     [NUM_SLICES-1:0] o_wb_wr_grant,
    output logic                      o_lb_wr_valid,
    input  logic                      i_lb_wr_ready,
    output lb_wr_t                    o_lb_wr,
    // reads for the response egress
    input  logic     [NUM_SLICES-1:0] i_rd_req,
    input  lb_rd_t   [NUM_SLICES-1:0] i_rd,
    output logic     [NUM_SLICES-1:0] o_rd_grant,
    output logic                      o_lb_rd_valid,
    input  logic                      i_lb_rd_ready,
    output lb_rd_t                    o_lb_rd,
    input  logic                      i_lb_rdata_valid,
    // line frees
    input  logic     [NUM_SLICES-1:0] i_wb_free_req,
    input  line_id_t [NUM_SLICES-1:0] i_wb_free_line,
    output logic     [NUM_SLICES-1:0] o_wb_free_grant,
    input  logic     [NUM_SLICES-1:0] i_free_req,
    input  line_id_t [NUM_SLICES-1:0] i_free_line,
    output logic     [NUM_SLICES-1:0] o_free_grant,
    output logic                      o_lb_free_valid,
    output line_id_t                  o_lb_free_line
);

  // WRITEBACK LINES
  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_alloc_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_alloc_req & {NUM_SLICES{i_lb_alloc_ready}}),
      .i_advance    (o_lb_alloc),
      .o_grant      (o_alloc_grant),
      // Every port sees the same offered line, so the index is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_grant_idx  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_valid(o_lb_alloc)
  );

  // LINE BUFFER WRITE
  // Snoop-response data goes ahead of writeback data. A transfer that the
  // line buffer stalls locks the port to its source, so the payload holds.
  logic                  wr_lock_r;
  logic                  wr_lock_rsp_r;  // locked source is a snoop response
  logic [   SLICE_W-1:0] wr_lock_port_r;
  logic [NUM_SLICES-1:0] wr_req_rsp;
  logic [NUM_SLICES-1:0] wr_req_wb;
  logic [NUM_SLICES-1:0] wr_sel_rsp;
  logic [NUM_SLICES-1:0] wr_sel_wb;
  logic [   SLICE_W-1:0] wr_idx_rsp;
  logic [   SLICE_W-1:0] wr_idx_wb;
  logic                  wr_any_rsp;
  logic                  wr_any_wb;
  logic                  wr_take_rsp;
  logic                  wr_done;

  always_comb begin
    wr_req_rsp = i_rsp_wr_req;
    wr_req_wb  = i_wb_wr_req;
    if (wr_lock_r) begin
      wr_req_rsp = '0;
      wr_req_wb  = '0;
      if (wr_lock_rsp_r) begin
        wr_req_rsp[wr_lock_port_r] = 1'b1;
      end else begin
        wr_req_wb[wr_lock_port_r] = 1'b1;
      end
    end
  end

  assign wr_take_rsp = wr_any_rsp;
  assign o_lb_wr_valid = wr_any_rsp || wr_any_wb;
  assign o_lb_wr = wr_take_rsp ? i_rsp_wr[wr_idx_rsp] : i_wb_wr[wr_idx_wb];
  assign wr_done = o_lb_wr_valid && i_lb_wr_ready;

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_wr_rsp_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_req_rsp),
      .i_advance    (wr_done && wr_take_rsp),
      .o_grant      (wr_sel_rsp),
      .o_grant_idx  (wr_idx_rsp),
      .o_grant_valid(wr_any_rsp)
  );

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_wr_wb_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (wr_req_wb),
      .i_advance    (wr_done && !wr_take_rsp),
      .o_grant      (wr_sel_wb),
      .o_grant_idx  (wr_idx_wb),
      .o_grant_valid(wr_any_wb)
  );

  assign o_rsp_wr_grant = wr_sel_rsp & {NUM_SLICES{wr_done}};
  assign o_wb_wr_grant  = wr_sel_wb & {NUM_SLICES{wr_done && !wr_take_rsp}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_lock_r <= 1'b0;
    end else begin
      wr_lock_r <= o_lb_wr_valid && !i_lb_wr_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_lock_rsp_r  <= wr_take_rsp;
    wr_lock_port_r <= wr_take_rsp ? wr_idx_rsp : wr_idx_wb;
  end

  // LINE BUFFER READ
  logic                  rd_lock_r;
  logic [   SLICE_W-1:0] rd_lock_port_r;
  logic [NUM_SLICES-1:0] rd_req_masked;
  logic [NUM_SLICES-1:0] rd_sel;
  logic [   SLICE_W-1:0] rd_idx;

  always_comb begin
    rd_req_masked = i_rd_req;
    if (rd_lock_r) begin
      rd_req_masked = '0;
      rd_req_masked[rd_lock_port_r] = 1'b1;
    end
  end

  rpf_rr_arb #(
      .N(NUM_SLICES)
  ) u_rd_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rd_req_masked),
      .i_advance    (o_lb_rd_valid && i_lb_rd_ready),
      .o_grant      (rd_sel),
      .o_grant_idx  (rd_idx),
      .o_grant_valid(o_lb_rd_valid)
  );

  assign o_lb_rd = i_rd[rd_idx];
  assign o_rd_grant = rd_sel & {NUM_SLICES{i_lb_rd_ready}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lock_r <= 1'b0;
    end else begin
      rd_lock_r <= o_lb_rd_valid && !i_lb_rd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_lock_port_r <= rd_idx;
  end

  // LINE FREE
  // Fill lines after their last read, and lines of broken writebacks.
  logic                        free_any;
  logic     [       SLICE_W:0] free_idx;
  logic     [2*NUM_SLICES-1:0] free_all_grant;
  line_id_t [2*NUM_SLICES-1:0] free_all_line;
  logic                        free_valid_r;
  line_id_t                    free_line_r;

  assign free_all_line = {i_wb_free_line, i_free_line};

  rpf_rr_arb #(
      .N(2 * NUM_SLICES)
  ) u_free_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({i_wb_free_req, i_free_req}),
      .i_advance    (free_any),
      .o_grant      (free_all_grant),
      .o_grant_idx  (free_idx),
      .o_grant_valid(free_any)
  );

  assign {o_wb_free_grant, o_free_grant} = free_all_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= free_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_any) begin
      free_line_r <= free_all_line[free_idx];
    end
  end

  assign o_lb_free_valid = free_valid_r;
  assign o_lb_free_line  = free_line_r;

  // ASSERTIONS
  logic rd_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= o_lb_rd_valid && i_lb_rd_ready;
    end
  end

  alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> i_lb_alloc_ready);

  lb_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_wr_valid && !i_lb_wr_ready |=> o_lb_wr_valid && $stable(
      o_lb_wr
  ));

  lb_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_rd_valid && !i_lb_rd_ready |=> o_lb_rd_valid && $stable(
      o_lb_rd
  ));

  lb_rdata_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_rdata_valid == rd_pending_r);

  wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rsp_wr_grant, o_wb_wr_grant}
  ));

  rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_grant));

endmodule
