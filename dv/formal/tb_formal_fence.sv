// Random driver for the fence engine properties
module tb_formal_fence;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned PERF_PORTS = 2;
  localparam int unsigned STREAMS_USED = 3;
  localparam int unsigned EPOCHS = 1 << FENCE_EPOCH_W;

  logic                                clk;
  logic                                rst_n;
  logic         [      NUM_SLICES-1:0] write_valid;
  fence_stamp_t [      NUM_SLICES-1:0] write;
  logic         [      NUM_SLICES-1:0] open_valid;
  fence_open_t  [      NUM_SLICES-1:0] open;
  logic                                adm_valid;
  slice_id_t                           adm_port;
  logic         [     SLICE_TXN_W-1:0] adm_txn;
  fence_stamp_t                        adm_stamp;
  logic         [      PERF_PORTS-1:0] perf_valid;
  fence_stamp_t [      PERF_PORTS-1:0] perf;
  logic                                rsp_ready;
  logic         [      NUM_SLICES-1:0] taken;

  rpf_fence_formal #(
      .COUNT_W   (COUNT_W),
      .PERF_PORTS(PERF_PORTS)
  ) u_formal (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_write_valid(write_valid),
      .i_write      (write),
      .i_open_valid (open_valid),
      .i_open       (open),
      .i_adm_valid  (adm_valid),
      .i_adm_port   (adm_port),
      .i_adm_txn    (adm_txn),
      .i_adm_stamp  (adm_stamp),
      .i_perf_valid (perf_valid),
      .i_perf       (perf),
      .i_rsp_ready  (rsp_ready),
      .i_taken      (taken)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // A few streams keep the rings busy. Writes take the model's current epoch while their counter
  // has room, fences take the next sequence number while the ring has a free slot, and performed
  // writes name counted ones.
  int unsigned pending [STREAMS_USED][EPOCHS];
  logic        opened  [STREAMS_USED];
  int unsigned loads;
  int unsigned releases;
  int unsigned passed_later;
  int unsigned env_misses;
  int unsigned write_pct;
  int unsigned perf_pct;

  initial begin
    rst_n = 1'b0;
    write_valid = '0;
    write = '0;
    open_valid = '0;
    open = '0;
    adm_valid = 1'b0;
    adm_port = '0;
    adm_txn = '0;
    adm_stamp = '0;
    perf_valid = '0;
    perf = '0;
    rsp_ready = 1'b1;
    taken = '0;
    write_pct = 30;
    perf_pct = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        write_pct = $urandom_range(5, 60);
        perf_pct  = $urandom_range(20, 95);
      end
      #1;
      for (int unsigned stream = 0; stream < STREAMS_USED; stream++) begin
        opened[stream] = 1'b0;
        for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
          pending[stream][epoch] = u_formal.writes_r[stream][epoch];
        end
      end

      // Writes
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        int unsigned stream;
        stream = $urandom_range(STREAMS_USED - 1);
        write[port] = '{stream: STREAM_W'(stream), epoch: u_formal.epoch_r[stream]};
        write_valid[port] = chance(write_pct) && pending[stream][u_formal.epoch_r[stream]] < 20;
      end

      // Fences
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        int unsigned stream;
        stream = $urandom_range(STREAMS_USED - 1);
        open[port].stamp.stream = STREAM_W'(stream);
        open[port].stamp.epoch = {1'($urandom_range(1)), u_formal.seq_r[stream]};
        open[port].closes = chance(70);
        open[port].epoch = u_formal.epoch_r[stream];
        open_valid[port] = chance(4) && !opened[stream]
            && u_formal.open_r[stream] < 3'(FENCE_SLOTS);
        if (open_valid[port]) opened[stream] = 1'b1;
      end

      // Admission of an open fence
      begin
        int unsigned stream;
        int unsigned slot;
        stream = $urandom_range(STREAMS_USED - 1);
        slot = $urandom_range(FENCE_SLOTS - 1);
        adm_stamp = '{stream: STREAM_W'(stream), epoch: FENCE_EPOCH_W'(slot)};
        adm_port = slice_id_t'($urandom);
        adm_txn = SLICE_TXN_W'($urandom);
        adm_valid = chance(50) && u_formal.valid_r[stream][slot] && !u_formal.admit_r[stream][slot];
      end

      // Performed writes
      for (int unsigned source = 0; source < PERF_PORTS; source++) begin
        int unsigned stream;
        int unsigned epoch;
        stream = $urandom_range(STREAMS_USED - 1);
        epoch = $urandom_range(EPOCHS - 1);
        perf[source] = '{stream: STREAM_W'(stream), epoch: FENCE_EPOCH_W'(epoch)};
        perf_valid[source] = chance(perf_pct) && pending[stream][epoch] != 0;
        if (perf_valid[source]) pending[stream][epoch]--;
      end
      rsp_ready = chance(80);
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        taken[port] = chance(60) && u_formal.u_fence.flight_valid[port];
      end

      @(posedge clk);
      env_misses += int'(!u_formal.env_ok);
      if (u_formal.load) begin
        loads++;
        if (u_formal.closes_r[u_formal.done][u_formal.head]) begin
          releases++;
          passed_later += int'(u_formal.u_fence.later_writes);
        end
      end
    end
    if (env_misses != 0 || releases == 0 || passed_later == 0) begin
      $error("tb_formal_fence: %0d inputs outside the model, %0d releases, %0d with later writes",
             env_misses, releases, passed_later);
    end else begin
      $display("PASS tb_formal_fence: %0d cycles, %0d fences completed, %0d releases, %0d of them with later writes outstanding",
               CYCLES, loads, releases, passed_later);
    end
    $finish;
  end

endmodule
