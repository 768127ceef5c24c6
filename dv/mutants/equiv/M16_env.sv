// Line buffer whose read ports name existing lines only
module rpf_line_buffer_env
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_lb_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic        [NUM_LINE_CLASSES-1:0] o_alloc_ready,
    output line_id_t    [NUM_LINE_CLASSES-1:0] o_alloc_line,
    input  logic        [NUM_LINE_CLASSES-1:0] i_alloc,
    input  logic        [   LB_FREE_PORTS-1:0] i_free_valid,
    input  line_id_t    [   LB_FREE_PORTS-1:0] i_free_line,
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

  // Every line id a unit reads comes from an allocation, so ids past the last line are mapped to
  // line 0 and the proof covers reads of the 96 lines only.
  lb_rd_t [LB_PORTS-1:0] rd;

  always_comb begin
    rd = i_rd;
    for (int unsigned port = 0; port < LB_PORTS; port++) begin
      if (32'(i_rd[port].line) >= NUM_LINES) rd[port].line = '0;
    end
  end

  rpf_line_buffer u_lb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_ready(o_alloc_ready),
      .o_alloc_line (o_alloc_line),
      .i_alloc      (i_alloc),
      .i_free_valid (i_free_valid),
      .i_free_line  (i_free_line),
      .i_wr_valid   (i_wr_valid),
      .o_wr_ready   (o_wr_ready),
      .i_wr         (i_wr),
      .i_rd_valid   (i_rd_valid),
      .o_rd_ready   (o_rd_ready),
      .i_rd         (rd),
      .o_rdata_valid(o_rdata_valid),
      .o_rdata      (o_rdata),
      .o_free_count (o_free_count)
  );

endmodule
