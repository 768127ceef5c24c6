// Recall engine error records: bad slice answers and recall timeouts
module rpf_rcl_errors
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // slice answer, unless the timers discard it
    input  logic       i_answer_valid,
    input  logic       i_answer_id_ok,
    input  gstate_e    i_answer_state,
    input  logic       i_answer_dirty,
    input  logic       i_answer_lined,
    input  logic       i_answer_awaited,  // granule waits for this answer
    input  granule_t   i_answer_granule,
    // timeout
    input  logic       i_fire_valid,
    input  rcl_id_t    i_fire_entry,
    input  gidx_t      i_fire_gidx,
    input  granule_t   i_fire_granule,
    output logic       o_fire_allowed,
    output err_event_t o_err
);

  err_event_t err_r;
  err_event_t tmo_err_r;
  logic       ans_bad_state;
  logic       ans_dirty_no_line;

  // ANSWERS
  assign ans_bad_state = (i_answer_state != GS_I);
  assign ans_dirty_no_line = i_answer_dirty && !i_answer_lined && i_answer_awaited;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      if (i_answer_valid && (!i_answer_id_ok || ans_bad_state || ans_dirty_no_line)) begin
        err_r.valid <= 1'b1;
        err_r.err   <= ERR_PROTOCOL;
        err_r.unit  <= UNIT_RECALL;
        if (!i_answer_id_ok) begin
          err_r.syndrome <= PROTO_UNKNOWN_ID;
        end else begin
          err_r.addr <= {i_answer_granule, GRANULE_OFFSET'(0)};
          err_r.syndrome <= ans_bad_state ? PROTO_BAD_STATE : PROTO_DIRTY_NO_LINE;
        end
      end
    end
  end

  // TIMEOUTS
  // Timeout records wait while an answer's error is reported.
  assign o_fire_allowed = !tmo_err_r.valid || !err_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmo_err_r <= '0;
    end else if (i_fire_valid) begin
      tmo_err_r.valid <= 1'b1;
      tmo_err_r.err <= ERR_SNP_TIMEOUT;
      tmo_err_r.unit <= UNIT_RECALL;
      tmo_err_r.addr <= {i_fire_granule, GRANULE_OFFSET'(0)};
      tmo_err_r.syndrome <= ERR_SYNDROME_W'({i_fire_gidx, i_fire_entry});
      tmo_err_r.set <= '0;
      tmo_err_r.way <= '0;
    end else if (!err_r.valid) begin
      tmo_err_r <= '0;
    end
  end

  assign o_err = err_r.valid ? err_r : tmo_err_r;

  // ASSERTIONS
  a_err_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fire_valid && tmo_err_r.valid && err_r.valid));

endmodule
