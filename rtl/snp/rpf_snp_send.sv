// Snoop lines, their return to the line buffer and the messages to the slices
module rpf_snp_send
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // trackers
    input  logic       [NUM_SNP_TRACKERS-1:0] i_line_wait,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_send_wait,
    input  logic       [NUM_SNP_TRACKERS-1:0] i_free_pend,
    input  line_id_t                          i_line            [NUM_SNP_TRACKERS],
    input  granule_t                          i_granule         [NUM_SNP_TRACKERS],
    input  ssnp_op_e                          i_fwd_op          [NUM_SNP_TRACKERS],
    output snp_id_t                           o_line_idx,
    output snp_id_t                           o_free_idx,
    output logic                              o_free_line_any,
    output snp_id_t                           o_send_idx,
    output logic                              o_msg_load,
    // line buffer, snoop class
    input  logic                              i_lb_alloc_ready,
    output logic                              o_lb_alloc,
    output logic                              o_lb_free_valid,
    output line_id_t                          o_lb_free_line,
    // slices through the crossbar
    output logic                              o_msg_valid,
    input  logic                              i_msg_ready,
    output slice_snp_t                        o_msg,
    input  snp_id_t                           i_line_lookup_id,
    output line_id_t                          o_line_lookup_line
);

  localparam int unsigned T = NUM_SNP_TRACKERS;

  // SNOOP LINES
  snp_id_t line_idx;
  logic    line_any;

  rpf_pick_first #(
      .N(T)
  ) u_pick_line (
      .i_vec  (i_line_wait),
      .o_idx  (line_idx),
      .o_valid(line_any)
  );

  assign o_lb_alloc = line_any && i_lb_alloc_ready;

  logic     lb_free_valid_r;
  line_id_t lb_free_line_r;
  snp_id_t  free_idx;
  logic     free_line_any;

  rpf_pick_first #(
      .N(T)
  ) u_pick_free_line (
      .i_vec  (i_free_pend),
      .o_idx  (free_idx),
      .o_valid(free_line_any)
  );

  always_ff @(posedge i_clk) begin
    if (free_line_any) begin
      lb_free_line_r <= i_line[free_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_free_valid_r <= 1'b0;
    end else begin
      lb_free_valid_r <= free_line_any;
    end
  end

  assign o_lb_free_valid = lb_free_valid_r;
  assign o_lb_free_line  = lb_free_line_r;

  // SLICE MESSAGES
  logic       msg_valid_r;
  slice_snp_t msg_r;
  snp_id_t    send_idx;
  logic       send_any;
  logic       msg_load;

  rpf_rr_arb #(
      .N(T)
  ) u_arb_send (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_send_wait),
      .i_advance    (msg_load),
      /* verilator lint_off PINCONNECTEMPTY */
      // The index is enough.
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_idx  (send_idx),
      .o_grant_valid(send_any)
  );

  assign msg_load = send_any && (!msg_valid_r || i_msg_ready);

  always_ff @(posedge i_clk) begin
    if (msg_load) begin
      msg_r.port <= l2_slice_of_granule(i_granule[send_idx]);
      msg_r.msg.op <= i_fwd_op[send_idx];
      msg_r.msg.id <= msg_id_of_snoop(send_idx);
      msg_r.msg.granule <= i_granule[send_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r <= 1'b0;
    end else begin
      msg_valid_r <= (msg_valid_r && !i_msg_ready) || msg_load;
    end
  end

  assign o_msg_valid = msg_valid_r;
  assign o_msg = msg_r;

  assign o_line_lookup_line = i_line[i_line_lookup_id];

  assign o_line_idx = line_idx;
  assign o_free_idx = free_idx;
  assign o_free_line_any = free_line_any;
  assign o_send_idx = send_idx;
  assign o_msg_load = msg_load;

  // ASSERTIONS
  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lb_alloc |-> i_lb_alloc_ready);

endmodule
