// Random driver for the tracker chain properties
module tb_formal_trk_chains;

  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned N = 4;
  localparam int unsigned GRANULES = 3;

  logic                     clk;
  logic                     rst_n;
  logic                     adm_valid;
  trk_adm_t                 adm;
  logic                     adm_far;
  logic                     lb_alloc_ready;
  line_id_t                 lb_alloc_line;
  logic                     rcl_wb_valid;
  rcl_wb_t                  rcl_wb;
  logic                     slot_repeat;
  logic                     check_taken;
  logic       [N-1:0][27:0] events;
  logic                     evict_to_home;
  logic       [TIMER_W-1:0] timeout;
  logic                     tick;
  dir_res_e                 res;
  gstate_e                  res_state;
  frxrsp_op_e               rxrsp_op;
  fab_txn_t                 rxrsp_dbid;
  fab_txn_t                 rxdat_dbid;
  gstate_e                  rxdat_state;

  rpf_trk_chains_formal #(
      .N(N)
  ) u_formal (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_adm_valid     (adm_valid),
      .i_adm           (adm),
      .i_adm_far       (adm_far),
      .i_lb_alloc_ready(lb_alloc_ready),
      .i_lb_alloc_line (lb_alloc_line),
      .i_rcl_wb_valid  (rcl_wb_valid),
      .i_rcl_wb        (rcl_wb),
      .i_slot_repeat   (slot_repeat),
      .i_check_taken   (check_taken),
      .i_events        (events),
      .i_evict_to_home (evict_to_home),
      .i_timeout       (timeout),
      .i_tick          (tick),
      .i_res           (res),
      .i_res_state     (res_state),
      .i_rxrsp_op      (rxrsp_op),
      .i_rxrsp_dbid    (rxrsp_dbid),
      .i_rxdat_dbid    (rxdat_dbid),
      .i_rxdat_state   (rxdat_state)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // Requests and claimed writebacks name a few granules, so chains grow and share arrivals.
  // Every entry input is random, which the entries' own assertions do not allow, so those are
  // switched off. The admission's duplicate check is switched off too, because a random response
  // strobe lets an entry leave before its response is done, which the tracker never does.
  int unsigned admitted;
  int unsigned claimed;
  int unsigned left;
  int unsigned left_ahead;
  int unsigned replaced;
  int unsigned adm_pct;
  int unsigned rcl_pct;
  int unsigned event_pct;

  initial begin
    $assertoff(0, u_formal.g_entry[0].u_entry, u_formal.g_entry[1].u_entry,
               u_formal.g_entry[2].u_entry, u_formal.g_entry[3].u_entry);
    $assertoff(0, u_formal.u_admit.a_dup_chained);
    rst_n = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    adm_far = 1'b0;
    lb_alloc_ready = 1'b1;
    lb_alloc_line = '0;
    rcl_wb_valid = 1'b0;
    rcl_wb = '0;
    slot_repeat = 1'b0;
    check_taken = 1'b0;
    events = '0;
    evict_to_home = 1'b0;
    timeout = '0;
    tick = 1'b0;
    res = DRES_DONE;
    res_state = GS_I;
    rxrsp_op = FRXRSP_COMP;
    rxrsp_dbid = '0;
    rxdat_dbid = '0;
    rxdat_state = GS_I;
    adm_pct = 50;
    rcl_pct = 10;
    event_pct = 30;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        adm_pct   = $urandom_range(10, 90);
        rcl_pct   = $urandom_range(0, 15);
        event_pct = $urandom_range(5, 40);
      end
      #1;

      // Admissions
      adm_valid = chance(adm_pct);
      adm = '0;
      adm.op = sreq_op_e'($urandom_range(5));
      adm.port = slice_id_t'($urandom);
      adm.txn = SLICE_TXN_W'($urandom);
      adm.granule = granule_t'($urandom_range(GRANULES - 1));
      adm.wb_line = line_id_t'($urandom);
      adm_far = (adm.op == SREQ_ATOMIC) && chance(30);
      lb_alloc_ready = chance(90);
      lb_alloc_line = line_id_t'($urandom);
      slot_repeat = chance(10);
      check_taken = chance(20);
      rcl_wb_valid = chance(rcl_pct);
      rcl_wb = '0;
      rcl_wb.granule = granule_t'($urandom_range(GRANULES - 1));
      rcl_wb.line = line_id_t'($urandom);

      // Entry events
      for (int unsigned index = 0; index < N; index++) begin
        for (int unsigned bit_index = 0; bit_index < 28; bit_index++) begin
          events[index][bit_index] = chance(event_pct);
        end
      end
      evict_to_home = chance(50);
      timeout = TIMER_W'($urandom_range(3));
      tick = chance(50);
      res = dir_res_e'($urandom);
      res_state = gstate_e'($urandom);
      rxrsp_op = frxrsp_op_e'($urandom);
      rxrsp_dbid = fab_txn_t'($urandom);
      rxdat_dbid = fab_txn_t'($urandom);
      rxdat_state = gstate_e'($urandom);

      #1;
      admitted += $countones(u_formal.alloc_adm);
      claimed += $countones(u_formal.alloc_rcl);
      left += $countones(u_formal.free);
      left_ahead += int'(|u_formal.waiting_two);
      replaced += int'(|(u_formal.busy & u_formal.prev_freed & u_formal.prev_replaced));
      @(posedge clk);
    end
    if (left == 0 || left_ahead == 0 || replaced == 0 || claimed == 0) begin
      $error("tb_formal_trk_chains: %0d admitted, %0d claimed, %0d left, %0d ahead of two, %0d replaced",
             admitted, claimed, left, left_ahead, replaced);
    end else begin
      $display("PASS tb_formal_trk_chains: %0d cycles, %0d requests and %0d claimed writebacks admitted, %0d left, %0d ahead of two younger requests, %0d links moved to a writeback",
               CYCLES, admitted, claimed, left, left_ahead, replaced);
    end
    $finish;
  end

endmodule
