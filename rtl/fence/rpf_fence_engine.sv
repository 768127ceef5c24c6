// Fence engine: outstanding writes per stream and epoch, fence completion in stream order
module rpf_fence_engine
  import rpf_pkg::*;
  import rpf_core_pkg::*;
#(
    parameter int unsigned COUNT_W = 8,
    parameter int unsigned PERF_PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    // writes and fences taken at the slice ports one cycle earlier
    input logic [NUM_SLICES-1:0] i_write_valid,
    input fence_stamp_t [NUM_SLICES-1:0] i_write,
    input logic [NUM_SLICES-1:0] i_open_valid,
    input fence_open_t [NUM_SLICES-1:0] i_open,
    output logic [NUM_STREAMS-1:0] o_write_block,
    // fence admission
    input logic i_adm_valid,
    output logic o_adm_ready,
    input slice_id_t i_adm_port,
    input logic [SLICE_TXN_W-1:0] i_adm_txn,
    input fence_stamp_t i_adm_stamp,
    // performed or withdrawn writes
    input logic [PERF_PORTS-1:0] i_perf_valid,
    input fence_stamp_t [PERF_PORTS-1:0] i_perf,
    // completions
    output logic o_rsp_valid,
    input logic i_rsp_ready,
    output srsp_short_t o_rsp,
    input logic [NUM_SLICES-1:0] i_taken,  // a slice accepted SRSP_FENCE
    output logic [NUM_SLICES-1:0] o_done_valid,
    output logic [NUM_SLICES-1:0][STREAM_W-1:0] o_done_stream
);

  localparam int unsigned EPOCHS = 1 << FENCE_EPOCH_W;
  localparam int unsigned STEP_W = $clog2(NUM_SLICES + PERF_PORTS + 1);
  localparam int unsigned WIDE_W = COUNT_W + 1;

  // Counts reach the block register three cycles after their handshake, so a stream stops
  // taking writes while three cycles of writes on every port still fit.
  localparam int unsigned BLOCK_MARGIN = 3 * NUM_SLICES;
  localparam logic [COUNT_W-1:0] BLOCK_LEVEL = COUNT_W'((1 << COUNT_W) - 1 - BLOCK_MARGIN);

  // WRITE COUNTERS
  logic [COUNT_W-1:0] count_r  [NUM_STREAMS][EPOCHS];
  logic [COUNT_W-1:0] count_nxt[NUM_STREAMS][EPOCHS];
  logic [ STEP_W-1:0] inc      [NUM_STREAMS][EPOCHS];
  logic [ STEP_W-1:0] dec      [NUM_STREAMS][EPOCHS];

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        inc[stream][epoch] = '0;
        dec[stream][epoch] = '0;
        for (int unsigned port = 0; port < NUM_SLICES; port++) begin
          inc[stream][epoch] += STEP_W'(i_write_valid[port] &&
                                        i_write[port].stream == STREAM_W'(stream) &&
                                        i_write[port].epoch == FENCE_EPOCH_W'(epoch));
        end
        for (int unsigned source = 0; source < PERF_PORTS; source++) begin
          dec[stream][epoch] += STEP_W'(i_perf_valid[source] &&
                                        i_perf[source].stream == STREAM_W'(stream) &&
                                        i_perf[source].epoch == FENCE_EPOCH_W'(epoch));
        end
        count_nxt[stream][epoch] = count_r[stream][epoch] + COUNT_W'(inc[stream][epoch]) -
            COUNT_W'(dec[stream][epoch]);
      end
    end
  end

  // WRITE BLOCK
  logic [NUM_STREAMS-1:0] block_r;
  logic [NUM_STREAMS-1:0] block_nxt;

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      block_nxt[stream] = 1'b0;
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        block_nxt[stream] |= count_r[stream][epoch] > BLOCK_LEVEL;
      end
    end
  end

  assign o_write_block = block_r;

  // FENCE SLOTS
  // A stream keeps its open fences in a ring indexed by sequence number.
  logic                          slot_valid_r   [NUM_STREAMS] [FENCE_SLOTS];
  logic                          slot_admitted_r[NUM_STREAMS] [FENCE_SLOTS];
  logic                          slot_closes_r  [NUM_STREAMS] [FENCE_SLOTS];
  logic      [FENCE_EPOCH_W-1:0] slot_epoch_r   [NUM_STREAMS] [FENCE_SLOTS];
  slice_id_t                     slot_port_r    [NUM_STREAMS] [FENCE_SLOTS];
  logic      [  SLICE_TXN_W-1:0] slot_txn_r     [NUM_STREAMS] [FENCE_SLOTS];
  logic      [ FENCE_SLOT_W-1:0] head_r         [NUM_STREAMS];
  logic      [  NUM_STREAMS-1:0] head_ready;

  logic      [ FENCE_SLOT_W-1:0] adm_slot;

  assign adm_slot = i_adm_stamp.epoch[FENCE_SLOT_W-1:0];
  assign o_adm_ready = 1'b1;

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      head_ready[stream] = slot_valid_r[stream][head_r[stream]] &&
          slot_admitted_r[stream][head_r[stream]] && (!slot_closes_r[stream][head_r[stream]] ||
          count_r[stream][slot_epoch_r[stream][head_r[stream]]] == '0);
    end
  end

  // COMPLETION
  logic                          pick_valid;
  logic        [NUM_STREAMS-1:0] pick_grant;
  logic        [   STREAM_W-1:0] pick_stream;
  logic                          load;
  logic                          rsp_valid_r;
  srsp_short_t                   rsp_r;
  logic        [   STREAM_W-1:0] rsp_stream_r;

  rpf_rr_arb #(
      .N(NUM_STREAMS)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (head_ready),
      .i_advance    (load),
      .o_grant      (pick_grant),
      .o_grant_idx  (pick_stream),
      .o_grant_valid(pick_valid)
  );

  assign load = pick_valid && (!rsp_valid_r || i_rsp_ready);

  always_ff @(posedge i_clk) begin
    if (load) begin
      rsp_r.port   <= slot_port_r[pick_stream][head_r[pick_stream]];
      rsp_r.op     <= SRSP_FENCE;
      rsp_r.txn    <= slot_txn_r[pick_stream][head_r[pick_stream]];
      rsp_r.data   <= '0;
      rsp_r.poison <= 1'b0;
      rsp_stream_r <= pick_stream;
    end
  end

  assign o_rsp = rsp_r;
  assign o_rsp_valid = rsp_valid_r;

  // SLOTS IN FLIGHT
  // A fence keeps its slot until its slice accepts SRSP_FENCE. The crossbar keeps each port's
  // responses in order, so a queue of streams per port names the fence accepted.
  localparam int unsigned FLIGHT_DEPTH = 8;

  logic                                rsp_leaves;
  logic [NUM_SLICES-1:0]               flight_push_ready;
  logic [NUM_SLICES-1:0]               flight_valid;
  logic [NUM_SLICES-1:0][STREAM_W-1:0] flight_head;
  logic [NUM_SLICES-1:0]               done_valid_r;
  logic [NUM_SLICES-1:0][STREAM_W-1:0] done_stream_r;

  assign rsp_leaves = rsp_valid_r && i_rsp_ready;

  for (genvar port = 0; port < NUM_SLICES; port++) begin : g_flight
    rpf_fifo #(
        .WIDTH(STREAM_W),
        .DEPTH(FLIGHT_DEPTH)
    ) u_flight (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(rsp_leaves && rsp_r.port == slice_id_t'(port)),
        .o_push_ready(flight_push_ready[port]),
        .i_push_data (rsp_stream_r),
        .o_pop_valid (flight_valid[port]),
        .i_pop_ready (i_taken[port]),
        .o_pop_data  (flight_head[port]),
        // Only the head is looked at.
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_ff @(posedge i_clk) begin
    done_stream_r <= flight_head;
  end

  assign o_done_valid  = done_valid_r;
  assign o_done_stream = done_stream_r;

  // SLOT DATA
  always_ff @(posedge i_clk) begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      if (i_open_valid[port]) begin
        slot_closes_r[i_open[port].stamp.stream][i_open[port].stamp.epoch[FENCE_SLOT_W-1:0]] <=
            i_open[port].closes;
        slot_epoch_r[i_open[port].stamp.stream][i_open[port].stamp.epoch[FENCE_SLOT_W-1:0]] <=
            i_open[port].epoch;
      end
    end
    if (i_adm_valid) begin
      slot_port_r[i_adm_stamp.stream][adm_slot] <= i_adm_port;
      slot_txn_r[i_adm_stamp.stream][adm_slot]  <= i_adm_txn;
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
          count_r[stream][epoch] <= '0;
        end
        for (int unsigned slot = 0; slot < FENCE_SLOTS; slot++) begin
          slot_valid_r[stream][slot]    <= 1'b0;
          slot_admitted_r[stream][slot] <= 1'b0;
        end
        head_r[stream] <= '0;
      end
      block_r      <= '0;
      rsp_valid_r  <= 1'b0;
      done_valid_r <= '0;
    end else begin
      count_r <= count_nxt;
      block_r <= block_nxt;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        if (i_open_valid[port]) begin
          slot_valid_r[i_open[port].stamp.stream][i_open[port].stamp.epoch[FENCE_SLOT_W-1:0]] <=
              1'b1;
        end
      end
      if (i_adm_valid) begin
        slot_admitted_r[i_adm_stamp.stream][adm_slot] <= 1'b1;
      end
      if (load) begin
        slot_valid_r[pick_stream][head_r[pick_stream]]    <= 1'b0;
        slot_admitted_r[pick_stream][head_r[pick_stream]] <= 1'b0;
        head_r[pick_stream] <= head_r[pick_stream] + 1'b1;
      end
      rsp_valid_r  <= load || (rsp_valid_r && !i_rsp_ready);
      done_valid_r <= i_taken;
    end
  end

  // ASSERTIONS
  logic [NUM_STREAMS-1:0] count_overflow;
  logic [NUM_STREAMS-1:0] count_underflow;

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      count_overflow[stream]  = 1'b0;
      count_underflow[stream] = 1'b0;
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        count_overflow[stream] |= WIDE_W'(count_r[stream][epoch]) + WIDE_W'(inc[stream][epoch]) >
            WIDE_W'((1 << COUNT_W) - 1);
        count_underflow[stream] |= WIDE_W'(count_r[stream][epoch]) + WIDE_W'(inc[stream][epoch]) <
            WIDE_W'(dec[stream][epoch]);
      end
    end
  end

  no_count_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_overflow == '0);

  no_count_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_underflow == '0);

  for (genvar port = 0; port < NUM_SLICES; port++) begin : g_open_assert
    open_into_free_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid[port] |->
        !slot_valid_r[i_open[port].stamp.stream][i_open[port].stamp.epoch[FENCE_SLOT_W-1:0]]);
  end

  adm_into_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_valid |-> slot_valid_r[i_adm_stamp.stream][adm_slot] &&
        !slot_admitted_r[i_adm_stamp.stream][adm_slot]);

  rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));

  for (genvar port = 0; port < NUM_SLICES; port++) begin : g_flight_assert
    flight_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_leaves && rsp_r.port == slice_id_t'(port) |-> flight_push_ready[port]);

    taken_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken[port] |-> flight_valid[port]);
  end

  pick_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> pick_grant[pick_stream] && slot_valid_r[pick_stream][head_r[pick_stream]]);

  // COVER POINTS
`ifndef SYNTHESIS
  logic later_writes;  // writes of a later epoch of the completing fence's stream

  always_comb begin
    later_writes = 1'b0;
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      if (FENCE_EPOCH_W'(epoch) != slot_epoch_r[pick_stream][head_r[pick_stream]]
          && count_r[pick_stream][epoch] != '0) begin
        later_writes = 1'b1;
      end
    end
  end

  c_release_before_later_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    load && slot_closes_r[pick_stream][head_r[pick_stream]] && later_writes);

  c_write_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |block_r);
`endif

endmodule
