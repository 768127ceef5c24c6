// Decode of fabric responses and directory results for the entries, with timeouts and errors
module rpf_trk_rx
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned D = NUM_DIR_SLICES
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input trk_entry_t i_entry[N],
    input trk_view_t  i_view [N],

    // FABRIC RESPONSES
    input  logic               i_rxrsp_valid,
    // The entries read the data fields, and credit types and fill poison concern other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_rxrsp_t         i_rxrsp,
    input  trk_rxdat_t         i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_rxdat_valid,
    output logic               o_rxrsp_take,
    output logic               o_rxdat_take,
    output logic       [N-1:0] o_rxrsp_hit,
    output logic       [N-1:0] o_rxdat_hit,

    // DIRECTORY RESULTS AND COMMANDS
    input  logic     [D-1:0] i_dir_res_valid,
    input  dir_res_t [D-1:0] i_dir_res,
    input  logic     [D-1:0] i_dir_cmd_valid,
    input  trk_cmd_t [D-1:0] i_dir_cmd,
    input  logic             i_rcl_lost_valid,
    input  trk_id_t          i_rcl_lost_entry,
    output logic     [N-1:0] o_res_hit,
    output dir_res_e         o_res_code      [N],
    output gstate_e          o_res_state     [N],
    output logic     [N-1:0] o_lost_hit,
    output logic     [N-1:0] o_wb_taken_hit,
    output logic     [N-1:0] o_wb_keep_hit,

    // TIMEOUTS
    input  logic      [N-1:0] i_fire_due,
    input  logic      [N-1:0] i_fire_req,
    output logic      [N-1:0] o_fire_hold,
    output logic              o_atm_tmo_valid,
    output atm_line_t         o_atm_tmo_line,

    // ERRORS
    input  logic       [N-1:0] i_err_want,
    output logic       [N-1:0] o_err_load,
    output err_event_t         o_err
);

  // FABRIC RESPONSES
  trk_id_t rxrsp_entry;
  logic    rxrsp_expected;
  logic    unknown_rsp;
  logic    unknown_dat;

  assign rxrsp_entry  = i_rxrsp.entry;
  assign o_rxdat_take = i_rxdat_valid && i_view[i_rxdat.entry].expect_rxdat;

  always_comb begin
    unique case (i_rxrsp.op)
      FRXRSP_COMP: rxrsp_expected = i_view[rxrsp_entry].expect_comp;
      FRXRSP_COMP_FAILED: rxrsp_expected = i_view[rxrsp_entry].expect_comp_failed;
      FRXRSP_DBID_RESP: rxrsp_expected = i_view[rxrsp_entry].expect_dbid;
      FRXRSP_RETRY_ACK: rxrsp_expected = i_view[rxrsp_entry].expect_retry;
      default: rxrsp_expected = 1'b0;
    endcase
  end

  assign o_rxrsp_take = i_rxrsp_valid && rxrsp_expected
      && !(o_rxdat_take && (i_rxdat.entry == i_rxrsp.entry));

  // The same decode per entry, with each entry's own expectations and the fill matched by the
  // entry's own index, not by a selection on the response's entry field, because the entry's
  // free follows it and moves the chain links of the entries behind it.
  logic [N-1:0] rxrsp_expected_at;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      unique case (i_rxrsp.op)
        FRXRSP_COMP: rxrsp_expected_at[index] = i_view[index].expect_comp;
        FRXRSP_COMP_FAILED: rxrsp_expected_at[index] = i_view[index].expect_comp_failed;
        FRXRSP_DBID_RESP: rxrsp_expected_at[index] = i_view[index].expect_dbid;
        FRXRSP_RETRY_ACK: rxrsp_expected_at[index] = i_view[index].expect_retry;
        default: rxrsp_expected_at[index] = 1'b0;
      endcase
      o_rxdat_hit[index] = i_rxdat_valid && (i_rxdat.entry == trk_id_t'(index))
          && i_view[index].expect_rxdat;
      o_rxrsp_hit[index] = i_rxrsp_valid && (i_rxrsp.entry == trk_id_t'(index))
          && rxrsp_expected_at[index] && !o_rxdat_hit[index];
    end
  end

  assign unknown_rsp = i_rxrsp_valid && !o_rxrsp_take;
  assign unknown_dat = i_rxdat_valid && !o_rxdat_take;

  // DIRECTORY RESULTS AND COMMANDS
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_res_hit[index] = 1'b0;
      o_res_code[index] = DRES_DONE;
      o_res_state[index] = GS_I;
      o_lost_hit[index] = i_rcl_lost_valid && (i_rcl_lost_entry == trk_id_t'(index));
      o_wb_taken_hit[index] = 1'b0;
      o_wb_keep_hit[index] = 1'b0;
      for (int unsigned slice = 0; slice < D; slice++) begin
        if (i_dir_res_valid[slice] && (i_dir_res[slice].tag == tag_of_entry(
                trk_id_t'(index)
            )) && (i_dir_res[slice].opc inside {DOP_CHECK, DOP_COMPLETE})) begin
          o_res_hit[index]   = 1'b1;
          o_res_code[index]  = i_dir_res[slice].res;
          o_res_state[index] = i_dir_res[slice].state;
        end
        if (i_dir_cmd_valid[slice] && (i_dir_cmd[slice].entry == trk_id_t'(index))) begin
          if (i_dir_cmd[slice].cmd == TCMD_MARK_LOST) begin
            o_lost_hit[index] = 1'b1;
          end else if (i_dir_cmd[slice].cmd != TCMD_WB_INHERITED) begin
            o_wb_taken_hit[index] = 1'b1;
            o_wb_keep_hit[index]  = i_dir_cmd[slice].cmd == TCMD_WB_SUPERSEDED;
          end
        end
      end
    end
  end

  // TIMEOUTS OF ACQUISITIONS AND FAR ATOMICS
  // One such timeout fires a cycle and the others wait, which the timeout's window allows. The
  // unit hears of it before any fill beat of the acquisition completes its line. The pick is
  // made among the entries at their limit, before the fabric responses of the cycle are decoded,
  // to keep RXRSP off the pick. A picked entry answered in that cycle does not fire.
  logic      [N-1:0] atm_fire_due;
  logic      [N-1:0] atm_fire_req;
  trk_id_t           atm_fire_idx;
  logic              atm_fire_any;
  logic              atm_fire;
  logic              atm_tmo_valid_r;
  atm_line_t         atm_tmo_line_r;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      atm_fire_due[index] = i_fire_due[index]
          && (i_entry[index].kind inside {KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR});
      atm_fire_req[index] = i_fire_req[index]
          && (i_entry[index].kind inside {KIND_ATOMIC_ACQ, KIND_ATOMIC_FAR});
      o_fire_hold[index] = atm_fire_req[index] && (atm_fire_idx != trk_id_t'(index));
    end
  end

  rpf_pick_first #(
      .N(N)
  ) u_atm_fire_pick (
      .i_vec  (atm_fire_due),
      .o_idx  (atm_fire_idx),
      .o_valid(atm_fire_any)
  );

  assign atm_fire = atm_fire_any && i_fire_req[atm_fire_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atm_tmo_valid_r <= 1'b0;
    end else begin
      atm_tmo_valid_r <= atm_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (atm_fire_any) begin
      atm_tmo_line_r <= i_entry[atm_fire_idx].txn[ATM_LINE_W-1:0];
    end
  end

  assign o_atm_tmo_valid = atm_tmo_valid_r;
  assign o_atm_tmo_line  = atm_tmo_line_r;

  // ERRORS
  // Each unexpected-response source keeps its oldest unreported event and drops later ones until
  // it is reported. Timeouts wait in their entries.
  logic       unknown_rsp_r;
  trk_id_t    unknown_rsp_entry_r;
  frxrsp_op_e unknown_rsp_op_r;
  logic       unknown_dat_r;
  trk_id_t    unknown_dat_entry_r;
  trk_id_t    err_idx;
  logic       err_pick_valid;
  logic       report_rsp;
  logic       report_dat;
  logic       report_timeout;
  err_event_t err_nxt;
  err_event_t err_r;

  rpf_pick_first #(
      .N(N)
  ) u_err_pick (
      .i_vec  (i_err_want),
      .o_idx  (err_idx),
      .o_valid(err_pick_valid)
  );

  assign report_rsp = unknown_rsp_r;
  assign report_dat = unknown_dat_r && !unknown_rsp_r;
  assign report_timeout = err_pick_valid && !unknown_rsp_r && !unknown_dat_r;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_err_load[index] = report_timeout && (err_idx == trk_id_t'(index));
    end
  end

  always_comb begin
    err_nxt = '0;
    if (report_rsp || report_dat) begin
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_UNKNOWN_ID;
      err_nxt.unit = UNIT_FABRIC;
      err_nxt.syndrome = report_rsp ?
          unexpected_syndrome(fab_txn_t'(unknown_rsp_entry_r), unknown_rsp_op_r, RX_CHAN_RSP) :
          unexpected_syndrome(fab_txn_t'(unknown_dat_entry_r), 3'(FDAT_COMP_DATA), RX_CHAN_DAT);
    end else if (report_timeout && i_entry[err_idx].proto_err) begin
      // Logged as the crossbar's, with the slice port in the way field.
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_PROTOCOL;
      err_nxt.unit = UNIT_XBAR;
      err_nxt.addr = {i_entry[err_idx].granule, GRANULE_OFFSET'(0)};
      err_nxt.syndrome = ERR_SYNDROME_W'(PROTO_SECOND_REQUEST);
      err_nxt.way = way_t'(i_entry[err_idx].port);
    end else if (report_timeout) begin
      err_nxt.valid = 1'b1;
      err_nxt.err = ERR_TRK_TIMEOUT;
      err_nxt.unit = UNIT_TRACKER;
      err_nxt.addr = {i_entry[err_idx].granule, GRANULE_OFFSET'(0)};
      err_nxt.syndrome = ERR_SYNDROME_W'(err_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unknown_rsp_r <= 1'b0;
      unknown_dat_r <= 1'b0;
      err_r <= '0;
    end else begin
      unknown_rsp_r <= (unknown_rsp_r && !report_rsp) || unknown_rsp;
      unknown_dat_r <= (unknown_dat_r && !report_dat) || unknown_dat;
      err_r <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unknown_rsp && (!unknown_rsp_r || report_rsp)) begin
      unknown_rsp_entry_r <= i_rxrsp.entry;
      unknown_rsp_op_r <= i_rxrsp.op;
    end
    if (unknown_dat && (!unknown_dat_r || report_dat)) begin
      unknown_dat_entry_r <= i_rxdat.entry;
    end
  end

  assign o_err = err_r;

  // ASSERTIONS
  a_rx_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rxrsp_hit == (o_rxrsp_take ? (N)'(1) << i_rxrsp.entry : '0))
    && (o_rxdat_hit == (o_rxdat_take ? (N)'(1) << i_rxdat.entry : '0)));

  a_err_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_err_load));

endmodule
