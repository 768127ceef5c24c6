// Tracker granule chains: one head each, every request leaves once, in admission order
module rpf_trk_chains_formal
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADMISSION
    input logic     i_adm_valid,
    input trk_adm_t i_adm,
    input logic     i_adm_far,
    input logic     i_lb_alloc_ready,
    input line_id_t i_lb_alloc_line,
    input logic     i_rcl_wb_valid,
    input rcl_wb_t  i_rcl_wb,
    input logic     i_slot_repeat,
    input logic     i_check_taken,

    // ENTRY EVENTS
    // Every other input of an entry is left free, so an entry may reach its free in any order.
    input logic       [N-1:0][27:0] i_events,
    input logic                     i_evict_to_home,
    input logic       [TIMER_W-1:0] i_timeout,
    input logic                     i_tick,
    input dir_res_e                 i_res,
    input gstate_e                  i_res_state,
    input frxrsp_op_e               i_rxrsp_op,
    input fab_txn_t                 i_rxrsp_dbid,
    input fab_txn_t                 i_rxdat_dbid,
    input gstate_e                  i_rxdat_state
);

  trk_entry_t         entry      [N];
  trk_want_t          want       [N];
  trk_view_t          view       [N];
  logic       [N-1:0] free;
  logic       [N-1:0] busy;
  logic       [N-1:0] reads;
  logic       [N-1:0] alloc_adm;
  logic       [N-1:0] alloc_rcl;
  trk_alloc_t         adm_info;
  trk_alloc_t         rcl_info;
  trk_id_t            adm_slot;
  trk_id_t            rcl_slot;
  logic       [N-1:0] insert_ahead;
  logic       [N-1:0] clear_tail;
  logic       [N-1:0] rcl_block;
  logic       [N-1:0] prev_freed;
  logic       [N-1:0] prev_replaced;
  logic       [N-1:0] fire_due;
  logic       [N-1:0] fire_req;
  logic               adm_ready_read;
  logic               adm_ready_wb;
  logic               rcl_wb_ready;
  logic               lb_alloc;
  logic               check_offer;
  dir_op_t            check;
  logic               evt_read;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      busy[index] = entry[index].busy;
      reads[index] = view[index].read_class;
    end
  end

  rpf_trk_admit #(
      .N(N),
      .D(1)
  ) u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_adm_valid     (i_adm_valid),
      .o_adm_ready_read(adm_ready_read),
      .o_adm_ready_wb  (adm_ready_wb),
      .i_adm           (i_adm),
      .i_adm_far       (i_adm_far),
      .i_lb_alloc_ready(i_lb_alloc_ready),
      .i_lb_alloc_line (i_lb_alloc_line),
      .o_lb_alloc      (lb_alloc),
      .i_rcl_wb_valid  (i_rcl_wb_valid),
      .o_rcl_wb_ready  (rcl_wb_ready),
      .i_rcl_wb        (i_rcl_wb),
      .i_entry         (entry),
      .i_reads         (reads),
      .i_slot_repeat   (i_slot_repeat),
      .i_free          (free),
      .o_check_offer   (check_offer),
      .o_check         (check),
      .i_check_taken   (i_check_taken),
      .o_alloc_adm     (alloc_adm),
      .o_alloc_rcl     (alloc_rcl),
      .o_adm_info      (adm_info),
      .o_rcl_info      (rcl_info),
      .o_adm_slot      (adm_slot),
      .o_rcl_slot      (rcl_slot),
      .o_insert_ahead  (insert_ahead),
      .o_clear_tail    (clear_tail),
      .o_rcl_block     (rcl_block),
      .o_evt_read      (evt_read)
  );

  // LINKS AS THE TRACKER WIRES THEM
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      prev_freed[index] = free[entry[index].prev];
      prev_replaced[index] = insert_ahead[entry[index].prev];
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_entry
    logic [27:0] events;

    assign events = i_events[index];

    rpf_trk_entry u_entry (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_evict_to_home (i_evict_to_home),
        .i_timeout       (i_timeout),
        .i_tick          (i_tick),
        .i_alloc         (alloc_adm[index] || alloc_rcl[index]),
        .i_alloc_info    (alloc_adm[index] ? adm_info : rcl_info),
        .i_insert_ahead  (insert_ahead[index]),
        .i_insert_id     (rcl_slot),
        .i_prev_freed    (prev_freed[index]),
        .i_prev_replaced (prev_replaced[index]),
        .i_clear_tail    (clear_tail[index]),
        .i_check_load    (events[0]),
        .i_update_load   (events[1]),
        .i_update_direct (events[2]),
        .i_tx_load       (events[3]),
        .i_tx_direct     (events[4]),
        .i_tx_accept     (events[5]),
        .i_rsp_load      (events[6]),
        .i_rsp_accept    (events[7]),
        .i_rsp_done      (events[8]),
        .i_ack_direct    (events[9]),
        .i_ack_load      (events[10]),
        .i_ack_accept    (events[11]),
        .i_ack_sent      (events[12]),
        .i_wdata_load    (events[13]),
        .i_wdata_accept  (events[14]),
        .i_line_free_load(events[15]),
        .i_err_load      (events[16]),
        .i_res_valid     (events[17]),
        .i_res           (i_res),
        .i_res_state     (i_res_state),
        .i_lost          (events[18]),
        .i_wb_taken      (events[19]),
        .i_wb_keep_line  (events[20]),
        .i_upgrade_block (events[22]),
        .i_rxrsp_valid   (events[23]),
        .i_rxrsp_op      (i_rxrsp_op),
        .i_rxrsp_dbid    (i_rxrsp_dbid),
        .i_rxdat_valid   (events[24]),
        .i_rxdat_dbid    (i_rxdat_dbid),
        .i_rxdat_state   (i_rxdat_state),
        .i_reissue       (events[25]),
        .i_fire_hold     (events[26]),
        .o_fire_due      (fire_due[index]),
        .o_fire_req      (fire_req[index]),
        .i_first_beat    (events[27]),
        .o_entry         (entry[index]),
        .o_want          (want[index]),
        .o_view          (view[index]),
        .o_free          (free[index])
    );
  end

  // GHOST STATE
  // A token marks an entry from its admission to its free. The age matrix records, for each
  // slice request, the slice requests already in the tracker when it was admitted. Claimed
  // writebacks go ahead of the head by design, so they carry no age.
  logic         started_r = 1'b0;
  logic [N-1:0] token_r;
  logic [N-1:0] slice_r;
  logic [N-1:0] older_r [N];  // older_r[j][i]: i was admitted before j

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      token_r <= '0;
      slice_r <= '0;
      for (int unsigned index = 0; index < N; index++) begin
        older_r[index] <= '0;
      end
    end else begin
      token_r <= (token_r & ~free) | alloc_adm | alloc_rcl;
      for (int unsigned index = 0; index < N; index++) begin
        if (alloc_adm[index]) begin
          slice_r[index] <= 1'b1;
          older_r[index] <= slice_r & busy & ~free;
        end else if (alloc_rcl[index]) begin
          slice_r[index] <= 1'b0;
          older_r[index] <= '0;
        end else begin
          older_r[index] <= older_r[index] & ~(alloc_adm | alloc_rcl);
        end
      end
    end
  end

  // CHAIN SHAPE
  logic [N-1:0] has_next;
  logic [N-1:0] reach [N];  // reach[k][i]: a head is at most k links ahead of i
  logic [N-1:0] head_ok;
  logic [N-1:0] link_ok;
  logic [N-1:0] tail_ok;
  logic [N-1:0] next_ok;
  logic [N-1:0] reach_ok;

  always_comb begin
    has_next = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (busy[index] && entry[index].has_prev && (entry[index].prev < trk_id_t'(N))) begin
        has_next[entry[index].prev] = 1'b1;
      end
    end

    for (int unsigned index = 0; index < N; index++) begin
      reach[0][index] = busy[index] && !entry[index].has_prev;
    end
    for (int unsigned step = 1; step < N; step++) begin
      for (int unsigned index = 0; index < N; index++) begin
        reach[step][index] = reach[step-1][index]
            || (busy[index] && entry[index].has_prev && (entry[index].prev < trk_id_t'(N))
                && reach[step-1][entry[index].prev]);
      end
    end

    for (int unsigned index = 0; index < N; index++) begin
      int unsigned heads;
      heads = 0;
      next_ok[index] = 1'b1;
      for (int unsigned other = 0; other < N; other++) begin
        if (busy[other] && (entry[other].granule == entry[index].granule)
            && !entry[other].has_prev) begin
          heads++;
        end
        if ((other != index) && busy[other] && busy[index] && entry[other].has_prev
            && entry[index].has_prev && (entry[other].prev == entry[index].prev)) begin
          next_ok[index] = 1'b0;
        end
      end
      head_ok[index] = !busy[index] || (heads == 1);
      link_ok[index] = !busy[index] || !entry[index].has_prev
          || ((entry[index].prev < trk_id_t'(N)) && (entry[index].prev != trk_id_t'(index))
              && busy[entry[index].prev]
              && (entry[entry[index].prev].granule == entry[index].granule));
      tail_ok[index] = !busy[index] || (entry[index].is_tail == !has_next[index]);
      reach_ok[index] = !busy[index] || reach[N-1][index];
    end
  end

  // LEAVING ONCE
  // An admission finds its token clear, a free finds it set and leaves from the chain head, and
  // a token stays with a busy entry of its chain until then.
  logic once_ok;

  assign once_ok = ((token_r & (alloc_adm | alloc_rcl)) == '0) && ((free & ~token_r) == '0)
      && ((alloc_adm & alloc_rcl) == '0) && (token_r == busy);

  // ADMISSION ORDER
  // A slice request leaves with no older slice request of its granule still in the tracker.
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned leaving = 0; leaving < N; leaving++) begin
      for (int unsigned other = 0; other < N; other++) begin
        if (free[leaving] && slice_r[leaving] && slice_r[other] && busy[other]
            && (other != leaving) && older_r[leaving][other]
            && (entry[other].granule == entry[leaving].granule)) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // REACHED CASES
  // A slice request leaves ahead of two younger ones of its granule, and a claimed writeback
  // goes ahead of a head that leaves in the same cycle with a successor behind it.
  logic [N-1:0] waiting_two;

  always_comb begin
    for (int unsigned leaving = 0; leaving < N; leaving++) begin
      int unsigned younger;
      younger = 0;
      for (int unsigned other = 0; other < N; other++) begin
        if (busy[other] && slice_r[other] && older_r[other][leaving]
            && (entry[other].granule == entry[leaving].granule)) begin
          younger++;
        end
      end
      waiting_two[leaving] = free[leaving] && slice_r[leaving] && (younger >= 2);
    end
  end

`ifdef FORMAL
  // INDUCTION STRENGTHENING
  // The admission counts match the entries, the age matrix follows the chain (the link ahead of
  // a younger slice request is a slice request no younger than the older one), and the tail is
  // the youngest slice request of its granule.
  logic         count_ok;
  logic [N-1:0] age_ok;
  logic [N-1:0] young_tail_ok;

  assign count_ok = (u_admit.busy_count_r == trk_count_t'($countones(busy))
                                             + trk_count_t'($countones(u_admit.freed_r)))
      && ((u_admit.freed_r & busy) == '0);

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      age_ok[index] = 1'b1;
      young_tail_ok[index] = 1'b1;
      for (int unsigned other = 0; other < N; other++) begin
        if (busy[index] && busy[other] && slice_r[index] && slice_r[other] && (other != index)
            && (entry[other].granule == entry[index].granule)) begin
          if (older_r[index][other]
              && !(entry[index].has_prev && slice_r[entry[index].prev]
                   && ((entry[index].prev == trk_id_t'(other))
                       || older_r[entry[index].prev][other]))) begin
            age_ok[index] = 1'b0;
          end
          if (older_r[index][other] == older_r[other][index]) begin
            age_ok[index] = 1'b0;
          end
        end
        if (busy[index] && busy[other] && slice_r[other] && (other != index)
            && entry[index].is_tail && (entry[other].granule == entry[index].granule)
            && !(slice_r[index] && older_r[index][other])) begin
          young_tail_ok[index] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && started_r) begin
      c_leave_ahead : cover (|waiting_two);
      c_replaced : cover (|(busy & prev_freed & prev_replaced));
    end
    if (i_rst_n && started_r) begin
      f_head : assert (&head_ok);
      f_link : assert (&link_ok && &next_ok && &tail_ok && &reach_ok);
      f_once : assert (once_ok);
      f_order : assert (order_ok);
      f_count : assert (count_ok);
      f_age : assert (&age_ok && &young_tail_ok);
    end
  end
`else
  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &head_ok);

  a_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &link_ok && &next_ok && &tail_ok && &reach_ok);

  a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_ok);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
`endif

endmodule
