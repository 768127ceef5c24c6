// Admission of slice requests and claimed writebacks into free entries and granule chains
module rpf_trk_admit
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned D = NUM_DIR_SLICES
) (
    input logic i_clk,
    input logic i_rst_n,

    // REQUESTS
    input  logic     i_adm_valid,
    output logic     o_adm_ready_read,
    output logic     o_adm_ready_wb,
    // The response count is compared with the slots in the tracker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_adm_t i_adm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_adm_far,
    input  logic     i_lb_alloc_ready,
    input  line_id_t i_lb_alloc_line,
    output logic     o_lb_alloc,
    input  logic     i_rcl_wb_valid,
    output logic     o_rcl_wb_ready,
    input  rcl_wb_t  i_rcl_wb,

    // ENTRY STATE
    input trk_entry_t         i_entry[N],
    input logic       [N-1:0] i_reads,
    input logic       [N-1:0] i_free,

    // RESPONSE SLOTS
    input logic i_slot_repeat,  // a slot still owes the slice this granule

    // DIRECT CHECK
    output logic    [D-1:0] o_check_offer,
    output dir_op_t         o_check,
    input  logic    [D-1:0] i_check_taken,

    // ALLOCATION
    output logic       [N-1:0] o_alloc_adm,
    output logic       [N-1:0] o_alloc_rcl,
    output trk_alloc_t         o_adm_info,
    output trk_alloc_t         o_rcl_info,
    output trk_id_t            o_adm_slot,
    output trk_id_t            o_rcl_slot,
    output logic       [N-1:0] o_insert_ahead,
    output logic       [N-1:0] o_clear_tail,
    output logic       [N-1:0] o_rcl_block,

    output logic o_evt_read
);

  logic [N-1:0] busy;
  logic [N-1:0] claimed;
  logic         active_r;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      busy[index] = i_entry[index].busy;
      claimed[index] = i_entry[index].busy && (i_entry[index].kind == KIND_CLAIMED_WB);
    end
  end

  // No request is taken in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // OCCUPANCY
  // An entry leaves the counts one cycle after its free, so that the counts depend on registers
  // only. The free decode follows the directory results and commands, which arrive late in the
  // cycle, and the count add behind it missed the clock.
  trk_count_t         busy_count_r;
  trk_count_t         read_count_r;
  logic       [N-1:0] freed_r;
  logic       [N-1:0] freed_read_r;
  trk_count_t         freed_count;
  trk_count_t         freed_read_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
      freed_read_r <= '0;
    end else begin
      freed_r <= i_free;
      freed_read_r <= i_free & i_reads;
    end
  end

  always_comb begin
    freed_count = '0;
    freed_read_count = '0;
    for (int unsigned index = 0; index < N; index++) begin
      freed_count = freed_count + trk_count_t'(freed_r[index]);
      freed_read_count = freed_read_count + trk_count_t'(freed_read_r[index]);
    end
  end

  // The last free entry is kept for claimed writebacks, so other admissions need two.
  assign o_rcl_wb_ready = active_r && (busy_count_r < trk_count_t'(N));
  assign o_adm_ready_wb = active_r && (busy_count_r < trk_count_t'(N - 1));
  assign o_adm_ready_read = o_adm_ready_wb && (read_count_r < trk_count_t'(NUM_READ_MAX))
      && i_lb_alloc_ready;

  logic adm_read;
  logic adm_fire;
  logic rcl_fire;

  assign adm_read   = sreq_is_read_class(i_adm.op);
  assign adm_fire   = i_adm_valid && (adm_read ? o_adm_ready_read : o_adm_ready_wb);
  assign rcl_fire   = i_rcl_wb_valid && o_rcl_wb_ready;
  assign o_lb_alloc = adm_fire && adm_read && !i_adm_far;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_count_r <= '0;
      read_count_r <= '0;
    end else begin
      busy_count_r <= busy_count_r + trk_count_t'(adm_fire) + trk_count_t'(rcl_fire) - freed_count;
      read_count_r <= read_count_r + trk_count_t'(adm_fire && adm_read) - freed_read_count;
    end
  end

  // FREE SLOTS
  // Admissions take the lowest idle entry and claimed writebacks the highest.
  logic    [N-1:0] idle;
  logic    [N-1:0] idle_reversed;
  trk_id_t         adm_slot;
  logic            adm_slot_valid;
  trk_id_t         rcl_slot_reversed;
  logic            rcl_slot_valid;
  trk_id_t         rcl_slot;

  assign idle = ~busy;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      idle_reversed[index] = idle[N-1-index];
    end
  end

  rpf_pick_first #(
      .N(N)
  ) u_adm_slot (
      .i_vec  (idle),
      .o_idx  (adm_slot),
      .o_valid(adm_slot_valid)
  );

  rpf_pick_first #(
      .N(N)
  ) u_rcl_slot (
      .i_vec  (idle_reversed),
      .o_idx  (rcl_slot_reversed),
      .o_valid(rcl_slot_valid)
  );

  assign rcl_slot = trk_id_t'(N - 1) - rcl_slot_reversed;

  // CHAIN LOOKUP
  // A new request goes behind the tail of its granule, and a claimed writeback ahead of the head.
  // Both search registered state. An entry freed in this cycle is bypassed, and so is the other
  // arrival when both name one granule.
  logic    [N-1:0] adm_tail;
  logic    [N-1:0] rcl_match;
  logic    [N-1:0] rcl_head;
  trk_id_t         adm_tail_idx;
  trk_id_t         rcl_head_idx;
  logic            adm_tail_found;
  logic            rcl_head_found;
  logic            same_granule;
  logic            adm_tail_stays;
  logic            rcl_head_leaves;

  always_comb begin
    adm_tail_idx = '0;
    rcl_head_idx = '0;
    for (int unsigned index = 0; index < N; index++) begin
      adm_tail[index] = busy[index] && i_entry[index].is_tail
          && (i_entry[index].granule == i_adm.granule);
      rcl_match[index] = busy[index] && (i_entry[index].granule == i_rcl_wb.granule);
      rcl_head[index] = rcl_match[index] && !i_entry[index].has_prev;
      if (adm_tail[index]) begin
        adm_tail_idx = adm_tail_idx | trk_id_t'(index);
      end
      if (rcl_head[index]) begin
        rcl_head_idx = rcl_head_idx | trk_id_t'(index);
      end
    end
  end

  assign adm_tail_found = |adm_tail;
  assign rcl_head_found = |rcl_head;
  assign same_granule = adm_fire && rcl_fire && (i_adm.granule == i_rcl_wb.granule);
  assign adm_tail_stays = adm_tail_found && !i_free[adm_tail_idx];
  assign rcl_head_leaves = rcl_head_found && i_free[rcl_head_idx];

  // SECOND REQUEST FOR A GRANULE
  // Coherent requests for a granule all arrive on its owning slice's port, so any entry of the
  // granule whose requester has not yet accepted its response makes a new one a protocol error.
  // The flag only goes into the new entry, and the request joins the chain as usual, which keeps
  // the entry compare off the direct check. A response that has left its entry is found in its
  // slot, which has no chain, so that hit does stop the direct check.
  logic [N-1:0] dup_hit;
  logic         adm_dup;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      dup_hit[index] = busy[index] && (i_entry[index].granule == i_adm.granule)
          && !(i_entry[index].kind inside {KIND_CLAIMED_WB, KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR})
          && (i_entry[index].rsp != RSP_DONE);
    end
  end

  assign adm_dup = (i_adm.op != SREQ_ATOMIC) && ((|dup_hit) || i_slot_repeat);

  trk_alloc_t adm_info;
  trk_alloc_t rcl_info;
  dslice_id_t adm_dslice;

  assign adm_dslice = dslice_of_granule(i_adm.granule);

  always_comb begin
    adm_info.kind = i_adm_far ? KIND_ATOMIC_FAR : kind_of_sreq(i_adm.op);
    adm_info.port = i_adm.port;
    adm_info.txn = i_adm.txn;
    adm_info.granule = i_adm.granule;
    adm_info.dslice = adm_dslice;
    adm_info.line = adm_read ? i_lb_alloc_line : i_adm.wb_line;
    adm_info.has_prev = adm_tail_stays || same_granule;
    adm_info.prev = adm_tail_stays ? adm_tail_idx : rcl_slot;
    adm_info.is_tail = 1'b1;
    adm_info.check_issued = |i_check_taken;
    adm_info.proto_err = adm_dup;

    rcl_info.kind = KIND_CLAIMED_WB;
    rcl_info.port = '0;
    rcl_info.txn = '0;
    rcl_info.granule = i_rcl_wb.granule;
    rcl_info.dslice = dslice_of_granule(i_rcl_wb.granule);
    rcl_info.line = i_rcl_wb.line;
    rcl_info.has_prev = 1'b0;
    rcl_info.prev = '0;
    rcl_info.is_tail = !same_granule
        && (!rcl_head_found || (i_entry[rcl_head_idx].is_tail && rcl_head_leaves));
    rcl_info.check_issued = 1'b0;
    rcl_info.proto_err = 1'b0;
  end

  // DIRECT CHECK
  // A request that arrives at an empty chain is checked straight from admission when no entry
  // waits for its directory slice, which saves a cycle on every read and Evict. A tail that
  // leaves in the same cycle still counts here, because its free follows the late fabric and
  // directory inputs. The request then checks from its entry a cycle later.
  dir_op_t         adm_check;
  logic    [D-1:0] adm_check_offer;

  always_comb begin
    adm_check = '{
        opc: DOP_CHECK,
        granule: i_adm.granule,
        tag: tag_of_entry(adm_slot),
        req: i_adm_far ? DREQ_ATOMIC_FAR : dreq_of_sreq(i_adm.op),
        snp_op: FSNP_SHARED,
        state: GS_I,
        dirty: 1'b0,
        line: i_adm.wb_line,
        retry: 1'b0
    };
    for (int unsigned slice = 0; slice < D; slice++) begin
      adm_check_offer[slice] = adm_fire && !adm_tail_found && !same_granule && !i_slot_repeat
          && (adm_dslice == dslice_id_t'(slice));
    end
  end

  // STROBES
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_alloc_adm[index] = adm_fire && (adm_slot == trk_id_t'(index));
      o_alloc_rcl[index] = rcl_fire && (rcl_slot == trk_id_t'(index));
      o_insert_ahead[index] = rcl_fire && rcl_head[index];
      o_clear_tail[index] = adm_fire && adm_tail[index];
    end
  end

  // A claimed writeback goes ahead of requests not yet sent, so none of its granule loads TXREQ
  // while it arrives.
  assign o_rcl_block = rcl_fire ? rcl_match : '0;
  assign o_adm_info = adm_info;
  assign o_rcl_info = rcl_info;
  assign o_adm_slot = adm_slot;
  assign o_rcl_slot = rcl_slot;
  assign o_check_offer = adm_check_offer;
  assign o_check = adm_check;

  // EVENTS
  logic evt_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_read_r <= 1'b0;
    end else begin
      evt_read_r <= adm_fire && !adm_dup
          && (i_adm.op inside {SREQ_READ_SHARED, SREQ_READ_UNIQUE});
    end
  end

  assign o_evt_read = evt_read_r;

  // ASSERTIONS
  a_slots_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!adm_fire || (adm_slot_valid && !busy[adm_slot]))
    && (!rcl_fire || (rcl_slot_valid && !busy[rcl_slot]))
    && (!(adm_fire && rcl_fire) || (adm_slot != rcl_slot)));

  a_busy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(busy) + $countones(freed_r) == busy_count_r);

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(i_reads) + $countones(freed_read_r) == read_count_r);

  a_freed_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (freed_r & busy) == '0);

  a_read_class_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_count_r <= trk_count_t'(NUM_READ_MAX));

  a_claimed_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy & ~claimed) <= N - 1);

  a_free_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~busy) == '0);

  a_adm_op_coherent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_valid |-> i_adm.op inside {SREQ_READ_SHARED, SREQ_READ_UNIQUE, SREQ_CLEAN_UNIQUE,
                                     SREQ_WRITEBACK, SREQ_EVICT, SREQ_ATOMIC});

  a_far_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_valid && i_adm_far |-> i_adm.op == SREQ_ATOMIC);

  // The first request is still in the granule's chain or in a response slot, so a second one is
  // never checked directly.
  a_dup_chained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adm_fire && adm_dup |-> (adm_info.has_prev || i_slot_repeat) && (adm_check_offer == '0));

  a_direct_check_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_check_taken));

endmodule
