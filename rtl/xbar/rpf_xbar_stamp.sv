// Fence epochs and sequence numbers at the slice ingress handshakes
module rpf_xbar_stamp
  import rpf_pkg::*;
  import rpf_core_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // slice request pins
    input  logic         [ NUM_SLICES-1:0]                    i_offer,
    // Only the opcode, beat and fence fields decide the stamp.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sreq_t        [ NUM_SLICES-1:0]                    i_sreq,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [ NUM_SLICES-1:0]                    o_allow,
    output logic         [ NUM_SLICES-1:0][FENCE_EPOCH_W-1:0] o_epoch,
    // fence engine
    input  logic         [NUM_STREAMS-1:0]                    i_write_block,
    input  logic         [ NUM_SLICES-1:0]                    i_done_valid,
    input  logic         [ NUM_SLICES-1:0][     STREAM_W-1:0] i_done_stream,
    output logic         [ NUM_SLICES-1:0]                    o_write_valid,
    output fence_stamp_t [ NUM_SLICES-1:0]                    o_write,
    output logic         [ NUM_SLICES-1:0]                    o_open_valid,
    output fence_open_t  [ NUM_SLICES-1:0]                    o_open
);

  localparam int unsigned OUT_W = $clog2(FENCE_SLOTS + 1);
  localparam int unsigned RANK_W = $clog2(NUM_SLICES);
  localparam int unsigned ROOM_W = $clog2(FENCE_SLOTS + NUM_SLICES);

  // STREAM STATE
  // The fences taken in a cycle reach the stream registers one cycle late, so the pins of that
  // cycle only load per-port flags. The current values add the fences of the last cycle.
  localparam int unsigned COUNT_W = $clog2(NUM_SLICES + 1);

  logic [FENCE_EPOCH_W-1:0] epoch_r[NUM_STREAMS];  // epoch before the last cycle's releases
  logic [FENCE_EPOCH_W-1:0] tail_r[NUM_STREAMS];  // sequence number before the last cycle's fences
  logic [OUT_W-1:0] outstanding_r[NUM_STREAMS];
  logic [FENCE_EPOCH_W-1:0] epoch_now[NUM_STREAMS];
  logic [FENCE_EPOCH_W-1:0] tail_now[NUM_STREAMS];
  logic [OUT_W-1:0] outstanding_now[NUM_STREAMS];
  logic [OUT_W-1:0] outstanding_nxt[NUM_STREAMS];  // without this cycle's fences
  logic [NUM_SLICES-1:0] fence_taken_r;
  logic [NUM_SLICES-1:0] close_taken_r;
  logic [NUM_SLICES-1:0][STREAM_W-1:0] taken_stream_r;

  // DECODE
  logic [NUM_SLICES-1:0] is_fence;
  logic [NUM_SLICES-1:0] is_write;
  logic [NUM_SLICES-1:0] closes;
  logic [NUM_SLICES-1:0][STREAM_W-1:0] stream;
  logic [NUM_SLICES-1:0][RANK_W-1:0] fence_rank;  // same-stream fences offered on lower ports
  logic [NUM_SLICES-1:0][RANK_W-1:0] close_rank;
  logic [NUM_SLICES-1:0] fence_room;
  logic [NUM_SLICES-1:0] take;

  always_comb begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      stream[port] = i_sreq[port].stream;
      is_fence[port] = i_sreq[port].op == SREQ_FENCE;
      is_write[port] = (i_sreq[port].op == SREQ_WRITEBACK && !i_sreq[port].beat) ||
          i_sreq[port].op == SREQ_ATOMIC;
      closes[port] = is_fence[port] && i_sreq[port].fence_kind == FENCE_RELEASE &&
          i_sreq[port].fence_scope == SCOPE_SYSTEM;
    end
  end

  // FENCE LIMIT
  // The readies are decided from registers and each port's own opcode and stream, never from
  // the flits of other ports. A port may take a fence of a stream while its place in a rotating
  // order is below the stream's free slots, so the fences taken in one cycle never exceed them.
  // The order turns every cycle, so every port comes first within eight cycles.
  localparam int unsigned PLACE_W = $clog2(NUM_SLICES);

  logic [PLACE_W-1:0] first_r;  // port placed first in this cycle
  logic [NUM_SLICES-1:0] fence_allow_r[NUM_STREAMS];
  logic [NUM_SLICES-1:0] fence_allow_nxt[NUM_STREAMS];
  logic [COUNT_W-1:0] fences_in[NUM_STREAMS];  // fences taken in this cycle

  // The free slots of the next cycle are found from registers first, so the fences of this cycle
  // only meet them in the last compare. A stream's own row of the table selects its fences.
  always_comb begin
    for (int unsigned index = 0; index < NUM_STREAMS; index++) begin
      fences_in[index] = '0;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        fences_in[index] += COUNT_W'(i_offer[port] && is_fence[port] &&
                                     stream[port] == STREAM_W'(index) &&
                                     fence_allow_r[index][port]);
      end
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        logic [PLACE_W-1:0] place;
        logic [ ROOM_W-1:0] used;
        place = PLACE_W'(port) - (first_r + 1'b1);
        used = ROOM_W'(outstanding_nxt[index]) + ROOM_W'(place);
        fence_allow_nxt[index][port] = used < ROOM_W'(FENCE_SLOTS) &&
            ROOM_W'(fences_in[index]) < ROOM_W'(FENCE_SLOTS) - used;
      end
    end
  end

  // PORT DECISIONS
  always_comb begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      fence_room[port] = fence_allow_r[stream[port]][port];
      o_allow[port] = is_fence[port] ? fence_room[port] :
          !(is_write[port] && i_write_block[stream[port]]);
      take[port] = i_offer[port] && o_allow[port];
    end
  end

  // Same-stream fences taken on lower ports order this one's sequence number.
  always_comb begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      fence_rank[port] = '0;
      close_rank[port] = '0;
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (take[lower] && is_fence[lower] && stream[lower] == stream[port]) begin
          fence_rank[port] += 1'b1;
          close_rank[port] += RANK_W'(closes[lower]);
        end
      end
      o_epoch[port] = is_fence[port] ? tail_now[stream[port]] + FENCE_EPOCH_W'(fence_rank[port]) :
          epoch_now[stream[port]];
    end
  end

  // STREAM UPDATE
  always_comb begin
    for (int unsigned index = 0; index < NUM_STREAMS; index++) begin
      logic [COUNT_W-1:0] fences_late;
      logic [COUNT_W-1:0] closes_late;
      fences_late = '0;
      closes_late = '0;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        if (fence_taken_r[port] && taken_stream_r[port] == STREAM_W'(index)) begin
          fences_late += 1'b1;
          closes_late += COUNT_W'(close_taken_r[port]);
        end
      end
      epoch_now[index] = epoch_r[index] + FENCE_EPOCH_W'(closes_late);
      tail_now[index] = tail_r[index] + FENCE_EPOCH_W'(fences_late);
      outstanding_now[index] = outstanding_r[index] + OUT_W'(fences_late);
      outstanding_nxt[index] = outstanding_now[index];
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        if (i_done_valid[port] && i_done_stream[port] == STREAM_W'(index)) begin
          outstanding_nxt[index] -= 1'b1;
        end
      end
    end
  end

  // REPORTS
  logic         [NUM_SLICES-1:0] write_valid_r;
  fence_stamp_t [NUM_SLICES-1:0] write_r;
  logic         [NUM_SLICES-1:0] open_valid_r;
  fence_open_t  [NUM_SLICES-1:0] open_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned port = 0; port < NUM_SLICES; port++) begin
      write_r[port].stream <= stream[port];
      write_r[port].epoch <= o_epoch[port];
      open_r[port].stamp.stream <= stream[port];
      open_r[port].stamp.epoch <= o_epoch[port];
      open_r[port].closes <= closes[port];
      open_r[port].epoch <= epoch_now[stream[port]] + FENCE_EPOCH_W'(close_rank[port]);
    end
  end

  assign o_write_valid = write_valid_r;
  assign o_write = write_r;
  assign o_open_valid = open_valid_r;
  assign o_open = open_r;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned index = 0; index < NUM_STREAMS; index++) begin
        epoch_r[index] <= '0;
        tail_r[index] <= '0;
        outstanding_r[index] <= '0;
        fence_allow_r[index] <= '0;
      end
      first_r <= '0;
      fence_taken_r <= '0;
      close_taken_r <= '0;
      write_valid_r <= '0;
      open_valid_r <= '0;
    end else begin
      epoch_r <= epoch_now;
      tail_r <= tail_now;
      outstanding_r <= outstanding_nxt;
      fence_allow_r <= fence_allow_nxt;
      first_r <= first_r + 1'b1;
      fence_taken_r <= take & is_fence;
      close_taken_r <= take & closes;
      write_valid_r <= take & is_write;
      open_valid_r <= take & is_fence;
    end
  end

  always_ff @(posedge i_clk) begin
    taken_stream_r <= stream;
  end

  // ASSERTIONS
  logic [NUM_STREAMS-1:0] outstanding_bad;

  always_comb begin
    for (int unsigned index = 0; index < NUM_STREAMS; index++) begin
      outstanding_bad[index] = outstanding_now[index] > OUT_W'(FENCE_SLOTS);
    end
  end

  outstanding_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_bad == '0);

  // The fences taken in a cycle fit the stream's free slots.
  logic [NUM_STREAMS-1:0] fences_over;

  always_comb begin
    for (int unsigned index = 0; index < NUM_STREAMS; index++) begin
      logic [ROOM_W-1:0] taken_fences;
      taken_fences = '0;
      for (int unsigned port = 0; port < NUM_SLICES; port++) begin
        taken_fences += ROOM_W'(take[port] && is_fence[port] && stream[port] == STREAM_W'(index));
      end
      fences_over[index] = ROOM_W'(outstanding_now[index]) + taken_fences > ROOM_W'(FENCE_SLOTS);
    end
  end

  fences_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fences_over == '0);

endmodule
