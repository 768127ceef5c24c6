// Fence engine: a release completes only once its stream's earlier epochs have no writes left
module rpf_fence_formal
  import rpf_pkg::*;
  import rpf_core_pkg::*;
#(
    parameter int unsigned COUNT_W = 5,
    parameter int unsigned PERF_PORTS = 2
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic         [      NUM_SLICES-1:0] i_write_valid,
    input fence_stamp_t [      NUM_SLICES-1:0] i_write,
    input logic         [      NUM_SLICES-1:0] i_open_valid,
    input fence_open_t  [      NUM_SLICES-1:0] i_open,
    input logic                                 i_adm_valid,
    input slice_id_t                            i_adm_port,
    input logic         [     SLICE_TXN_W-1:0] i_adm_txn,
    input fence_stamp_t                         i_adm_stamp,
    input logic         [      PERF_PORTS-1:0] i_perf_valid,
    input fence_stamp_t [      PERF_PORTS-1:0] i_perf,
    input logic                                 i_rsp_ready,
    input logic         [      NUM_SLICES-1:0] i_taken
);

  localparam int unsigned EPOCHS = 1 << FENCE_EPOCH_W;
  localparam int unsigned MODEL_W = COUNT_W + 1;

  typedef logic [FENCE_EPOCH_W-1:0] epoch_t;
  typedef logic [FENCE_SLOT_W-1:0] slot_t;

  logic                                  adm_ready;
  logic                                  rsp_valid;
  srsp_short_t                           rsp;
  logic        [       NUM_STREAMS-1:0] write_block;
  logic        [        NUM_SLICES-1:0] done_valid;
  logic        [NUM_SLICES-1:0][STREAM_W-1:0] done_stream;

  rpf_fence_engine #(
      .COUNT_W   (COUNT_W),
      .PERF_PORTS(PERF_PORTS)
  ) u_fence (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_valid(i_write_valid),
      .i_write      (i_write),
      .i_open_valid (i_open_valid),
      .i_open       (i_open),
      .o_write_block(write_block),
      .i_adm_valid  (i_adm_valid),
      .o_adm_ready  (adm_ready),
      .i_adm_port   (i_adm_port),
      .i_adm_txn    (i_adm_txn),
      .i_adm_stamp  (i_adm_stamp),
      .i_perf_valid (i_perf_valid),
      .i_perf       (i_perf),
      .o_rsp_valid  (rsp_valid),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp        (rsp),
      .i_taken      (i_taken),
      .o_done_valid (done_valid),
      .o_done_stream(done_stream)
  );

  // MODEL OF THE CROSSBAR'S STAMPS
  // Each stream has a current epoch and a next sequence number. A write takes the current epoch,
  // a fence takes the sequence number, and a release closes the current epoch.
  epoch_t               epoch_r  [NUM_STREAMS];
  slot_t                seq_r    [NUM_STREAMS];
  slot_t                head_r   [NUM_STREAMS];
  logic   [        2:0] open_r   [NUM_STREAMS];
  logic                 valid_r  [NUM_STREAMS] [FENCE_SLOTS];
  logic                 admit_r  [NUM_STREAMS] [FENCE_SLOTS];
  logic                 closes_r [NUM_STREAMS] [FENCE_SLOTS];
  epoch_t               closed_r [NUM_STREAMS] [FENCE_SLOTS];
  logic   [MODEL_W-1:0] writes_r [NUM_STREAMS] [EPOCHS];
  logic   [MODEL_W-1:0] writes_in[NUM_STREAMS] [EPOCHS];
  logic   [MODEL_W-1:0] writes_out[NUM_STREAMS][EPOCHS];

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        writes_in[stream][epoch]  = '0;
        writes_out[stream][epoch] = '0;
        for (int unsigned port = 0; port < NUM_SLICES; port++) begin
          if (i_write_valid[port] && i_write[port].stream == STREAM_W'(stream)
              && i_write[port].epoch == epoch_t'(epoch)) begin
            writes_in[stream][epoch] = writes_in[stream][epoch] + 1'b1;
          end
        end
        for (int unsigned source = 0; source < PERF_PORTS; source++) begin
          if (i_perf_valid[source] && i_perf[source].stream == STREAM_W'(stream)
              && i_perf[source].epoch == epoch_t'(epoch)) begin
            writes_out[stream][epoch] = writes_out[stream][epoch] + 1'b1;
          end
        end
      end
    end
  end

  // Completion as the engine loads its response register
  logic                load;
  logic [STREAM_W-1:0] done;

  assign load = u_fence.load;
  assign done = u_fence.pick_stream;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
        epoch_r[stream] <= '0;
        seq_r[stream] <= '0;
        head_r[stream] <= '0;
        open_r[stream] <= '0;
        for (int unsigned slot = 0; slot < FENCE_SLOTS; slot++) begin
          valid_r[stream][slot] <= 1'b0;
          admit_r[stream][slot] <= 1'b0;
        end
        for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
          writes_r[stream][epoch] <= '0;
        end
      end
    end else begin
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
          writes_r[stream][epoch] <= writes_r[stream][epoch] + writes_in[stream][epoch]
              - writes_out[stream][epoch];
        end
      end
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        if (i_open_valid[port]) begin
          valid_r[i_open[port].stamp.stream][seq_r[i_open[port].stamp.stream]] <= 1'b1;
          closes_r[i_open[port].stamp.stream][seq_r[i_open[port].stamp.stream]] <=
              i_open[port].closes;
          closed_r[i_open[port].stamp.stream][seq_r[i_open[port].stamp.stream]] <=
              epoch_r[i_open[port].stamp.stream];
          seq_r[i_open[port].stamp.stream] <= seq_r[i_open[port].stamp.stream] + 1'b1;
          if (i_open[port].closes) begin
            epoch_r[i_open[port].stamp.stream] <= epoch_r[i_open[port].stamp.stream] + 1'b1;
          end
        end
      end
      if (i_adm_valid) begin
        admit_r[i_adm_stamp.stream][i_adm_stamp.epoch[FENCE_SLOT_W-1:0]] <= 1'b1;
      end
      if (load) begin
        valid_r[done][head_r[done]] <= 1'b0;
        admit_r[done][head_r[done]] <= 1'b0;
        head_r[done] <= head_r[done] + 1'b1;
      end
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
        logic opened;
        opened = 1'b0;
        for (int unsigned port = 0; port < NUM_SLICES; port++) begin
          opened |= i_open_valid[port] && i_open[port].stamp.stream == STREAM_W'(stream);
        end
        open_r[stream] <= open_r[stream] + 3'(opened) - 3'(load && done == STREAM_W'(stream));
      end
    end
  end

  // ENVIRONMENT
  // Stamps follow the model, at most one fence of a stream opens in a cycle and only into a free
  // slot of four, a fence is admitted once after it opens, a performed write was counted, and
  // the counters stay in range, which the engine's write block keeps in the design. A slice
  // accepts only a fence response sent to it.
  logic env_ok;

  always_comb begin
    env_ok = (i_taken & ~u_fence.flight_valid) == '0;
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      if (i_write_valid[port] && i_write[port].epoch != epoch_r[i_write[port].stream]) begin
        env_ok = 1'b0;
      end
      if (i_open_valid[port]) begin
        if (i_open[port].stamp.epoch[FENCE_SLOT_W-1:0] != seq_r[i_open[port].stamp.stream]
            || open_r[i_open[port].stamp.stream] >= 3'(FENCE_SLOTS)
            || (i_open[port].closes && i_open[port].epoch != epoch_r[i_open[port].stamp.stream])) begin
          env_ok = 1'b0;
        end
        for (int unsigned other = 0; other < port; other++) begin
          if (i_open_valid[other] && i_open[other].stamp.stream == i_open[port].stamp.stream) begin
            env_ok = 1'b0;
          end
        end
      end
    end
    if (i_adm_valid && !(valid_r[i_adm_stamp.stream][i_adm_stamp.epoch[FENCE_SLOT_W-1:0]]
        && !admit_r[i_adm_stamp.stream][i_adm_stamp.epoch[FENCE_SLOT_W-1:0]])) begin
      env_ok = 1'b0;
    end
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        if (writes_out[stream][epoch] > writes_r[stream][epoch] + writes_in[stream][epoch]
            || writes_r[stream][epoch] + writes_in[stream][epoch] > MODEL_W'((1 << COUNT_W) - 1))
        begin
          env_ok = 1'b0;
        end
      end
    end
  end

  // RULE
  // A completing fence is the oldest open one of its stream and was admitted. For a release of
  // epoch E, every epoch that is not later than E (later means one of E+1 up to the current epoch,
  // modulo 8) has no outstanding write.
  slot_t  head;
  epoch_t closed;
  epoch_t later_span;
  logic   order_ok;
  logic   release_ok;

  assign head = head_r[done];
  assign closed = closed_r[done][head];
  assign later_span = epoch_r[done] - closed;
  assign order_ok = !load || (valid_r[done][head] && admit_r[done][head]);

  always_comb begin
    release_ok = 1'b1;
    if (load && closes_r[done][head]) begin
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        epoch_t distance;
        distance = epoch_t'(epoch) - closed;
        if (!(distance != '0 && distance <= later_span) && writes_r[done][epoch] != '0) begin
          release_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // INDUCTION STRENGTHENING
  // The engine's counters, ring heads and slots match the model. Open fences fill the ring from
  // its head, and the open releases closed the epochs just below the current one, in ring order.
  // Only those epochs and the current one hold writes.
  logic [NUM_STREAMS-1:0] engine_ok;
  logic [NUM_STREAMS-1:0] ring_ok;
  logic [NUM_STREAMS-1:0] window_ok;

  always_comb begin
    for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
      logic [2:0] releases;
      epoch_t     oldest;
      slot_t      position;
      engine_ok[stream] = u_fence.head_r[stream] == head_r[stream];
      ring_ok[stream] = (open_r[stream] <= 3'(FENCE_SLOTS))
          && (seq_r[stream] == head_r[stream] + slot_t'(open_r[stream]));
      window_ok[stream] = 1'b1;
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        if (MODEL_W'(u_fence.count_r[stream][epoch]) != writes_r[stream][epoch]) begin
          engine_ok[stream] = 1'b0;
        end
      end
      releases = '0;
      for (int unsigned slot = 0; slot < FENCE_SLOTS; slot++) begin
        if (u_fence.slot_valid_r[stream][slot] != valid_r[stream][slot]
            || u_fence.slot_admitted_r[stream][slot] != admit_r[stream][slot]
            || (valid_r[stream][slot] && (u_fence.slot_closes_r[stream][slot] != closes_r[stream][slot]
            || (closes_r[stream][slot] && u_fence.slot_epoch_r[stream][slot] != closed_r[stream][slot])))) begin
          engine_ok[stream] = 1'b0;
        end
        position = slot_t'(slot) - head_r[stream];
        if (valid_r[stream][slot] != (3'(position) < open_r[stream])) ring_ok[stream] = 1'b0;
        if (admit_r[stream][slot] && !valid_r[stream][slot]) ring_ok[stream] = 1'b0;
        releases += 3'(valid_r[stream][slot] && closes_r[stream][slot]);
      end
      // Releases counted from the newest: the one with k newer releases closed epoch current-1-k.
      for (int unsigned slot = 0; slot < FENCE_SLOTS; slot++) begin
        logic [2:0] newer;
        newer = '0;
        for (int unsigned other = 0; other < FENCE_SLOTS; other++) begin
          if (valid_r[stream][other] && closes_r[stream][other]
              && (slot_t'(other) - head_r[stream]) > (slot_t'(slot) - head_r[stream])) begin
            newer += 1'b1;
          end
        end
        if (valid_r[stream][slot] && closes_r[stream][slot]
            && closed_r[stream][slot] != epoch_r[stream] - 1'b1 - epoch_t'(newer)) begin
          ring_ok[stream] = 1'b0;
        end
      end
      oldest = epoch_r[stream] - epoch_t'(releases);
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        if (writes_r[stream][epoch] != '0
            && 3'(epoch_t'(epoch) - oldest) > releases) begin
          window_ok[stream] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (env_ok);
    if (i_rst_n && started_r) begin
      f_order : assert (order_ok);
      f_release : assert (release_ok);
      f_engine : assert (&engine_ok);
      f_ring : assert (&ring_ok);
      f_window : assert (&window_ok);
    end
  end
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) env_ok |-> order_ok);

  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) env_ok |-> release_ok);
`endif

endmodule
